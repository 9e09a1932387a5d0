module sbk_cover_top
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [NUM_PORTS-1:0] arvalid,
    input logic [NUM_PORTS-1:0] arready,
    input logic [NUM_PORTS-1:0] awvalid,
    input logic [NUM_PORTS-1:0] awready,
    input logic [NUM_PORTS-1:0] rvalid,
    input logic [NUM_PORTS-1:0] bvalid
);

  // Reset is the event here, so these points have no disable condition.
  logic reset_q;
  logic busy_q;
  logic ready_seen_q;
  logic address_taken;

  assign address_taken = |(arvalid & arready) || |(awvalid & awready);

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    busy_q  <= rst_n && (|arvalid || |awvalid || |rvalid || |bvalid);
    if (!rst_n) ready_seen_q <= 1'b0;
    else if (|arready || |awready) ready_seen_q <= 1'b1;
  end

  cp_reset_traffic :
  cover property (@(posedge clk) !rst_n && !reset_q && busy_q);
  cp_reset_first_access :
  cover property (@(posedge clk) rst_n && init_done && !ready_seen_q && address_taken);

endmodule
