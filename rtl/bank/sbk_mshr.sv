module sbk_mshr
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // lookup at C
    output logic [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] lines,
    output logic [MSHRS_PER_BANK-1:0]                  visible,

    // entries for the prefetch terms at C and the prefetch events at D
    output logic [MSHRS_PER_BANK-1:0]             idle,
    output logic [MSHRS_PER_BANK-1:0]             prefetch,
    output logic [MSHRS_PER_BANK-1:0][PART_W-1:0] parts,

    // state read at D
    output logic [MSHRS_PER_BANK-1:0]           has_read,
    output logic [MSHRS_PER_BANK-1:0]           full,
    output logic                                free_any,
    output logic [        MSHR_W-1:0]           free_idx,
    output logic [     MAX_PARTS-1:0]           part_full,
    input  logic [     MAX_PARTS-1:0][MSHR_W:0] cfg_quota,

    // updates at D
    input logic                           alloc,
    input logic         [     MSHR_W-1:0] alloc_idx,
    input line_source_e                   alloc_source,
    input logic         [       EB_W-1:0] alloc_eb_idx,
    input logic         [LINE_ADDR_W-1:0] alloc_line,
    input logic         [     PART_W-1:0] alloc_part,
    input logic                           alloc_preload,
    input logic                           alloc_prefetch,
    input logic                           merge,
    input logic         [     MSHR_W-1:0] merge_idx,
    input mshr_target_t                   target,
    input logic         [     LINE_W-1:0] wdata,
    input logic         [ LINE_BYTES-1:0] wstrb,
    input logic                           pass,
    input logic                           pass_bypass,
    input logic         [     MSHR_W-1:0] pass_idx,

    // entry of the fill pass at D
    output logic         [    LINE_BYTES-1:0] pass_wr_bytes,
    output logic                              pass_has_write,
    output logic         [WORDS_PER_LINE-1:0] pass_poison,
    output logic         [        LINE_W-1:0] pass_data,
    output mshr_target_t [   MAX_TARGETS-1:0] pass_targets,
    output logic         [   MAX_TARGETS-1:0] pass_target_valid,
    output logic                              pass_preload,
    output logic                              pass_prefetch,
    output logic                              pass_failed,

    // fill pass requester
    output logic      fill_valid,
    output sbk_req_t  fill_req,
    input  logic      fill_issue,
    // only the outcome of fill passes is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sbk_dres_t dres,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      eb_free,

    // fill reads and forwarded lines
    output logic                      ar_valid,
    input  logic                      ar_ready,
    output logic [   LINE_ADDR_W-1:0] ar_line,
    output logic [        MSHR_W-1:0] ar_mshr,
    input  logic                      r_valid,
    input  logic [        MSHR_W-1:0] r_mshr,
    input  logic [    AXI_DATA_W-1:0] r_data,
    input  logic                      r_last,
    input  logic                      r_err,
    input  logic [               1:0] r_poison,
    input  logic                      fwd_valid,
    input  logic [        MSHR_W-1:0] fwd_mshr,
    input  logic [        LINE_W-1:0] fwd_data,
    input  logic [WORDS_PER_LINE-1:0] fwd_poison,
    input  logic [    EB_ENTRIES-1:0] eb_busy,

    // responses
    output logic     rsp_push,
    output sbk_rsp_t rsp_line,
    input  logic     rsp_space,

    // wake levels
    output logic                 wake_mshr_free,
    output logic [MAX_PARTS-1:0] wake_quota_free,
    output logic [MAX_MSHRS-1:0] wake_mshr_busy,

    output sbk_err_evt_t fill_err
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned COUNT_W = MSHR_W + 1;
  localparam int unsigned IDX_W = $clog2(MSHRS_PER_BANK);

  typedef logic [MSHRS_PER_BANK-1:0] entry_vec_t;

  // one-hot of the lowest entry, then its index, so neither is a chain over the entries
  function automatic entry_vec_t lowest_one(input entry_vec_t entries);
    entry_vec_t below;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      below[i] = |(entries & ((entry_vec_t'(1) << i) - entry_vec_t'(1)));
    end
    return entries & ~below;
  endfunction

  function automatic logic [MSHR_W-1:0] index_of(input entry_vec_t one);
    logic [MSHR_W-1:0] entry;
    entry = '0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (one[i]) entry = entry | MSHR_W'(i);
    end
    return entry;
  endfunction

  function automatic logic [MSHR_W-1:0] lowest(input entry_vec_t entries);
    return index_of(lowest_one(entries));
  endfunction

  // lowest entry at or after a start index, wrapping
  function automatic logic [MSHR_W-1:0] round_robin(input entry_vec_t entries,
                                                    input logic [MSHR_W-1:0] start);
    entry_vec_t upper;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      upper[i] = entries[i] && MSHR_W'(i) >= start;
    end
    return (upper != '0) ? lowest(upper) : lowest(entries);
  endfunction

  // entries
  mshr_state_e  [MSHRS_PER_BANK-1:0]                     state;
  logic         [MSHRS_PER_BANK-1:0][        PART_W-1:0] part;
  logic         [MSHRS_PER_BANK-1:0][          EB_W-1:0] eb_idx;
  logic         [MSHRS_PER_BANK-1:0][        LINE_W-1:0] data;
  logic         [MSHRS_PER_BANK-1:0][    LINE_BYTES-1:0] wr_bytes;
  entry_vec_t                                            has_write;
  logic         [MSHRS_PER_BANK-1:0][WORDS_PER_LINE-1:0] poison;
  mshr_target_t [MSHRS_PER_BANK-1:0][   MAX_TARGETS-1:0] targets;
  logic         [MSHRS_PER_BANK-1:0][   MAX_TARGETS-1:0] target_valid;
  mshr_target_t [MSHRS_PER_BANK-1:0]                     emit_target;
  entry_vec_t                                            failed;
  entry_vec_t                                            preload;
  entry_vec_t                                            emit_last;
  entry_vec_t                                            leaving;
  entry_vec_t                                            pass_ends_bypass;
  entry_vec_t                                            pass_ends_install;
  entry_vec_t                                            fill_failed;
  logic         [     MAX_PARTS-1:0][MSHRS_PER_BANK-1:0] owned;
  entry_vec_t                                            emit;
  entry_vec_t                                            ar_done;
  entry_vec_t                                            in_flight_q;

  for (genvar i = 0; i < MSHRS_PER_BANK; i++) begin : g_entry
    sbk_mshr_entry u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .alloc            (alloc && alloc_idx == MSHR_W'(i)),
        .merge            (merge && merge_idx == MSHR_W'(i)),
        .alloc_preload    (alloc_preload),
        .alloc_prefetch   (alloc_prefetch),
        .alloc_line       (alloc_line),
        .alloc_part       (alloc_part),
        .alloc_source     (alloc_source),
        .alloc_eb_idx     (alloc_eb_idx),
        .target           (target),
        .wdata            (wdata),
        .wstrb            (wstrb),
        .pass_done        (pass && pass_idx == MSHR_W'(i)),
        .pass_bypass      (pass_bypass),
        .ar_done          (ar_done[i]),
        .beat             (r_valid && r_mshr == MSHR_W'(i)),
        .beat_data        (r_data),
        .beat_last        (r_last),
        .beat_err         (r_err),
        .beat_poison      (r_poison),
        .forward          (fwd_valid && fwd_mshr == MSHR_W'(i)),
        .forward_data     (fwd_data),
        .forward_poison   (fwd_poison),
        .eb_busy          (eb_busy[eb_idx[i]]),
        .emit             (emit[i]),
        .state            (state[i]),
        .line             (lines[i]),
        .part             (part[i]),
        .eb_idx           (eb_idx[i]),
        .preload          (preload[i]),
        .prefetch         (prefetch[i]),
        .visible          (visible[i]),
        .has_read         (has_read[i]),
        .has_write        (has_write[i]),
        .full             (full[i]),
        .data             (data[i]),
        .wr_bytes         (wr_bytes[i]),
        .poison           (poison[i]),
        .failed           (failed[i]),
        .targets          (targets[i]),
        .target_valid     (target_valid[i]),
        .emit_target      (emit_target[i]),
        .emit_last        (emit_last[i]),
        .leaving          (leaving[i]),
        .pass_ends_bypass (pass_ends_bypass[i]),
        .pass_ends_install(pass_ends_install[i]),
        .fill_failed      (fill_failed[i])
    );
  end

  entry_vec_t allocated;
  entry_vec_t pass_wait;
  entry_vec_t fill_wait;
  entry_vec_t responding;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      idle[i]       = state[i] == MS_IDLE;
      pass_wait[i]  = state[i] == MS_PASS;
      fill_wait[i]  = state[i] == MS_FILL_REQ;
      responding[i] = state[i] == MS_RESPOND;
    end
  end

  assign allocated = ~idle;
  assign parts     = part;

  // entry of the fill pass at D
  always_comb begin
    pass_wr_bytes     = wr_bytes[pass_idx[IDX_W-1:0]];
    pass_has_write    = has_write[pass_idx[IDX_W-1:0]];
    pass_poison       = poison[pass_idx[IDX_W-1:0]];
    pass_data         = data[pass_idx[IDX_W-1:0]];
    pass_targets      = targets[pass_idx[IDX_W-1:0]];
    pass_target_valid = target_valid[pass_idx[IDX_W-1:0]];
    pass_preload      = preload[pass_idx[IDX_W-1:0]];
    pass_prefetch     = prefetch[pass_idx[IDX_W-1:0]];
    pass_failed       = failed[pass_idx[IDX_W-1:0]];
  end

  // free set for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  entry_vec_t              free_next;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_vec_t              idle_below;
  logic                    emit_frees;
  logic                    emit_hold_q;
  logic       [MSHR_W-1:0] emit_idx_q;
  logic       [MSHR_W-1:0] rr_q;
  logic       [MSHR_W-1:0] emit_pick;
  logic       [ IDX_W-1:0] emit_index;
  logic                    emit_valid;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      idle_below[i] = |(idle & ((entry_vec_t'(1) << i) - entry_vec_t'(1)));
    end
  end

  // An entry answering its last target this cycle can be allocated again at once. It joins the
  // idle entries only at the last multiplexer, because the response choice settles late.
  assign emit_frees = emit_valid && emit_last[emit_index];
  assign free_next  = idle | (emit & emit_last);
  assign free_any   = |idle || emit_frees;
  assign free_idx   = (emit_frees && !idle_below[emit_index]) ? emit_pick : lowest(idle);

  // quota per partition, counted over allocated entries
  logic [MAX_PARTS-1:0][COUNT_W-1:0] held_q;
  logic [MAX_PARTS-1:0][COUNT_W-1:0] held_kept;
  logic [MAX_PARTS-1:0][COUNT_W-1:0] held_next;
  logic [MAX_PARTS-1:0][COUNT_W-1:0] quota;
  logic [MAX_PARTS-1:0]              freeing;
  logic [MAX_PARTS-1:0]              leaving_soon;

  always_comb begin
    for (int p = 0; p < MAX_PARTS; p++) begin
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        owned[p][i] = allocated[i] && part[i] == PART_W'(p);
      end
      freeing[p]      = |(owned[p] & emit & emit_last);
      leaving_soon[p] = |(owned[p] & (responding | in_flight_q));
      if (cfg_quota[p] == '0) begin
        quota[p] = COUNT_W'(1);
      end else if (32'(cfg_quota[p]) > MSHRS_PER_BANK) begin
        quota[p] = COUNT_W'(MSHRS_PER_BANK);
      end else begin
        quota[p] = cfg_quota[p];
      end
      // an entry that frees this cycle is owned, so held is at least 1 when freeing is set
      part_full[p]       = freeing[p] ? held_q[p] > quota[p] : held_q[p] >= quota[p];
      wake_quota_free[p] = held_q[p] < quota[p] || leaving_soon[p];
    end
  end

  // Allocated entries per partition are counted as they come and go, so that the quota check
  // starts from registers. An allocation only takes an idle or leaving entry. The allocation and
  // a pass that frees its entry are decided late, so they select between sums at the end.
  entry_vec_t                 pass_entry;
  logic       [MAX_PARTS-1:0] held_add;
  logic       [MAX_PARTS-1:0] held_drop;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      pass_entry[i] = pass_idx == MSHR_W'(i);
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      held_kept[p] = held_q[p] - COUNT_W'($countones(owned[p] & leaving));
      held_add[p] = alloc && alloc_part == PART_W'(p);
      held_drop[p] = pass && (pass_bypass ? |(pass_entry & owned[p] & pass_ends_bypass)
                                          : |(pass_entry & owned[p] & pass_ends_install));
      if (held_add[p] == held_drop[p]) begin
        held_next[p] = held_kept[p];
      end else if (held_add[p]) begin
        held_next[p] = held_kept[p] + 1'b1;
      end else begin
        held_next[p] = held_kept[p] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  // Wake levels rise as soon as the pass that frees the resource is in flight.
  assign wake_mshr_free = |(idle | responding | in_flight_q);

  always_comb begin
    wake_mshr_busy = '0;
    wake_mshr_busy[MSHRS_PER_BANK-1:0] = visible & ~in_flight_q;
  end

  // fill pass requester
  // The pass offered to the arbiter sits in a register, so the tag RAM address does not wait for
  // the entry states. An entry ready for its pass is offered one cycle later.
  entry_vec_t              pass_ready;
  entry_vec_t              offer_hot;
  entry_vec_t              offer_next;
  logic                    offer_q;
  logic       [MSHR_W-1:0] offer_idx_q;
  logic                    offer_load;
  logic                    blocked_q;
  logic                    fill_reject;

  assign pass_ready  = pass_wait & ~in_flight_q;
  assign fill_valid  = offer_q && (!blocked_q || eb_free);
  assign fill_reject = dres.valid && dres.src == SRC_FILL && !dres.accept;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      offer_hot[i] = offer_q && offer_idx_q == MSHR_W'(i);
    end
  end

  assign offer_next = pass_ready & ~offer_hot;
  assign offer_load = !offer_q || fill_issue;

  // A refused pass is offered again first, and the offer goes round robin from the last one, so
  // no entry's pass is overtaken by more than the other entries' passes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q     <= 1'b0;
      offer_idx_q <= '0;
    end else if (fill_reject) begin
      offer_q     <= 1'b1;
      offer_idx_q <= pass_idx;
    end else if (offer_load) begin
      offer_q     <= |offer_next;
      offer_idx_q <= round_robin(offer_next, offer_idx_q);
    end
  end

  always_comb begin
    fill_req      = '0;
    fill_req.op   = OP_FILL;
    fill_req.line = lines[offer_idx_q[IDX_W-1:0]];
    fill_req.part = part[offer_idx_q[IDX_W-1:0]];
    fill_req.mshr = offer_idx_q;
  end

  // A rejected pass takes every younger pass with it, so all restart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      blocked_q   <= 1'b0;
    end else begin
      if (fill_reject) begin
        in_flight_q <= '0;
      end else begin
        for (int i = 0; i < MSHRS_PER_BANK; i++) begin
          if (fill_issue && offer_idx_q == MSHR_W'(i)) in_flight_q[i] <= 1'b1;
          if (pass && pass_idx == MSHR_W'(i)) in_flight_q[i] <= 1'b0;
        end
      end
      if (fill_reject) begin
        blocked_q <= dres.reason == RSN_EB_FULL;
      end else if (eb_free) begin
        blocked_q <= 1'b0;
      end
    end
  end

  // fill read address, held until taken
  logic              ar_hold_q;
  logic [MSHR_W-1:0] ar_idx_q;

  assign ar_valid = ar_hold_q || |fill_wait;
  assign ar_mshr  = ar_hold_q ? ar_idx_q : lowest(fill_wait);
  assign ar_line  = lines[ar_mshr[IDX_W-1:0]];

  always_comb begin
    ar_done = '0;
    ar_done[ar_mshr[IDX_W-1:0]] = ar_valid && ar_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_hold_q <= 1'b0;
      ar_idx_q  <= '0;
    end else begin
      ar_hold_q <= ar_valid && !ar_ready;
      ar_idx_q  <= ar_mshr;
    end
  end

  // responses, one target per cycle, one entry at a time

  assign emit_pick  = emit_hold_q ? emit_idx_q : round_robin(responding, rr_q);
  assign emit_index = emit_pick[IDX_W-1:0];
  assign emit_valid = |responding && rsp_space;

  always_comb begin
    emit = '0;
    emit[emit_index] = emit_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_hold_q <= 1'b0;
      emit_idx_q  <= '0;
      rr_q        <= '0;
    end else if (emit_valid) begin
      emit_hold_q <= !emit_last[emit_index];
      emit_idx_q  <= emit_pick;
      if (emit_last[emit_index]) rr_q <= emit_pick + 1'b1;
    end
  end

  mshr_target_t                      next_target;
  logic         [BEATS_PER_LINE-1:0] next_beat_err;

  assign next_target   = emit_target[emit_index];
  assign next_beat_err = failed[emit_index] ? '1 : beat_errors(poison[emit_index]);

  always_comb begin
    rsp_push          = emit_valid;
    rsp_line.is_write = next_target.is_write;
    rsp_line.port     = next_target.port;
    rsp_line.rtag     = next_target.rtag;
    rsp_line.resp     = failed[emit_index] ? RESP_SLVERR : next_target.resp;
    rsp_line.beat_err = '0;
    rsp_line.data     = '0;
    if (!next_target.is_write) begin
      rsp_line.beat_err = next_beat_err;
      rsp_line.resp     = read_resp(next_beat_err, next_target.resp);
      rsp_line.data     = data[emit_index];
    end
  end

  // failed fills are logged when their last beat arrives
  logic [IDX_W-1:0] failed_idx;

  assign failed_idx = IDX_W'(lowest(fill_failed));

  logic                   fill_err_valid_q;
  logic [LINE_ADDR_W-1:0] fill_err_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_err_valid_q <= 1'b0;
    end else begin
      fill_err_valid_q <= |fill_failed;
    end
  end

  always_ff @(posedge clk) begin
    fill_err_line_q <= lines[failed_idx];
  end

  // a failed fill names no way
  always_comb begin
    fill_err.valid = fill_err_valid_q;
    fill_err.etype = ERR_DN_FILL;
    fill_err.line  = fill_err_line_q;
    fill_err.bank  = BANK_W'(BANK_INDEX);
    fill_err.set   = line_set(fill_err_line_q, BANK_BITS, SET_BITS);
    fill_err.way   = '0;
  end

endmodule
