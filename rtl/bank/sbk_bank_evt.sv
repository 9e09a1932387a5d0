module sbk_bank_evt
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input sbk_err_evt_t tag_err,
    input sbk_err_evt_t data_err,
    input sbk_err_evt_t fill_err,

    output sbk_err_evt_t err,
    output logic         lost
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SOURCES = 3;

  sbk_err_evt_t [  DEPTH-1:0] queue_q;
  sbk_err_evt_t [  DEPTH-1:0] queue_next;
  logic         [COUNT_W-1:0] count_q;
  logic         [COUNT_W-1:0] count_next;
  sbk_err_evt_t [SOURCES-1:0] incoming;
  logic                       dropped;

  assign incoming = {fill_err, data_err, tag_err};

  // The head leaves every cycle; new events join behind it in source order.
  always_comb begin
    queue_next = queue_q;
    count_next = count_q;
    dropped    = 1'b0;
    if (count_q != '0) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        queue_next[i] = queue_q[i+1];
      end
      count_next = count_q - 1'b1;
    end
    for (int source = 0; source < SOURCES; source++) begin
      if (incoming[source].valid) begin
        if (count_next == COUNT_W'(DEPTH)) begin
          dropped = 1'b1;
        end else begin
          queue_next[count_next] = incoming[source];
          count_next = count_next + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      lost    <= 1'b0;
    end else begin
      count_q <= count_next;
      lost    <= dropped;
    end
  end

  always_ff @(posedge clk) begin
    queue_q <= queue_next;
  end

  always_comb begin
    err       = queue_q[0];
    err.valid = count_q != '0;
  end

endmodule
