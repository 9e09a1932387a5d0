module sbk_bank_arb_sva
  import sbk_pkg::*;
(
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
    input logic                 req_valid,
    input logic                 req_ready,
    input logic [    SRC_W-1:0] req_src
);

  logic [NUM_PORTS+2:0] issues;
  assign issues = {correct_issue, fill_issue, engine_issue, port_issue};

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
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid == (correct_valid || fill_valid || engine_valid || port_valid != '0))
  else $error("request valid does not match the sources");

endmodule
