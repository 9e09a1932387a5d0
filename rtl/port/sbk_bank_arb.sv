module sbk_bank_arb
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // port queues of this bank
    input  logic     [NUM_PORTS-1:0] port_valid,
    input  sbk_req_t [NUM_PORTS-1:0] port_req,
    output logic     [NUM_PORTS-1:0] port_issue,

    // engine input and the bank's own requesters
    sbk_queue_if.arb engine_q,
    sbk_queue_if.arb fill_q,
    sbk_queue_if.arb correct_q,

    // prefetch queue, taken only when no other source is valid
    sbk_queue_if.arb pf_q,

    input logic [NUM_PORTS:0][WEIGHT_W-1:0] weight,

    sbk_bank_req_if.arb bank_req
);

  localparam int unsigned SHARED = NUM_PORTS + 1;
  localparam int unsigned SHARED_W = $clog2(SHARED);
  localparam logic [SHARED_W-1:0] LAST_SHARED = SHARED_W'(SHARED - 1);
  localparam int unsigned SHARED_SPAN = 2 ** SHARED_W;

  logic     [     SHARED-1:0]               shared_valid;
  sbk_req_t [     SHARED-1:0]               shared_req;
  logic     [     SHARED-1:0][WEIGHT_W-1:0] share;
  logic     [   SHARED_W-1:0]               turn;
  logic     [   WEIGHT_W-1:0]               used;
  logic     [SHARED_SPAN-1:0][WEIGHT_W-1:0] share_span;
  logic                                     keep;
  logic     [     SHARED-1:0][  SHARED-1:0] ahead;
  logic     [     SHARED-1:0][  SHARED-1:0] ahead_upper;
  logic     [     SHARED-1:0]               grant;
  logic                                     shared_found;
  logic     [   SHARED_W-1:0]               shared_index;
  sbk_req_t                                 shared_pick;
  logic                                     stay;
  logic                                     take;
  logic                                     shared_take;
  logic                                     prefetch_grant;

  assign shared_valid = {engine_q.valid, port_valid};
  assign shared_req   = {engine_q.req, port_req};

  // padded to every value of a source index, so a read past the last source gives zero
  assign share_span   = $bits(share_span)'(share);

  // sources ahead of each source in a search that starts at first
  function automatic logic [SHARED-1:0][SHARED-1:0] order_from(input logic [SHARED_W-1:0] first);
    logic [SHARED-1:0][SHARED-1:0] order;
    for (int source = 0; source < SHARED; source++) begin
      for (int other = 0; other < SHARED; other++) begin
        order[source][other] = (other < source)
            ? (SHARED_W'(other) >= first || SHARED_W'(source) < first)
            : (SHARED_W'(other) >= first && SHARED_W'(source) < first && other != source);
      end
    end
    return order;
  endfunction

  localparam logic [SHARED-1:0][SHARED-1:0] ORDER_AT_RESET = order_from('0);

  // A weight of zero counts as one. The weights are registered here, so a new weight applies
  // one cycle after it is written.
  logic [SHARED-1:0][WEIGHT_W-1:0] share_next;

  always_comb begin
    for (int source = 0; source < SHARED; source++) begin
      share_next[source] = (weight[source] == '0) ? WEIGHT_W'(1) : weight[source];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share <= {SHARED{WEIGHT_W'(1)}};
    end else begin
      share <= share_next;
    end
  end

  // The source holding the turn keeps it for as many grants as its weight, then the turn moves
  // to the next valid source in index order. The search therefore starts at the turn while it
  // has grants left and after it otherwise. That order is worked out for the next cycle and
  // registered, so only the valids are late, and they meet the order in one step.
  logic [   SHARED_W-1:0]               turn_next;
  logic [   WEIGHT_W-1:0]               used_next;
  logic [SHARED_SPAN-1:0][WEIGHT_W-1:0] share_next_span;
  logic [     SHARED-1:0][  SHARED-1:0] ahead_idle;
  logic [     SHARED-1:0][  SHARED-1:0] ahead_take;
  logic [     SHARED-1:0][  SHARED-1:0] ahead_next;

  // search start for a turn and its grants so far
  function automatic logic [SHARED_W-1:0] start_of(input logic [SHARED_W-1:0] holder,
                                                   input logic [WEIGHT_W-1:0] granted,
                                                   input logic [WEIGHT_W-1:0] limit);
    if (granted < limit) return holder;
    return (holder == LAST_SHARED) ? '0 : holder + 1'b1;
  endfunction

  assign keep = used < share_span[turn];

  always_comb begin
    turn_next = turn;
    used_next = used;
    if (shared_take) begin
      if (stay) begin
        used_next = used + 1'b1;
      end else begin
        turn_next = shared_index;
        used_next = WEIGHT_W'(1);
      end
    end
  end

  // The order after a grant is formed beside the order without one, and the late grant picks.
  assign share_next_span = $bits(share_next_span)'(share_next);
  assign ahead_idle = order_from(start_of(turn, used, share_next_span[turn]));
  assign ahead_take = stay ? order_from(
      start_of(turn, used + 1'b1, share_next_span[turn])
  ) : order_from(
      start_of(shared_index, WEIGHT_W'(1), share_next_span[shared_index])
  );

  assign ahead_next = shared_take ? ahead_take : ahead_idle;

  // Only the pairs above the diagonal are stored. A source is never ahead of itself, and of two
  // sources exactly one is ahead of the other.
  for (genvar source = 0; source < SHARED; source++) begin : g_ahead_row
    for (genvar other = 0; other < SHARED; other++) begin : g_ahead
      if (other > source) begin : g_stored
        logic ahead_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            ahead_q <= ORDER_AT_RESET[source][other];
          end else begin
            ahead_q <= ahead_next[source][other];
          end
        end

        assign ahead_upper[source][other] = ahead_q;
        assign ahead[source][other] = ahead_q;
      end else begin : g_derived
        logic unused_next;

        // read from the stored half only, so the two halves form no loop
        assign unused_next = ahead_next[source][other];
        assign ahead_upper[source][other] = 1'b0;
        assign ahead[source][other] = (other < source) ? !ahead_upper[other][source] : 1'b0;
      end
    end
  end

  always_comb begin
    for (int source = 0; source < SHARED; source++) begin
      grant[source] = shared_valid[source] && !(|(shared_valid & ahead[source]));
    end
  end

  assign shared_found = |shared_valid;

  always_comb begin
    shared_index = '0;
    shared_pick  = '0;
    for (int source = 0; source < SHARED; source++) begin
      if (grant[source]) shared_index = shared_index | SHARED_W'(source);
      shared_pick = shared_pick | (grant[source] ? shared_req[source] : '0);
    end
  end

  assign stay = keep && shared_index == turn;

  // The prefetch is one more input of the shared select, picked when no shared source is valid,
  // so the set index meets one more AND-OR term and the shared grants do not see the prefetch.
  assign prefetch_grant = pf_q.valid && !shared_found;

  // correction passes, then fill passes, then the shared sources, then the prefetch
  always_comb begin
    bank_req.valid = 1'b1;
    if (correct_q.valid) begin
      bank_req.src = SRC_CORRECT;
      bank_req.req = correct_q.req;
    end else if (fill_q.valid) begin
      bank_req.src = SRC_FILL;
      bank_req.req = fill_q.req;
    end else begin
      bank_req.valid = shared_found || pf_q.valid;
      bank_req.src   = prefetch_grant ? SRC_PREFETCH : SRC_W'(shared_index);
      bank_req.req   = shared_pick | (prefetch_grant ? pf_q.req : '0);
    end
  end

  // a taken prefetch leaves the turn and the search order alone
  assign take = bank_req.valid && bank_req.ready;
  assign shared_take = take && !correct_q.valid && !fill_q.valid && shared_found;
  assign correct_q.issue = take && correct_q.valid;
  assign fill_q.issue = take && !correct_q.valid && fill_q.valid;
  assign pf_q.issue = take && !correct_q.valid && !fill_q.valid && prefetch_grant;
  assign engine_q.issue = shared_take && grant[SHARED_W'(SRC_ENGINE)];
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_issue[port] = shared_take && grant[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
      used <= '0;
    end else begin
      turn <= turn_next;
      used <= used_next;
    end
  end

endmodule
