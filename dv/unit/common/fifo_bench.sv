module fifo_bench #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 5000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  sbk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  task automatic fail(string message);
    errors++;
    $display("ERROR: fifo depth %0d: %s", DEPTH, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "FAIL fifo depth %0d: stopped at %0d errors", DEPTH, errors);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] queue[$];
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned push_percent;
    int unsigned pop_percent;

    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // traffic phases: filling, draining, balanced
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(20, 95);
        pop_percent  = $urandom_range(20, 95);
      end

      // a reset in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        queue.delete();
        if (count != '0 || out_valid || !in_ready) begin
          fail("not empty after reset");
        end
      end

      in_valid  = $urandom_range(99) < push_percent;
      in_data   = WIDTH'($urandom);
      out_ready = $urandom_range(99) < pop_percent;
      #1;

      // outputs against the scoreboard
      if (32'(count) != queue.size()) begin
        fail($sformatf("count %0d, expected %0d", count, queue.size()));
      end
      if (in_ready != (queue.size() < DEPTH)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, queue.size()));
      end
      if (out_valid != (queue.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, queue.size()));
      end
      if (out_valid && queue.size() != 0 && out_data != queue[0]) begin
        fail($sformatf("head %h, expected %h", out_data, queue[0]));
      end
      full_cycles += int'(queue.size() == DEPTH);

      @(posedge clk);
      if (out_valid && out_ready) begin
        void'(queue.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes++;
      end
      #1;
    end
    if (full_cycles == 0) begin
      fail("never full");
    end
    $display("fifo depth %0d: %0d pushes, %0d pops, %0d cycles full", DEPTH, pushes, pops,
             full_cycles);
    done = 1'b1;
  end

endmodule
