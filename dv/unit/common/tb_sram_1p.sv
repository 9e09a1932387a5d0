module tb_sram_1p;

  localparam int unsigned CONFIGS = 7;
  // data, tags, one line per row, a 512-row macro, a depth of two tiles, and two flop arrays
  localparam int unsigned DEPTH[CONFIGS] = '{4096, 256, 24, 512, 1500, 64, 3};
  localparam int unsigned WIDTH[CONFIGS] = '{576, 608, 512, 100, 70, 64, 17};

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        done         [CONFIGS];
  int unsigned errors       [CONFIGS];

  always #5 clk = ~clk;

  for (genvar index = 0; index < CONFIGS; index++) begin : g_config
    sram_1p_bench #(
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
      $display("PASS tb_sram_1p: %0d shapes", CONFIGS);
    end else begin
      $fatal(1, "FAIL tb_sram_1p: %0d errors", total);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "FAIL tb_sram_1p: watchdog");
  end

endmodule
