module tb_sram_2p;

  localparam int unsigned CONFIGS = 7;
  // LRU state, ATD rows at the smallest and largest builds, a depth of two tiles, and two flop arrays
  localparam int unsigned DEPTH[CONFIGS] = '{256, 32, 64, 512, 1000, 128, 5};
  localparam int unsigned WIDTH[CONFIGS] = '{64, 336, 336, 336, 40, 32, 9};

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        done         [CONFIGS];
  int unsigned errors       [CONFIGS];

  always #5 clk = ~clk;

  for (genvar index = 0; index < CONFIGS; index++) begin : g_config
    sram_2p_bench #(
        .DEPTH(DEPTH[index]),
        .WIDTH(WIDTH[index])
    ) u_bench (
        .clk   (clk),
        .rst_n (rst_n),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int unsigned total;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < CONFIGS; index++) begin
      wait (done[index]);
    end
    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("PASS tb_sram_2p: %0d shapes", CONFIGS);
    end else begin
      $fatal(1, "FAIL tb_sram_2p: %0d errors", total);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "FAIL tb_sram_2p: watchdog");
  end

endmodule
