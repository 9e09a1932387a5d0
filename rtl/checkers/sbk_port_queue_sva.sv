module sbk_port_queue_sva #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PTR_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             space,
    input logic             valid,
    input logic             issue,
    input logic             accept,
    input logic             reject,
    input logic             blocked,
    input logic             wake_level,
    input logic [PTR_W-1:0] tail,
    input logic [PTR_W-1:0] issue_ptr,
    input logic [PTR_W-1:0] commit_ptr
);

  logic [PTR_W-1:0] held;
  logic [PTR_W-1:0] in_flight;

  assign held = tail - commit_ptr;
  assign in_flight = issue_ptr - commit_ptr;

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> space)
  else $error("push into a full queue");

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= PTR_W'(DEPTH))
  else $error("queue holds more than its depth");

  issue_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= held)
  else $error("issue pointer passed the tail");

  issue_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> valid)
  else $error("issue of a queue that shows no request");

  result_needs_flight :
  assert property (@(posedge clk) disable iff (!rst_n) accept || reject |-> in_flight != '0)
  else $error("stage D result for a queue with nothing issued");

  blocked_is_silent :
  assert property (@(posedge clk) disable iff (!rst_n) blocked && !wake_level |-> !valid)
  else $error("blocked queue shows a request while its reason holds");

  rewind_on_reject :
  assert property (@(posedge clk) disable iff (!rst_n) reject |=> issue_ptr == $past(commit_ptr))
  else $error("reject did not rewind the issue pointer");

endmodule
