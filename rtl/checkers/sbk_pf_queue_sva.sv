module sbk_pf_queue_sva
  import sbk_pkg::*;
#(
    parameter  int unsigned BANK_INDEX = 0,
    parameter  int unsigned BANK_BITS  = 2,
    localparam int unsigned COUNT_W    = $clog2(PF_QUEUE_DEPTH + 1),
    localparam int unsigned UPPER_W    = LINE_ADDR_W - BANK_BITS
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic     [      NUM_PORTS-1:0]              picked,
    input logic                                        push,
    input logic     [    LINE_ADDR_W-1:0]              push_line,
    input logic     [        COUNT_W-1:0]              count,
    input logic     [PF_FILTER_LINES-1:0][UPPER_W-1:0] filter,
    input logic     [PF_FILTER_LINES-1:0]              filter_valid,
    input logic                                        valid,
    input sbk_req_t                                    req,
    input logic                                        issue
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(PF_QUEUE_DEPTH);

  logic     filtered;
  sbk_req_t bare;

  // The filter keeps the bits above the bank index, which own_bank checks on every offer.
  always_comb begin
    filtered = 1'b0;
    for (int index = 0; index < PF_FILTER_LINES; index++) begin
      if (filter_valid[index] && filter[index] == push_line[LINE_ADDR_W-1:BANK_BITS])
        filtered = 1'b1;
    end
    bare      = req;
    bare.op   = op_e'('0);
    bare.line = '0;
    bare.part = '0;
    bare.port = '0;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  no_push_when_full :
  assert property (push |-> count != FULL)
  else $error("sbk_pf_queue %0d: push into a full queue", BANK_INDEX);

  pop_only_valid :
  assert property (issue |-> valid)
  else $error("sbk_pf_queue %0d: issue of an empty queue", BANK_INDEX);

  count_in_range :
  assert property (count <= FULL)
  else $error("sbk_pf_queue %0d: count %0d above the depth", BANK_INDEX, count);

  count_follows :
  assert property (1'b1 |=> count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(issue)))
  else $error("sbk_pf_queue %0d: count does not follow push and issue", BANK_INDEX);

  valid_from_count :
  assert property (valid == (count != '0))
  else $error("sbk_pf_queue %0d: valid disagrees with the count", BANK_INDEX);

  offer_held :
  assert property (valid && !issue |=> valid && $stable(req))
  else $error("sbk_pf_queue %0d: offer changed before its issue", BANK_INDEX);

  push_into_empty_offered :
  assert property (push && count == '0 |=> valid && req.line == $past(push_line))
  else $error("sbk_pf_queue %0d: line pushed into the empty queue is not offered", BANK_INDEX);

  // request record
  prefetch_record :
  assert property (valid |-> req.op == OP_PREFETCH && bare == '0)
  else $error("sbk_pf_queue %0d: offer is not a bare prefetch record", BANK_INDEX);

  own_bank :
  assert property (valid |-> line_bank(req.line, BANK_BITS) == BANK_W'(BANK_INDEX))
  else $error("sbk_pf_queue %0d: offer of a line of another bank", BANK_INDEX);

  // one candidate per cycle, never one the filter holds
  one_pick :
  assert property ($onehot0(picked))
  else $error("sbk_pf_queue %0d: more than one candidate picked", BANK_INDEX);

  push_needs_pick :
  assert property (push |-> picked != '0)
  else $error("sbk_pf_queue %0d: push without a picked candidate", BANK_INDEX);

  no_push_of_filtered :
  assert property (push |-> !filtered)
  else $error("sbk_pf_queue %0d: filtered line %h pushed", BANK_INDEX, $sampled(push_line));

  known_controls :
  assert property (!$isunknown({valid, count, picked, push}))
  else $error("sbk_pf_queue %0d: unknown control", BANK_INDEX);

  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0 && filter_valid == '0)
  else $error("sbk_pf_queue %0d: not empty after reset", BANK_INDEX);

  full_seen :
  cover property (count == FULL);

  filtered_seen :
  cover property (picked != '0 && filtered);

endmodule
