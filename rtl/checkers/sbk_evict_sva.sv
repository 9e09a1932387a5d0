module sbk_evict_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned SEL_W     = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
    input logic clk,
    input logic rst_n,

    // entry state
    input logic [ EB_ENTRIES-1:0] free_vec,
    input logic [ EB_ENTRIES-1:0] has_data,
    input logic [ EB_ENTRIES-1:0] filled,
    input logic [ EB_ENTRIES-1:0] acked,
    input logic [ EB_ENTRIES-1:0] newest_q,
    input logic [ EB_ENTRIES-1:0] full_q,
    input logic [ EB_ENTRIES-1:0] claim_q,
    input logic [ EB_ENTRIES-1:0] pending_targets,
    input logic [LINE_ADDR_W-1:0] line_q         [EB_ENTRIES],

    // bank side
    input logic          [  NUM_BANKS-1:0] grant_valid,
    input logic          [       EB_W-1:0] grant_idx    [NUM_BANKS],
    input logic          [  NUM_BANKS-1:0] alloc,
    input sbk_eb_alloc_t                   alloc_rec    [NUM_BANKS],
    input logic          [LINE_ADDR_W-1:0] lookup_line  [NUM_BANKS],
    input logic          [ EB_ENTRIES-1:0] lookup_match [NUM_BANKS],
    input logic          [  NUM_BANKS-1:0] claim,
    input logic          [       EB_W-1:0] claim_idx    [NUM_BANKS],
    input logic          [  NUM_BANKS-1:0] data_valid,
    input logic          [  NUM_BANKS-1:0] data_ready,
    input sbk_eb_data_t                    victim       [NUM_BANKS],
    input logic          [  NUM_BANKS-1:0] forward_valid,

    // promises and the ownership of the buffer by a bank's wait order
    input logic [NUM_BANKS-1:0] promise_q,
    input logic [NUM_BANKS-1:0] want,
    input logic                 owner_valid,
    input logic [    SEL_W-1:0] owner_bank,

    // read port and write-backs
    input logic            write_en,
    input logic [EB_W-1:0] write_idx,
    input logic            forward_take,
    input logic [EB_W-1:0] forward_pick,
    input logic            issue_take,
    input logic [EB_W-1:0] issue_pick,
    input logic            wb_req_ready,
    input logic            wb_b_valid,
    input logic [EB_W-1:0] wb_b_idx,

    // completions
    input logic     wdone_valid,
    input logic     wdone_ready,
    input sbk_rsp_t wdone_rsp,
    input logic     wdone_owed
);


  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // checker's own record of entry age and owner
  logic [EB_ENTRIES-1:0] older_q[EB_ENTRIES];
  logic [SEL_W-1:0] owner_q[EB_ENTRIES];
  logic [EB_ENTRIES-1:0] active;
  logic [EB_ENTRIES-1:0] claim_now;

  // the five entry states, from the summaries the buffer keeps
  logic [EB_ENTRIES-1:0] reserved;
  logic [EB_ENTRIES-1:0] issued;

  assign active   = ~free_vec;
  assign reserved = active & ~has_data;
  assign issued   = has_data & ~filled & ~acked;

  // Comparisons over entries are made here rather than in functions of the properties, because a
  // function body reads current values while a property samples its operands.
  logic [EB_ENTRIES-1:0] older_pending;
  logic [EB_ENTRIES-1:0] lookup_expect [NUM_BANKS];

  always_comb begin
    for (int e = 0; e < EB_ENTRIES; e++) begin
      older_pending[e] = 1'b0;
      for (int o = 0; o < EB_ENTRIES; o++) begin
        if (older_q[e][o] && active[o] && !acked[o] && line_q[o] == line_q[e]) begin
          older_pending[e] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < EB_ENTRIES; e++) begin
        lookup_expect[b][e] = active[e] && newest_q[e] && line_q[e] == lookup_line[b];
      end
    end
  end

  always_comb begin
    claim_now = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (claim[b]) claim_now[claim_idx[b]] = 1'b1;
    end
  end

  // a reused entry is younger than every other
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc[b]) begin
        for (int e = 0; e < EB_ENTRIES; e++) begin
          older_q[e][grant_idx[b]] <= 1'b0;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (alloc[b]) begin
        older_q[grant_idx[b]] <= active;
        owner_q[grant_idx[b]] <= SEL_W'(b);
      end
    end
  end

  for (genvar e = 0; e < EB_ENTRIES; e++) begin : g_entry
    // legal transitions only
    leave_free :
    assert property (free_vec[e] |=> free_vec[e] || reserved[e])
    else $error("sbk_evict: entry %0d left free without a reservation", e);

    leave_reserved :
    assert property (reserved[e] |=> reserved[e] || filled[e])
    else $error("sbk_evict: entry %0d left reserved without data", e);

    leave_filled :
    assert property (filled[e] |=> filled[e] || issued[e])
    else $error("sbk_evict: entry %0d left filled without issue", e);

    leave_issued :
    assert property (issued[e] |=> issued[e] || acked[e])
    else $error("sbk_evict: entry %0d left issued without a response", e);

    leave_acked :
    assert property (acked[e] |=> acked[e] || free_vec[e])
    else $error("sbk_evict: entry %0d left acked other than to free", e);

    // no free while a forward is owed
    release_clean :
    assert property (acked[e] ##1 free_vec[e] |-> $past(
        !claim_q[e] && !claim_now[e] && !pending_targets[e]
    ))
    else $error("sbk_evict: entry %0d freed with a claim or completion pending", e);

    release_needs_b :
    assert property (active[e] ##1 free_vec[e] |-> $past(acked[e]))
    else $error("sbk_evict: entry %0d freed before its B", e);

    claim_has_target :
    assert property (claim_q[e] |-> active[e])
    else $error("sbk_evict: claim on idle entry %0d", e);

    // age order within a line, one write of a line downstream at a time
    issue_in_order :
    assert property (issue_take && issue_pick == EB_W'(e) |-> !older_pending[e])
    else $error("sbk_evict: entry %0d issued ahead of an older entry of its line", e);

    for (genvar o = e + 1; o < EB_ENTRIES; o++) begin : g_pair
      one_newest :
      assert property (!(active[e] && active[o] && newest_q[e] && newest_q[o] &&
                         line_q[e] == line_q[o]))
      else $error("sbk_evict: entries %0d and %0d both newest of one line", e, o);

      one_outstanding :
      assert property (!(issued[e] && issued[o] && line_q[e] == line_q[o]))
      else $error("sbk_evict: entries %0d and %0d of one line outstanding together", e, o);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    grant_is_free :
    assert property (grant_valid[b] |-> free_vec[grant_idx[b]])
    else $error("sbk_evict: bank %0d granted busy entry %0d", b, grant_idx[b]);

    alloc_needs_grant :
    assert property (alloc[b] |-> grant_valid[b])
    else $error("sbk_evict: bank %0d reserved without a grant", b);

    // a promise is made for the slot the bank is dealt in the next cycle, the owner's included
    promise_granted :
    assert property (promise_q[b] |-> grant_valid[b])
    else $error("sbk_evict: bank %0d promised an entry that its slot does not hold", b);

    alloc_under_promise :
    assert property (alloc[b] |-> promise_q[b])
    else $error("sbk_evict: bank %0d reserved without a promise", b);

    // the owner's promise stays while it does not allocate, whatever the others are promised
    owner_promise_steady :
    assert property (owner_valid && owner_bank == SEL_W'(b) && promise_q[b] && !alloc[b]
        ##1 owner_valid && owner_bank == SEL_W'(b) |-> promise_q[b])
    else $error("sbk_evict: owner bank %0d lost its promise without allocating", b);

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_other
      grants_distinct :
      assert property (!(grant_valid[b] && grant_valid[c] && grant_idx[b] == grant_idx[c]))
      else $error("sbk_evict: banks %0d and %0d granted entry %0d", b, c, grant_idx[b]);
    end

    lookup_newest_only :
    assert property (lookup_match[b] == lookup_expect[b])
    else $error("sbk_evict: bank %0d lookup does not select the newest entry", b);

    claim_legal :
    assert property (claim[b] |-> active[claim_idx[b]] && newest_q[claim_idx[b]] &&
                     full_q[claim_idx[b]] && !claim_q[claim_idx[b]])
    else
      $error(
          "sbk_evict: bank %0d claimed entry %0d that is not a free newest full line",
          b,
          claim_idx[b]
      );

    data_to_own_reservation :
    assert property (data_valid[b] && data_ready[b] |->
                     reserved[victim[b].idx] && owner_q[victim[b].idx] == SEL_W'(b))
    else $error("sbk_evict: bank %0d wrote entry %0d that it has not reserved", b, victim[b].idx);

    sbk_eb_data_t offered_q;
    always_ff @(posedge clk) offered_q <= victim[b];

    data_held :
    assert property (data_valid[b] && !data_ready[b] |=> data_valid[b] && victim[b] == offered_q)
    else $error("sbk_evict: bank %0d victim data dropped before it was taken", b);

    bypass_full_line :
    assert property (alloc[b] && alloc_rec[b].kind != EB_BYPASS |-> alloc_rec[b].full)
    else $error("sbk_evict: bank %0d reserved a partial victim or clean entry", b);
  end

  one_write :
  assert property ($onehot0(data_ready))
  else $error("sbk_evict: more than one buffer write in a cycle");

  one_forward :
  assert property ($onehot0(forward_valid))
  else $error("sbk_evict: more than one forward in a cycle");

  write_to_reserved :
  assert property (write_en |-> reserved[write_idx])
  else $error("sbk_evict: buffer write to entry %0d that awaits no data", write_idx);

  forward_has_data :
  assert property (forward_take |-> claim_q[forward_pick] && !free_vec[forward_pick] &&
                   !reserved[forward_pick])
  else $error("sbk_evict: forward read of entry %0d before its data", forward_pick);

  single_read :
  assert property (!(forward_take && issue_take))
  else $error("sbk_evict: two reads of the buffer in one cycle");

  issue_when_ready :
  assert property (issue_take |-> wb_req_ready && filled[issue_pick])
  else $error("sbk_evict: write-back pushed without room or data");

  b_for_issued :
  assert property (wb_b_valid |-> issued[wb_b_idx])
  else $error("sbk_evict: B for entry %0d that is not outstanding", wb_b_idx);

  wdone_held :
  assert property (wdone_valid && !wdone_ready |=> wdone_valid && $stable(wdone_rsp))
  else $error("sbk_evict: write completion changed before it was taken");

  wdone_for_owed_target :
  assert property (wdone_valid |-> wdone_owed)
  else $error("sbk_evict: write completion for a target that is not owed");

  // a bypass write that an exclusive write became carries EXOKAY back to its port
  wdone_is_write :
  assert property (wdone_valid |-> wdone_rsp.is_write &&
                   wdone_rsp.resp inside {RESP_OKAY, RESP_EXOKAY, RESP_SLVERR})
  else $error("sbk_evict: malformed write completion");

  // A new owner is the first wanting bank after the last owner, also after a time without one.
  logic                 prev_owner_valid;
  logic [    SEL_W-1:0] prev_owner_q;
  logic [NUM_BANKS-1:0] prev_want_q;
  logic                 owner_skipped;

  always_ff @(posedge clk) begin
    prev_owner_valid <= owner_valid;
    prev_owner_q     <= owner_bank;
    prev_want_q      <= want;
  end

  always_comb begin
    logic             between;
    logic [SEL_W-1:0] bank;
    owner_skipped = 1'b0;
    between       = 1'b1;
    for (int k = 1; k < NUM_BANKS; k++) begin
      bank = SEL_W'((int'(prev_owner_q) + k) & (NUM_BANKS - 1));
      if (bank == owner_bank) between = 1'b0;
      if (between && prev_want_q[bank]) owner_skipped = 1'b1;
    end
  end

  owner_in_turn :
  assert property (owner_valid && (owner_bank != prev_owner_q || !prev_owner_valid) |->
      prev_want_q[owner_bank] && !owner_skipped)
  else $error("sbk_evict: bank %0d owns the buffer out of turn", owner_bank);

  cover property (owner_valid && owner_bank != prev_owner_q && prev_owner_valid);
  cover property (owner_valid && free_vec != '0 && $countones(
      free_vec
  ) == 1 && promise_q[owner_bank]);

endmodule
