module sbk_mshr_write_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // miss entries and their targets
    input mshr_state_e  [MSHRS_PER_BANK-1:0] state,
    input logic                              alloc,
    input logic         [        MSHR_W-1:0] alloc_idx,
    input logic                              alloc_preload,
    input logic                              alloc_prefetch,
    input logic         [   LINE_ADDR_W-1:0] alloc_line,
    input logic                              merge,
    input logic         [        MSHR_W-1:0] merge_idx,
    input mshr_target_t                      target,
    input logic                              beat,
    input logic         [        MSHR_W-1:0] beat_mshr,
    input logic                              beat_err,

    // fill pass at D
    input logic                          pass,
    input logic                          pass_bypass,
    input logic        [     MSHR_W-1:0] pass_idx,
    input logic        [   NUM_WAYS-1:0] tag_write_install,
    input tag_entry_t  [   NUM_WAYS-1:0] tag_write_row,
    input logic                          eb_alloc,
    input eb_kind_e                      eb_kind,
    input logic        [LINE_ADDR_W-1:0] eb_line,
    input logic        [MAX_TARGETS-1:0] eb_target_valid,
    input sbk_target_t [MAX_TARGETS-1:0] eb_targets,

    // responses of the entries
    input logic  [MSHRS_PER_BANK-1:0] emit,
    input logic                       rsp_push,
    input logic                       rsp_is_write,
    input logic  [        PORT_W-1:0] rsp_port,
    input logic  [        RTAG_W-1:0] rsp_rtag,
    input resp_e                      rsp_resp
);

  localparam int unsigned COUNT_W = TARGET_W + 1;

  typedef logic [MAX_TARGETS-1:0] slot_vec_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // lowest owed slot of the port and tag that a response names
  function automatic slot_vec_t answered_slot(
      input slot_vec_t owed, input mshr_slot_t [MAX_TARGETS-1:0] slots,
      input logic [PORT_W-1:0] port, input logic [RTAG_W-1:0] rtag);
    slot_vec_t found;
    found = '0;
    for (int slot = MAX_TARGETS - 1; slot >= 0; slot--) begin
      if (owed[slot] && slots[slot].port == port && slots[slot].rtag == rtag) begin
        found = slot_vec_t'(1) << slot;
      end
    end
    return found;
  endfunction

  // slots that a buffer record carries as the entry took them
  function automatic slot_vec_t record_slots(input mshr_slot_t [MAX_TARGETS-1:0] slots,
                                             input slot_vec_t valid,
                                             input sbk_target_t [MAX_TARGETS-1:0] targets);
    slot_vec_t carried;
    for (int slot = 0; slot < MAX_TARGETS; slot++) begin
      carried[slot] = valid[slot] && targets[slot].port == slots[slot].port
          && targets[slot].rtag == slots[slot].rtag
          && (targets[slot].poisoned || targets[slot].exokay == slots[slot].exokay);
    end
    return carried;
  endfunction

  // write targets of every entry, kept from the allocations and merges
  slot_vec_t  [MSHRS_PER_BANK-1:0]                  owed_q;
  logic       [MSHRS_PER_BANK-1:0][    COUNT_W-1:0] count_q;
  logic       [MSHRS_PER_BANK-1:0]                  failed_q;
  logic       [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] line_q;
  mshr_slot_t [MSHRS_PER_BANK-1:0][MAX_TARGETS-1:0] slots_q;

  logic       [MSHRS_PER_BANK-1:0]                  alloc_here;
  logic       [MSHRS_PER_BANK-1:0]                  merge_here;
  logic       [MSHRS_PER_BANK-1:0]                  takes_target;
  logic       [MSHRS_PER_BANK-1:0][   TARGET_W-1:0] next_slot;
  slot_vec_t  [MSHRS_PER_BANK-1:0]                  answered;
  slot_vec_t  [MSHRS_PER_BANK-1:0]                  handed;
  slot_vec_t  [MSHRS_PER_BANK-1:0]                  left;
  logic       [MSHRS_PER_BANK-1:0]                  answer_found;
  logic                                             handover;
  mshr_slot_t                                       stored;

  assign handover        = pass && pass_bypass && eb_alloc && eb_kind == EB_BYPASS;
  assign stored.is_write = target.is_write;
  assign stored.port     = target.port;
  assign stored.rtag     = target.rtag;
  assign stored.exokay   = target.resp == RESP_EXOKAY;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      alloc_here[i] = alloc && alloc_idx == MSHR_W'(i);
      merge_here[i] = merge && merge_idx == MSHR_W'(i);
      takes_target[i] = (alloc_here[i] && !alloc_preload && !alloc_prefetch) || merge_here[i];
      next_slot[i] = alloc_here[i] ? '0 : count_q[i][TARGET_W-1:0];
      answered[i] = (emit[i] && rsp_push && rsp_is_write) ?
          answered_slot(owed_q[i], slots_q[i], rsp_port, rsp_rtag) : '0;
      handed[i] = (handover && pass_idx == MSHR_W'(i)) ?
          record_slots(slots_q[i], eb_target_valid, eb_targets) & owed_q[i] : '0;
      left[i] = owed_q[i] & ~answered[i] & ~handed[i];
      answer_found[i] = |answered[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q   <= '0;
      count_q  <= '0;
      failed_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        if (alloc_here[i]) begin
          count_q[i]  <= COUNT_W'(takes_target[i]);
          failed_q[i] <= 1'b0;
          owed_q[i]   <= slot_vec_t'(takes_target[i] && target.is_write);
        end else begin
          if (merge_here[i]) count_q[i] <= count_q[i] + 1'b1;
          if (beat && beat_err && beat_mshr == MSHR_W'(i)) failed_q[i] <= 1'b1;
          owed_q[i] <= left[i] | ((merge_here[i] && target.is_write)
              ? slot_vec_t'(1) << next_slot[i] : '0);
        end
      end
    end
  end

  // read only where a slot is owed
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (alloc_here[i]) line_q[i] <= alloc_line;
      if (takes_target[i]) slots_q[i][next_slot[i]] <= stored;
    end
  end

  // entry of the fill pass
  slot_vec_t                    pass_owed;
  logic                         pass_failed;
  logic       [LINE_ADDR_W-1:0] pass_line;
  mshr_slot_t [MAX_TARGETS-1:0] pass_slots;
  logic                         install_dirty;
  logic                         install_any_dirty;

  always_comb begin
    pass_owed   = '0;
    pass_failed = 1'b0;
    pass_line   = '0;
    pass_slots  = '0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (pass_idx == MSHR_W'(i)) begin
        pass_owed   = owed_q[i];
        pass_failed = failed_q[i];
        pass_line   = line_q[i];
        pass_slots  = slots_q[i];
      end
    end
    install_dirty     = |tag_write_install;
    install_any_dirty = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (tag_write_install[way]) begin
        install_dirty     = install_dirty && tag_write_row[way].dirty;
        install_any_dirty = install_any_dirty || tag_write_row[way].dirty;
      end
    end
  end

  slot_vec_t              record_match;
  logic                   record_exact;
  logic      [MSHR_W-1:0] answer_idx;

  assign record_match = record_slots(pass_slots, eb_target_valid, eb_targets);
  assign record_exact = eb_target_valid == pass_owed && record_match == pass_owed
      && eb_line == pass_line;

  always_comb begin
    answer_idx = '0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (emit[i]) answer_idx = MSHR_W'(i);
    end
  end

  // Every operand of the checks below is a register of this checker, taken one cycle after the
  // event, so the checks see one consistent cycle whichever way the simulator samples at the edge.
  logic                           pass_q;
  logic                           bypass_q;
  logic                           failed_pass_q;
  logic      [        MSHR_W-1:0] pass_idx_q;
  slot_vec_t                      pass_owed_q;
  logic                           install_q;
  logic                           install_dirty_q;
  logic                           install_any_dirty_q;
  logic                           buffer_q;
  logic                           record_exact_q;
  logic                           answer_q;
  logic                           answer_found_q;
  logic                           answer_failed_q;
  logic      [        MSHR_W-1:0] answer_idx_q;
  resp_e                          answer_resp_q;
  logic      [MSHRS_PER_BANK-1:0] busy_q;
  logic      [MSHRS_PER_BANK-1:0] realloc_q;
  slot_vec_t [MSHRS_PER_BANK-1:0] left_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q    <= 1'b0;
      answer_q  <= 1'b0;
      busy_q    <= '0;
      realloc_q <= '0;
      left_q    <= '0;
    end else begin
      pass_q   <= pass;
      answer_q <= rsp_push && rsp_is_write;
      for (int i = 0; i < MSHRS_PER_BANK; i++) begin
        busy_q[i]    <= state[i] != MS_IDLE;
        realloc_q[i] <= alloc_here[i] && state[i] != MS_IDLE;
      end
      left_q <= left;
    end
  end

  always_ff @(posedge clk) begin
    bypass_q            <= pass_bypass;
    failed_pass_q       <= pass_failed;
    pass_idx_q          <= pass_idx;
    pass_owed_q         <= pass_owed;
    install_q           <= |tag_write_install;
    install_dirty_q     <= install_dirty;
    install_any_dirty_q <= install_any_dirty;
    buffer_q            <= handover;
    record_exact_q      <= record_exact;
    answer_found_q      <= |(emit & answer_found);
    answer_failed_q     <= |(emit & failed_q);
    answer_idx_q        <= answer_idx;
    answer_resp_q       <= rsp_resp;
  end

  // fill pass of an entry with write targets
  write_pass_installs_dirty :
  assert property (pass_q && !bypass_q && !failed_pass_q && |pass_owed_q
                   |-> install_q && install_dirty_q)
  else $error("sbk_mshr: write pass of entry %0d installed no dirty line", $sampled(pass_idx_q));

  write_pass_bypass_buffered :
  assert property (pass_q && bypass_q && !failed_pass_q && |pass_owed_q
                   |-> buffer_q && record_exact_q)
  else $error("sbk_mshr: bypass of entry %0d left writes unbuffered", $sampled(pass_idx_q));

  // fill pass of an entry with no write target
  read_pass_installs_clean :
  assert property (pass_q && !bypass_q && !failed_pass_q && !(|pass_owed_q)
                   |-> !install_any_dirty_q)
  else $error("sbk_mshr: read pass of entry %0d installed a dirty line", $sampled(pass_idx_q));

  read_pass_bypass_unbuffered :
  assert property (pass_q && bypass_q && !(|pass_owed_q) |-> !buffer_q)
  else $error("sbk_mshr: bypass of entry %0d buffered a write it lacks", $sampled(pass_idx_q));

  // answers to write targets
  write_answer_owed :
  assert property (answer_q |-> answer_found_q)
  else $error("sbk_mshr: entry %0d answered a write it does not owe", $sampled(answer_idx_q));

  failed_fill_write_error :
  assert property (answer_q && answer_failed_q |-> answer_resp_q == RESP_SLVERR)
  else $error("sbk_mshr: failed entry %0d answered a write without SLVERR", $sampled(answer_idx_q));

  for (genvar i = 0; i < MSHRS_PER_BANK; i++) begin : g_entry
    logic freed;

    assign freed = busy_q[i] && (state[i] == MS_IDLE || realloc_q[i]);

    write_target_answered_before_free :
    assert property (freed |-> left_q[i] == '0)
    else $error("sbk_mshr: entry %0d freed with writes %b unanswered", i, $sampled(left_q[i]));
  end

endmodule
