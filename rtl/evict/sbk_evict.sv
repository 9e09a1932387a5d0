module sbk_evict
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    sbk_eb_if.evict   eb   [NUM_BANKS],
    sbk_rsp_if.source wdone,
    sbk_wb_if.evict   wb,

    // a clean entry is still waiting for its B
    output logic clean_busy
);

  localparam int unsigned SEL_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned BANK_SPAN = 2 ** SEL_W;
  localparam int unsigned ENTRY_W = LINE_W + LINE_BYTES + WORDS_PER_LINE;

  typedef enum logic [2:0] {
    ST_FREE     = 3'd0,
    ST_RESERVED = 3'd1,
    ST_FILLED   = 3'd2,
    ST_ISSUED   = 3'd3,
    ST_ACKED    = 3'd4
  } entry_state_e;

  typedef logic [EB_ENTRIES-1:0] entry_vec_t;

  // lowest set bit
  function automatic logic [EB_W-1:0] first_entry(input entry_vec_t vec);
    logic [EB_W-1:0] index;
    index = '0;
    for (int i = EB_ENTRIES - 1; i >= 0; i--) begin
      if (vec[i]) index = EB_W'(i);
    end
    return index;
  endfunction

  // lowest set bit and whether there is one, as a tree of depth EB_W
  function automatic logic [EB_W:0] lowest_entry(input entry_vec_t vec);
    entry_vec_t                            node_found;
    logic       [EB_ENTRIES-1:0][EB_W-1:0] node_index;
    node_found = vec;
    node_index = '0;
    for (int level = 0; level < EB_W; level++) begin
      for (int n = 0; n < (EB_ENTRIES >> (level + 1)); n++) begin
        if (node_found[2*n]) begin
          node_index[n] = node_index[2*n];
        end else begin
          node_index[n] = node_index[2*n+1] | (EB_W'(1) << level);
        end
        node_found[n] = node_found[2*n] || node_found[2*n+1];
      end
    end
    return {node_found[0], node_index[0]};
  endfunction

  // first set bit at or after start, wrapping
  function automatic logic [EB_W-1:0] next_entry(input entry_vec_t vec,
                                                 input logic [EB_W-1:0] start);
    entry_vec_t            upper;
    logic                  upper_found;
    logic       [EB_W-1:0] upper_index;
    logic                  any_found;
    logic       [EB_W-1:0] any_index;
    for (int i = 0; i < EB_ENTRIES; i++) upper[i] = vec[i] && EB_W'(i) >= start;
    {upper_found, upper_index} = lowest_entry(upper);
    {any_found, any_index}     = lowest_entry(vec);
    return upper_found ? upper_index : any_found ? any_index : '0;
  endfunction

  function automatic logic [SEL_W-1:0] next_bank(input logic [NUM_BANKS-1:0] vec,
                                                 input logic [SEL_W-1:0] start);
    logic [SEL_W-1:0] index;
    logic [SEL_W-1:0] probe;
    logic             found;
    index = '0;
    found = 1'b0;
    for (int i = 0; i < NUM_BANKS; i++) begin
      probe = SEL_W'((int'(start) + i) & (NUM_BANKS - 1));
      if (!found && vec[probe]) begin
        index = probe;
        found = 1'b1;
      end
    end
    return index;
  endfunction

  function automatic logic [TARGET_W-1:0] first_target(input logic [MAX_TARGETS-1:0] vec);
    logic [TARGET_W-1:0] index;
    index = '0;
    for (int i = MAX_TARGETS - 1; i >= 0; i--) begin
      if (vec[i]) index = TARGET_W'(i);
    end
    return index;
  endfunction

  // bits set in a vector, as a balanced adder tree
  function automatic logic [EB_W:0] count_entries(input entry_vec_t vec);
    logic [EB_ENTRIES-1:0][EB_W:0] node;
    for (int i = 0; i < EB_ENTRIES; i++) node[i] = (EB_W + 1)'(vec[i]);
    for (int level = 0; level < EB_W; level++) begin
      for (int n = 0; n < (EB_ENTRIES >> (level + 1)); n++) begin
        node[n] = node[2*n] + node[2*n+1];
      end
    end
    return node[0];
  endfunction

  // entry state
  entry_state_e                    state_q         [EB_ENTRIES];
  entry_vec_t                      newest_q;
  entry_vec_t                      full_q;
  entry_vec_t                      clean_q;
  entry_vec_t                      error_q;
  entry_vec_t                      pred_valid_q;
  entry_vec_t                      pred_hot_q      [EB_ENTRIES];
  entry_vec_t                      claim_q;
  logic          [      SEL_W-1:0] claim_bank_q    [EB_ENTRIES];
  logic          [     MSHR_W-1:0] claim_mshr_q    [EB_ENTRIES];
  logic          [MAX_TARGETS-1:0] target_valid_q  [EB_ENTRIES];
  sbk_target_t   [MAX_TARGETS-1:0] targets_q       [EB_ENTRIES];
  logic          [LINE_ADDR_W-1:0] line_q          [EB_ENTRIES];

  entry_vec_t                      active;
  entry_vec_t                      free_vec;
  entry_vec_t                      has_data;
  entry_vec_t                      filled;
  entry_vec_t                      acked;
  entry_vec_t                      pending_targets;

  // bank side, flattened
  logic          [  NUM_BANKS-1:0] alloc;
  sbk_eb_alloc_t                   alloc_rec       [ NUM_BANKS];
  logic          [LINE_ADDR_W-1:0] lookup_line     [ NUM_BANKS];
  logic          [  NUM_BANKS-1:0] claim;
  logic          [       EB_W-1:0] claim_idx       [ NUM_BANKS];
  logic          [     MSHR_W-1:0] claim_mshr      [ NUM_BANKS];
  logic          [  NUM_BANKS-1:0] data_valid;
  sbk_eb_data_t                    victim          [ NUM_BANKS];
  sbk_eb_data_t                    victim_span     [ BANK_SPAN];
  sbk_eb_data_t                    victim_write;

  // grants
  logic          [      SEL_W-1:0] rotate_q;
  logic          [  NUM_BANKS-1:0] slot_valid;
  entry_vec_t                      slot_hot        [ NUM_BANKS];
  logic          [       EB_W-1:0] slot_idx        [ NUM_BANKS];
  logic          [  NUM_BANKS-1:0] grant_valid;
  entry_vec_t                      grant_hot       [ NUM_BANKS];
  logic          [       EB_W-1:0] grant_idx       [ NUM_BANKS];

  // per-entry events
  entry_vec_t                      lookup_match    [ NUM_BANKS];
  entry_vec_t                      alloc_hit       [ NUM_BANKS];
  entry_vec_t                      alloc_set;
  entry_vec_t                      newest_clear;
  entry_vec_t                      claim_set;
  entry_vec_t                      fill_set;
  entry_vec_t                      issue_set;
  entry_vec_t                      ack_set;
  entry_vec_t                      release_set;
  entry_vec_t                      forward_set;

  // data writes
  logic          [      SEL_W-1:0] write_ptr_q;
  logic          [      SEL_W-1:0] write_bank;
  logic                            write_en;
  logic          [  NUM_BANKS-1:0] data_ready;
  logic          [       EB_W-1:0] write_idx;

  // read port
  entry_vec_t                      forward_cand;
  entry_vec_t                      issue_cand;
  logic          [       EB_W-1:0] forward_ptr_q;
  logic          [       EB_W-1:0] issue_ptr_q;
  logic          [       EB_W-1:0] forward_pick;
  logic          [       EB_W-1:0] issue_pick;
  logic                            forward_want;
  logic                            issue_want;
  logic                            forward_take;
  logic                            issue_take;
  logic                            issue_turn_q;
  logic                            read_en;
  logic          [       EB_W-1:0] read_idx;
  logic          [    ENTRY_W-1:0] read_data;
  logic                            forward_out_q;
  logic          [      SEL_W-1:0] forward_bank_q;
  logic          [     MSHR_W-1:0] forward_mshr_q;
  logic                            issue_out_q;
  logic          [  NUM_BANKS-1:0] forward_valid;

  // completions
  entry_vec_t                      done_cand;
  logic          [       EB_W-1:0] done_ptr_q;
  logic          [       EB_W-1:0] done_pick;
  logic                            next_active_q;
  logic          [       EB_W-1:0] next_idx_q;
  logic          [MAX_TARGETS-1:0] next_valid_q;
  sbk_target_t   [MAX_TARGETS-1:0] next_targets_q;
  logic                            next_error_q;
  logic          [   TARGET_W-1:0] next_target;
  logic                            next_last;
  logic                            next_move;
  logic                            next_load;
  logic                            done_active_q;
  logic          [       EB_W-1:0] done_idx_q;
  logic          [   TARGET_W-1:0] done_target_q;
  logic          [     PORT_W-1:0] done_port_q;
  logic          [     RTAG_W-1:0] done_rtag_q;
  resp_e                           done_resp_q;
  logic                            done_take;
  logic                            done_fire;

  // interface arrays to vectors
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_in
    assign alloc[b]       = eb[b].alloc;
    assign alloc_rec[b]   = eb[b].alloc_rec;
    assign lookup_line[b] = eb[b].lookup_line;
    assign claim[b]       = eb[b].claim;
    assign claim_idx[b]   = eb[b].claim_idx;
    assign claim_mshr[b]  = eb[b].claim_mshr;
    assign data_valid[b]  = eb[b].data_valid;
    assign victim[b]      = eb[b].data;
  end

  // victims padded to every value of a bank index, so a one-bank build reads no entry past the end
  for (genvar b = 0; b < BANK_SPAN; b++) begin : g_bank_span
    assign victim_span[b] = (b < NUM_BANKS) ? victim[b%NUM_BANKS] : '0;
  end

  // state summaries
  always_comb begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      active[e]   = state_q[e] != ST_FREE;
      free_vec[e] = state_q[e] == ST_FREE;
      has_data[e] = state_q[e] inside {ST_FILLED, ST_ISSUED, ST_ACKED};
      filled[e]   = state_q[e] == ST_FILLED;
      acked[e]    = state_q[e] == ST_ACKED;
      pending_targets[e] = target_valid_q[e] != '0;
    end
  end

  // free entries in index order, dealt to banks in rotating order
  // Slot k is the free entry with exactly k free entries below it. The free entries below each
  // entry are counted up to NUM_BANKS only, as thermometer codes in a prefix tree, so the slots
  // are found side by side in a depth of log2 EB_ENTRIES small steps.
  typedef logic [NUM_BANKS:0] level_t;

  // thermometer sum of two counts, bit j set for a sum of at least j, bit 0 always set
  function automatic level_t level_sum(input level_t left, input level_t right);
    level_t sum;
    sum = '0;
    for (int j = 0; j <= NUM_BANKS; j++) begin
      for (int i = 0; i <= j; i++) sum[j] = sum[j] | (left[i] & right[j-i]);
    end
    return sum;
  endfunction

  // one-hot vector to its index
  function automatic logic [EB_W-1:0] hot_index(input entry_vec_t hot);
    logic [EB_W-1:0] index;
    index = '0;
    for (int i = 0; i < EB_ENTRIES; i++) begin
      if (hot[i]) index = index | EB_W'(i);
    end
    return index;
  endfunction

  always_comb begin
    level_t [EB_ENTRIES-1:0] upto;
    level_t [EB_ENTRIES-1:0] below;
    for (int e = 0; e < EB_ENTRIES; e++) upto[e] = level_t'({free_vec[e], 1'b1});
    for (int distance = 1; distance < EB_ENTRIES; distance *= 2) begin
      for (int e = EB_ENTRIES - 1; e >= distance; e--) begin
        upto[e] = level_sum(upto[e], upto[e-distance]);
      end
    end
    below[0] = level_t'(1);
    for (int e = 1; e < EB_ENTRIES; e++) below[e] = upto[e-1];
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int e = 0; e < EB_ENTRIES; e++) begin
        slot_hot[k][e] = free_vec[e] && below[e][k] && !below[e][k+1];
      end
      slot_valid[k] = upto[EB_ENTRIES-1][k+1];
      slot_idx[k]   = hot_index(slot_hot[k]);
    end
  end

  // slot dealt to a bank: the rotation, with the owner of the buffer swapped into slot 0
  function automatic logic [SEL_W-1:0] slot_of(input int unsigned bank,
                                               input logic [SEL_W-1:0] rotate, input logic owned,
                                               input logic [SEL_W-1:0] owner);
    logic [SEL_W-1:0] own_slot;
    logic [SEL_W-1:0] owner_slot;
    own_slot   = SEL_W'((bank + NUM_BANKS - int'(rotate)) & (NUM_BANKS - 1));
    owner_slot = SEL_W'((int'(owner) + NUM_BANKS - int'(rotate)) & (NUM_BANKS - 1));
    if (!owned) return own_slot;
    if (SEL_W'(bank) == owner) return '0;
    if (own_slot == '0) return owner_slot;
    return own_slot;
  endfunction

  // Ownership: a bank whose wait order has a first for an entry asks for the buffer, and the
  // wanting banks own it in turn. The owner is dealt slot 0, so the last free entry is promised to
  // it alone, and its promise stays while it does not allocate. A tenure ends when the owner's
  // first is done at D (seen one cycle later) or when the owner no longer wants, and the next
  // wanting bank after it in index order follows, also after a time without an owner.
  logic [NUM_BANKS-1:0] want;
  logic [NUM_BANKS-1:0] done;
  logic                 owner_valid_q;
  logic [    SEL_W-1:0] owner_q;
  logic                 owner_done_q;
  logic                 owner_took;
  logic                 owner_ends;
  logic                 owner_valid_next;
  logic [    SEL_W-1:0] owner_next;
  logic [    SEL_W-1:0] owner_after;
  logic [    SEL_W-1:0] rotate_next;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_want
    assign want[b] = eb[b].want;
    assign done[b] = eb[b].done;
  end

  assign owner_after = SEL_W'((int'(owner_q) + 1) & (NUM_BANKS - 1));
  assign owner_ends  = owner_valid_q && (owner_done_q || !want[owner_q]);
  assign owner_took  = owner_valid_q && alloc[owner_q];
  assign rotate_next = SEL_W'((int'(rotate_q) + 1) & (NUM_BANKS - 1));

  always_comb begin
    owner_valid_next = owner_valid_q && !owner_ends;
    owner_next       = owner_q;
    if (!owner_valid_next && want != '0) begin
      owner_valid_next = 1'b1;
      owner_next       = next_bank(want, owner_after);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      owner_done_q  <= 1'b0;
    end else begin
      owner_valid_q <= owner_valid_next;
      owner_q       <= owner_next;
      // a first done ends the tenure it was done in, not the next owner's
      owner_done_q  <= owner_valid_q && done[owner_q] && owner_valid_next && owner_next == owner_q;
    end
  end

  always_comb begin
    logic [SEL_W-1:0] slot;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot           = slot_of(b, rotate_q, owner_valid_q, owner_q);
      grant_valid[b] = slot_valid[slot];
      grant_hot[b]   = slot_hot[slot];
      grant_idx[b]   = slot_idx[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= SEL_W'((int'(rotate_q) + 1) & (NUM_BANKS - 1));
    end
  end

  // Banks decide at D on a registered promise of their grant, because the grant itself is a
  // search over the entry states. A bank may allocate only under its promise, so at most as many
  // entries as promises leave the free set in one cycle, and a bank is promised the next cycle's
  // grant when the free entries less those promises exceed the slot it will be dealt. The owner's
  // own allocation is counted instead of its promise, so its promise does not drop every other
  // cycle; the late allocation only selects between two compares made beforehand.
  logic [NUM_BANKS-1:0] promise_q;
  logic [NUM_BANKS-1:0] promise_keep;
  logic [NUM_BANKS-1:0] promise_used;
  logic [       EB_W:0] free_count;
  logic [       EB_W:0] promised;
  logic [     EB_W+1:0] free_left;
  logic [     EB_W+1:0] free_left_used;

  assign free_count = count_entries(free_vec);
  assign promised = (EB_W + 1)'($countones(
      promise_q
  )) - (EB_W + 1)'(owner_valid_q && promise_q[owner_q]);
  assign free_left = (EB_W + 2)'(free_count) - (EB_W + 2)'(promised);
  assign free_left_used = free_left - 1'b1;

  always_comb begin
    logic [EB_W+1:0] slot_next;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot_next       = (EB_W + 2)'(slot_of(b, rotate_next, owner_valid_next, owner_next));
      promise_keep[b] = !free_left[EB_W+1] && free_left > slot_next;
      promise_used[b] = !free_left_used[EB_W+1] && free_left_used > slot_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promise_q <= '0;
    end else begin
      promise_q <= owner_took ? promise_used : promise_keep;
    end
  end

  // lookups and reservation matches on registered state
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < EB_ENTRIES; e++) begin
        lookup_match[b][e] = active[e] && newest_q[e] && line_q[e] == lookup_line[b];
        alloc_hit[b][e]    = active[e] && newest_q[e] && line_q[e] == alloc_rec[b].line;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lookup
    assign eb[b].lookup_hit  = |lookup_match[b];
    assign eb[b].lookup_idx  = first_entry(lookup_match[b]);
    assign eb[b].lookup_full = |(lookup_match[b] & full_q);
    assign eb[b].grant_valid = grant_valid[b];
    assign eb[b].grant_idx   = grant_idx[b];
    assign eb[b].grant_ready = promise_q[b];
    assign eb[b].busy        = active;
  end

  // entry events
  always_comb begin
    alloc_set    = '0;
    newest_clear = '0;
    claim_set    = '0;
    fill_set     = '0;
    issue_set    = '0;
    ack_set      = '0;
    forward_set  = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc[b]) begin
        alloc_set    = alloc_set | grant_hot[b];
        newest_clear = newest_clear | alloc_hit[b];
      end
      if (claim[b]) claim_set[claim_idx[b]] = 1'b1;
    end
    if (write_en) fill_set[write_idx] = 1'b1;
    if (issue_take) issue_set[issue_pick] = 1'b1;
    if (forward_take) forward_set[forward_pick] = 1'b1;
    if (wb.b_valid) ack_set[wb.b_idx] = 1'b1;
  end

  // An entry stays while a claim is pending or arrives in this very cycle, because the claiming MSHR
  // reads it later and a reused entry would hand it another line.
  always_comb begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      release_set[e] = acked[e] && !claim_q[e] && !claim_set[e] && !pending_targets[e];
    end
  end

  // entry control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < EB_ENTRIES; e++) begin
        state_q[e]        <= ST_FREE;
        target_valid_q[e] <= '0;
      end
      newest_q     <= '0;
      pred_valid_q <= '0;
      claim_q      <= '0;
      error_q      <= '0;
    end else begin
      for (int e = 0; e < EB_ENTRIES; e++) begin
        unique case (state_q[e])
          ST_FREE:     if (alloc_set[e]) state_q[e] <= ST_RESERVED;
          ST_RESERVED: if (fill_set[e]) state_q[e] <= ST_FILLED;
          ST_FILLED:   if (issue_set[e]) state_q[e] <= ST_ISSUED;
          ST_ISSUED:   if (ack_set[e]) state_q[e] <= ST_ACKED;
          ST_ACKED:    if (release_set[e]) state_q[e] <= ST_FREE;
          default:     state_q[e] <= ST_FREE;
        endcase

        if (alloc_set[e]) newest_q[e] <= 1'b1;
        else if (newest_clear[e] || release_set[e]) newest_q[e] <= 1'b0;

        if (claim_set[e]) claim_q[e] <= 1'b1;
        else if (forward_set[e]) claim_q[e] <= 1'b0;

        if (ack_set[e]) error_q[e] <= wb.b_err || wb.b_poison;

        // the older entry of the line must see its B first
        if (pred_valid_q[e] && |(ack_set & pred_hot_q[e])) pred_valid_q[e] <= 1'b0;
      end

      for (int e = 0; e < EB_ENTRIES; e++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (alloc[b] && grant_hot[b][e]) begin
            pred_valid_q[e]   <= |(alloc_hit[b] & ~acked & ~ack_set);
            target_valid_q[e] <= alloc_rec[b].target_valid;
          end
        end
      end

      if (done_fire) target_valid_q[done_idx_q][done_target_q] <= 1'b0;
    end
  end

  // entry contents
  always_ff @(posedge clk) begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc[b] && grant_hot[b][e]) begin
          line_q[e]    <= alloc_rec[b].line;
          full_q[e]    <= alloc_rec[b].full;
          clean_q[e]   <= alloc_rec[b].kind == EB_CLEAN;
          targets_q[e] <= alloc_rec[b].targets;
          pred_hot_q[e] <= alloc_hit[b];
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (claim[b]) begin
        claim_bank_q[claim_idx[b]] <= SEL_W'(b);
        claim_mshr_q[claim_idx[b]] <= claim_mshr[b];
      end
    end
  end

  assign clean_busy = |(clean_q & active & ~acked);

  // victim register writes, one per cycle
  assign write_bank = next_bank(data_valid, write_ptr_q);
  assign write_en = |data_valid;
  assign victim_write = victim_span[write_bank];
  assign write_idx = victim_write.idx;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_data_ready
    assign data_ready[b]    = write_en && write_bank == SEL_W'(b);
    assign eb[b].data_ready = data_ready[b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (write_en) begin
      write_ptr_q <= SEL_W'((int'(write_bank) + 1) & (NUM_BANKS - 1));
    end
  end

  // read port shared by forwards and write-backs
  always_comb begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      forward_cand[e] = claim_q[e] && has_data[e];
      issue_cand[e]   = filled[e] && !pred_valid_q[e];
    end
  end

  assign forward_pick = next_entry(forward_cand, forward_ptr_q);
  assign issue_pick   = next_entry(issue_cand, issue_ptr_q);
  assign forward_want = |forward_cand;
  assign issue_want   = |issue_cand && wb.req_ready;
  assign issue_take   = issue_want && (!forward_want || issue_turn_q);
  assign forward_take = forward_want && !issue_take;
  assign read_en      = issue_take || forward_take;
  assign read_idx     = issue_take ? issue_pick : forward_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_ptr_q <= '0;
      issue_ptr_q   <= '0;
      issue_turn_q  <= 1'b0;
      forward_out_q <= 1'b0;
      issue_out_q   <= 1'b0;
    end else begin
      if (forward_take) forward_ptr_q <= forward_pick + 1'b1;
      if (issue_take) issue_ptr_q <= issue_pick + 1'b1;
      if (issue_want && forward_want) issue_turn_q <= !issue_take;
      forward_out_q <= forward_take;
      issue_out_q   <= issue_take;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_take) begin
      forward_bank_q <= claim_bank_q[forward_pick];
      forward_mshr_q <= claim_mshr_q[forward_pick];
    end
  end

  sbk_sram_2p #(
      .DEPTH(EB_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (write_en),
      .write_addr(write_idx),
      .write_data({victim_write.poison, victim_write.strb, victim_write.data}),
      .read_en   (read_en),
      .read_addr (read_idx),
      .read_data (read_data)
  );

  // forwarded lines
  // The line is registered here after the data array's read, so that the bank takes it from a
  // register and not from the array's slow read data. The claiming miss entry waits for it, so
  // the cycle only lengthens a miss served from the buffer.
  logic                      forward_send_q;
  logic [         SEL_W-1:0] forward_send_bank_q;
  logic [        MSHR_W-1:0] forward_send_mshr_q;
  logic [        LINE_W-1:0] forward_data_q;
  logic [WORDS_PER_LINE-1:0] forward_poison_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_send_q <= 1'b0;
    end else begin
      forward_send_q <= forward_out_q;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_out_q) begin
      forward_send_bank_q <= forward_bank_q;
      forward_send_mshr_q <= forward_mshr_q;
      forward_data_q      <= read_data[LINE_W-1:0];
      forward_poison_q    <= read_data[ENTRY_W-1-:WORDS_PER_LINE];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_forward
    assign forward_valid[b] = forward_send_q && forward_send_bank_q == SEL_W'(b);
    assign eb[b].fwd_valid  = forward_valid[b];
    assign eb[b].fwd_mshr   = forward_send_mshr_q;
    assign eb[b].fwd_data   = forward_data_q;
    assign eb[b].fwd_poison = forward_poison_q;
  end

  // write-backs
  assign wb.req_valid   = issue_take;
  assign wb.req_idx     = issue_pick;
  assign wb.req_line    = line_q[issue_pick];
  assign wb.line_valid  = issue_out_q;
  assign wb.line_data   = read_data[LINE_W-1:0];
  assign wb.line_strb   = read_data[LINE_W+:LINE_BYTES];
  assign wb.line_poison = read_data[ENTRY_W-1-:WORDS_PER_LINE];
  assign wb.b_line      = line_q[wb.b_idx];

  // bypass write completions, one target per cycle
  // The next target is picked a cycle ahead into the done registers, which drive the response
  // channel alone. An entry in either stage is left out of the pick, since its target bits clear
  // only as its completions are taken.
  always_comb begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      done_cand[e] = acked[e] && pending_targets[e]
          && !(next_active_q && next_idx_q == EB_W'(e))
          && !(done_active_q && done_idx_q == EB_W'(e));
    end
  end

  assign done_pick   = next_entry(done_cand, done_ptr_q);
  assign next_target = first_target(next_valid_q);
  assign next_last   = (next_valid_q & ~(MAX_TARGETS'(1) << next_target)) == '0;
  assign done_fire   = done_active_q && wdone.ready;
  assign done_take   = !done_active_q || wdone.ready;
  assign next_move   = next_active_q && done_take;
  assign next_load   = (!next_active_q || (next_move && next_last)) && |done_cand;

  // The picked entry's targets and error are copied when it is picked. The entry is acknowledged
  // by then, so neither changes in the entry except for the targets that this copy retires.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_active_q <= 1'b0;
      next_idx_q    <= '0;
      next_valid_q  <= '0;
      done_ptr_q    <= '0;
    end else if (next_load) begin
      next_active_q <= 1'b1;
      next_idx_q    <= done_pick;
      next_valid_q  <= target_valid_q[done_pick];
      done_ptr_q    <= done_pick + 1'b1;
    end else if (next_move) begin
      next_valid_q[next_target] <= 1'b0;
      if (next_last) next_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next_targets_q <= targets_q[done_pick];
      next_error_q   <= error_q[done_pick];
    end
  end

  // done registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_active_q <= 1'b0;
      done_idx_q    <= '0;
      done_target_q <= '0;
    end else if (done_take) begin
      done_active_q <= next_active_q;
      done_idx_q    <= next_idx_q;
      done_target_q <= next_target;
    end
  end

  always_ff @(posedge clk) begin
    if (next_move) begin
      done_port_q <= next_targets_q[next_target].port;
      done_rtag_q <= next_targets_q[next_target].rtag;
      if (next_error_q || next_targets_q[next_target].poisoned) begin
        done_resp_q <= RESP_SLVERR;
      end else if (next_targets_q[next_target].exokay) begin
        done_resp_q <= RESP_EXOKAY;
      end else begin
        done_resp_q <= RESP_OKAY;
      end
    end
  end

  always_comb begin
    wdone.valid        = done_active_q;
    wdone.rsp          = '0;
    wdone.rsp.is_write = 1'b1;
    wdone.rsp.port     = done_port_q;
    wdone.rsp.rtag     = done_rtag_q;
    wdone.rsp.resp     = done_resp_q;
  end

endmodule
