module sbk_handshake_sva #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // valid holds until taken, with the payload unchanged
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("payload changed while waiting for ready");

  no_unknown_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("valid is unknown");

endmodule
