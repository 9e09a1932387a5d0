module tb_fifo;

  localparam int unsigned CONFIGS = 6;
  localparam int unsigned DEPTH[CONFIGS] = '{1, 2, 3, 4, 5, 16};

  logic        clk = 1'b0;
  logic        done       [CONFIGS];
  int unsigned errors     [CONFIGS];

  always #5 clk = ~clk;

  for (genvar index = 0; index < CONFIGS; index++) begin : g_config
    fifo_bench #(
        .DEPTH(DEPTH[index]),
        .WIDTH(8 + index)
    ) u_bench (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int unsigned total;
    for (int index = 0; index < CONFIGS; index++) begin
      wait (done[index]);
    end
    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("PASS tb_fifo: depths 1, 2, 3, 4, 5 and 16");
    end else begin
      $fatal(1, "FAIL tb_fifo: %0d errors", total);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "FAIL tb_fifo: watchdog");
  end

endmodule
