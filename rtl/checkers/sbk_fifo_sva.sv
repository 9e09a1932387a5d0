module sbk_fifo_sva #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic [COUNT_W-1:0] next_count;

  assign next_count = count + COUNT_W'(in_valid && in_ready) - COUNT_W'(out_valid && out_ready);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // fill level
  count_in_range :
  assert property (count <= COUNT_W'(DEPTH))
  else $error("sbk_fifo: count %0d above depth %0d", count, DEPTH);

  count_follows_handshakes :
  assert property (1'b1 |=> count == $past(next_count))
  else $error("sbk_fifo: count does not follow push and pop");

  // handshake outputs
  ready_when_not_full :
  assert property (in_ready == (count != COUNT_W'(DEPTH)))
  else $error("sbk_fifo: in_ready wrong for count %0d", count);

  valid_when_not_empty :
  assert property (out_valid == (count != '0))
  else $error("sbk_fifo: out_valid wrong for count %0d", count);

  // a waiting head stays put
  head_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("sbk_fifo: head changed before it was taken");

  // a push into an empty queue is the next head
  push_into_empty_is_head :
  assert property (in_valid && in_ready && count == '0 |=> out_valid && out_data == $past(in_data))
  else $error("sbk_fifo: head is not the word pushed into the empty queue");

  known_controls :
  assert property (!$isunknown({in_ready, out_valid, count}))
  else $error("sbk_fifo: unknown control output");

  // reset leaves it empty
  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0)
  else $error("sbk_fifo: not empty after reset");

  // coverage of full and back to back traffic
  full_seen :
  cover property (count == COUNT_W'(DEPTH));

  push_and_pop_seen :
  cover property (in_valid && in_ready && out_valid && out_ready);

endmodule
