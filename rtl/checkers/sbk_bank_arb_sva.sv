module sbk_bank_arb_sva
  import sbk_pkg::*;
#(
    parameter int unsigned TURN_W = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] port_valid,
    input logic [NUM_PORTS-1:0] port_issue,
    input logic                 engine_valid,
    input logic                 engine_issue,
    input logic                 fill_valid,
    input logic                 fill_issue,
    input logic                 correct_valid,
    input logic                 correct_issue,
    input logic                 pf_valid,
    input logic                 pf_issue,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic [    SRC_W-1:0] req_src,
    input logic [   TURN_W-1:0] turn,
    input logic [ WEIGHT_W-1:0] used
);

  logic [NUM_PORTS+3:0] issues;
  logic                 others_valid;

  assign issues = {pf_issue, correct_issue, fill_issue, engine_issue, port_issue};
  assign others_valid = correct_valid || fill_valid || engine_valid || port_valid != '0;

  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issues))
  else $error("more than one source issued");

  issue_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) (issues != '0) == (req_valid && req_ready))
  else $error("issue without a taken request, or a taken request without issue");

  issue_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (port_issue & ~port_valid) == '0)
  else $error("issue of a port queue that is not valid");

  correction_first :
  assert property (@(posedge clk) disable iff (!rst_n) correct_valid |-> req_valid && req_src == SRC_CORRECT)
  else $error("correction pass not ahead of every other source");

  fill_second :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !correct_valid |-> req_valid && req_src == SRC_FILL)
  else $error("fill pass not ahead of the shared sources");

  valid_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid == (others_valid || pf_valid))
  else $error("request valid does not match the sources");

  // prefetch queue
  prefetch_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_src == SRC_PREFETCH |-> !others_valid)
  else $error("prefetch offered while another source is valid");

  prefetch_when_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_valid && !others_valid |-> req_valid && req_src == SRC_PREFETCH)
  else $error("prefetch not offered to an otherwise idle bank");

  prefetch_issue_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |-> pf_valid)
  else $error("issue of a prefetch queue that is not valid");

  prefetch_issue_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_issue == (req_valid && req_ready && req_src == SRC_PREFETCH))
  else $error("prefetch issue does not match a taken prefetch");

  prefetch_keeps_turn :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |=> $stable(turn) && $stable(used))
  else $error("a prefetch grant changed the round-robin turn");

endmodule
