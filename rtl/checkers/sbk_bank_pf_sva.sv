module sbk_bank_pf_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter  int unsigned NUM_WAYS       = 16,
    parameter  int unsigned MSHRS_PER_BANK = 16,
    localparam int unsigned RECORDS        = 32'(SRC_FILL) + 1
) (
    input logic clk,
    input logic rst_n,

    // stage D and its outcome
    input logic                                     d_valid,
    // only some fields of the request, the response and the events are read
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_req_t                               d_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     hold_d,
    // the request at D may allocate, as its C stage found
    input logic                                     d_may_alloc,
    input tag_entry_t    [NUM_WAYS-1:0]             d_row,
    input logic          [NUM_WAYS-1:0]             d_bad,
    input logic          [NUM_WAYS-1:0]             d_corr,
    input logic          [NUM_WAYS-1:0]             d_flags,
    input logic          [   WAY_W-1:0]             d_way,
    input sbk_dres_t                                dres,
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_info_t                                data_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     data_valid,
    input data_op_e                                 data_op,
    input logic          [   WAY_W-1:0]             data_way,
    input logic                                     eb_alloc,
    input logic                                     tag_write,
    input logic          [NUM_WAYS-1:0]             tag_write_ways,
    input logic                                     lru_write,
    input logic          [NUM_WAYS-1:0][RANK_W-1:0] lru_write_ranks,
    input logic          [NUM_WAYS-1:0]             lru_write_flags,
    input logic                                     touch_hit,
    input logic                                     xmon_valid,
    input logic                                     xmon_commit,
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_perf_evt_t                            perf,
    /* verilator lint_on UNUSEDSIGNAL */

    // miss entries
    input logic                                         mshr_alloc,
    input logic        [        MSHR_W-1:0]             mshr_alloc_idx,
    input logic                                         mshr_merge,
    input logic        [        MSHR_W-1:0]             mshr_merge_idx,
    input logic                                         pass_prefetch,
    input logic        [MSHRS_PER_BANK-1:0]             mshr_idle,
    input logic        [MSHRS_PER_BANK-1:0]             mshr_prefetch,
    input logic        [MSHRS_PER_BANK-1:0][PART_W-1:0] mshr_parts,
    input logic        [MSHRS_PER_BANK-1:0]             mshr_visible,
    input mshr_state_e [MSHRS_PER_BANK-1:0]             mshr_state,
    input logic        [MSHRS_PER_BANK-1:0]             mshr_fill_failed,

    // wait records
    input logic [RECORDS-1:0] rec_valid,
    input logic [RECORDS-1:0] rec_susp,

    // settings
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,
    input logic [     MSHR_W:0]               cfg_pf_reserve,
    input logic [MAX_PARTS-1:0][    MSHR_W:0] cfg_pf_mshr_max
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned COUNT_W = MSHR_W + 2;

  logic                      d_prefetch;
  logic                      pf_leave;
  logic                      pf_alloc;
  logic                      fill_install;
  logic [      NUM_WAYS-1:0] pass_mask;
  logic [      NUM_WAYS-1:0] locked_ways;
  logic [       COUNT_W-1:0] free_count;
  logic [       COUNT_W-1:0] part_count;
  logic [MSHRS_PER_BANK-1:0] part_prefetch;

  assign d_prefetch   = d_valid && d_req.cls == CLS_PREFETCH;
  assign pf_leave     = d_prefetch && !hold_d;
  assign pf_alloc     = pf_leave && mshr_alloc;
  assign fill_install = data_valid && data_op == DOP_FILL;
  assign pass_mask    = cfg_mask[d_req.req.part][NUM_WAYS-1:0];
  assign free_count   = COUNT_W'($countones(mshr_idle));

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      locked_ways[way] = d_row[way].valid && !d_bad[way] && d_row[way].lock;
    end
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      part_prefetch[entry] = mshr_prefetch[entry] && mshr_parts[entry] == d_req.req.part;
    end
  end

  assign part_count = COUNT_W'($countones(part_prefetch));

  // prefetched flag of the way at D
  logic hit_flag;

  always_comb begin
    hit_flag = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (WAY_W'(way) == d_way) hit_flag = d_flags[way];
    end
  end

  // The limits were tested at C a cycle before D, with the settings of that cycle.
  logic [     MSHR_W:0]           reserve_q;
  logic [MAX_PARTS-1:0][MSHR_W:0] mshr_max_q;

  always_ff @(posedge clk) begin
    reserve_q  <= cfg_pf_reserve;
    mshr_max_q <= cfg_pf_mshr_max;
  end

  // a prefetch never waits, never answers and never counts as a hit or a miss
  pf_never_holds :
  assert property (d_prefetch |-> !hold_d)
  else $error("sbk_bank: a prefetch held D");

  pf_outcome_own :
  assert property (pf_leave |-> dres.valid && dres.accept && dres.src == SRC_PREFETCH)
  else $error("sbk_bank: prefetch outcome accept %0d source %0d", dres.accept, dres.src);

  pf_no_port_work :
  assert property (pf_leave |-> !data_rsp.valid && data_op == DOP_NONE && !eb_alloc && !lru_write
                   && !xmon_valid && !xmon_commit && !mshr_merge)
  else
    $error(
        "sbk_bank: prefetch of line %h made a response, data, buffer, rank or monitor change",
        d_req.req.line
    );

  pf_tag_only_repair :
  assert property (pf_leave && tag_write |-> (tag_write_ways & ~(d_bad | d_corr)) == '0)
  else $error("sbk_bank: prefetch of line %h wrote a tag entry it did not repair", d_req.req.line);

  pf_no_hit_miss_event :
  assert property (pf_leave |=> !perf.hit && !perf.miss)
  else $error("sbk_bank: prefetch counted as a hit or a miss");

  pf_issued_event :
  assert property (pf_leave |=> perf.pf_issued == $past(
      mshr_alloc
  ) && (!perf.pf_issued || perf.pf_part == $past(
      d_req.req.part
  )))
  else $error("sbk_bank: prefetch issued event differs from its allocation");

  // The limits rest on the request at D being flagged whenever it may allocate.
  alloc_flagged :
  assert property (mshr_alloc |-> d_may_alloc)
  else $error("sbk_bank: MSHR allocated by a %0d request not flagged at C", d_req.cls);

  // the limits
  pf_reserve_kept :
  assert property (pf_alloc |-> free_count > COUNT_W'(reserve_q))
  else
    $error(
        "sbk_bank: prefetch took an MSHR with %0d free and PF_RESERVE %0d", free_count, reserve_q
    );

  pf_mshr_max_kept :
  assert property (pf_alloc |-> part_count < COUNT_W'(mshr_max_q[d_req.req.part]))
  else
    $error(
        "sbk_bank: partition %0d holds %0d prefetch MSHRs and PF_MSHR_MAX is %0d",
        d_req.req.part,
        part_count,
        mshr_max_q[d_req.req.part]
    );

  // the prefetch source has no wait record and is never given one
  pf_no_record :
  assert property (pf_leave |=> rec_valid == $past(rec_valid) && rec_susp == $past(rec_susp))
  else $error("sbk_bank: a prefetch outcome changed the wait records");

  // installs of prefetch entries
  pf_install_in_mask :
  assert property (fill_install && pass_prefetch |-> pass_mask[data_way] && !locked_ways[data_way])
  else
    $error("sbk_bank: prefetch fill installed into way %0d outside its mask or locked", data_way);

  pf_install_oldest_flagged :
  assert property (fill_install && pass_prefetch |-> lru_write && lru_write_flags[data_way]
                   && 32'(lru_write_ranks[data_way]) == NUM_WAYS - 1)
  else $error("sbk_bank: prefetch fill of way %0d not at the oldest rank with its flag", data_way);

  demand_install_unflagged :
  assert property (fill_install && !pass_prefetch |-> lru_write && !lru_write_flags[data_way])
  else $error("sbk_bank: demand fill of way %0d left the prefetched flag set", data_way);

  hit_clears_flag :
  assert property (touch_hit |-> lru_write && !lru_write_flags[d_way])
  else $error("sbk_bank: port hit on way %0d kept the prefetched flag", d_way);

  flags_kept_elsewhere :
  assert property (lru_write && !touch_hit && !fill_install && d_req.cls != CLS_PRELOAD
                   |-> lru_write_flags == d_flags)
  else $error("sbk_bank: a %0d pass changed the prefetched flags", d_req.cls);

  pf_useful_event :
  assert property (touch_hit |=> perf.pf_useful == $past(hit_flag))
  else $error("sbk_bank: useful event of a hit differs from the flag of its line");

  // prefetch miss entries
  for (genvar entry = 0; entry < MSHRS_PER_BANK; entry++) begin : g_entry
    logic waiting_q;
    logic freed;
    logic freed_q;

    // freed at the end of its failed fill, as the step from waiting for the fill to idle
    always_ff @(posedge clk) begin
      waiting_q <= mshr_state[entry] == MS_FILL_WAIT && mshr_prefetch[entry];
    end

    assign freed = rst_n && waiting_q && mshr_state[entry] == MS_IDLE;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        freed_q <= 1'b0;
      end else if (mshr_alloc && mshr_alloc_idx == MSHR_W'(entry)) begin
        freed_q <= 1'b0;
      end else if (freed) begin
        freed_q <= 1'b1;
      end
    end

    pf_entry_never_responds :
    assert property (mshr_prefetch[entry] |-> mshr_state[entry] != MS_RESPOND)
    else $error("sbk_mshr: prefetch entry %0d answers a target", entry);

    pf_failed_not_logged :
    assert property (mshr_prefetch[entry] && mshr_fill_failed[entry] |-> mshr_merge
                     && mshr_merge_idx == MSHR_W'(entry))
    else $error("sbk_mshr: failed fill of prefetch entry %0d logged with no demand merged", entry);

    pf_freed_not_matched :
    assert property (freed || freed_q |-> !mshr_visible[entry]
                     && !(mshr_merge && mshr_merge_idx == MSHR_W'(entry))
                     && !(dres.valid && !dres.accept && dres.mshr == MSHR_W'(entry)
                          && dres.reason inside {RSN_TARGETS_FULL, RSN_LINE_BUSY}))
    else $error("sbk_mshr: freed prefetch entry %0d matched a lookup", entry);

    pf_freed_seen :
    cover property (freed);
  end

  // coverage
  pf_alloc_seen :
  cover property (pf_alloc);

  pf_drop_seen :
  cover property (pf_leave && !mshr_alloc);

  pf_install_seen :
  cover property (fill_install && pass_prefetch);

  pf_useful_hit_seen :
  cover property (touch_hit && d_flags[d_way]);

endmodule
