module sbk_bank_ctl
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned MSHRS_PER_BANK = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // stage D contents
    input logic                                        d_valid,
    input stage_req_t                                  d_req,
    input tag_entry_t [      NUM_WAYS-1:0]             d_row,
    input logic       [      NUM_WAYS-1:0][RANK_W-1:0] d_ranks,
    input logic       [      NUM_WAYS-1:0]             d_flags,
    input logic       [      NUM_WAYS-1:0]             d_hit,
    input logic       [      NUM_WAYS-1:0]             d_bad,
    input logic       [      NUM_WAYS-1:0]             d_corr,
    input logic       [MSHRS_PER_BANK-1:0]             d_match,
    input logic       [        LINE_W-1:0]             d_wdata,
    input logic       [    LINE_BYTES-1:0]             d_wstrb,
    input logic       [         WAY_W-1:0]             d_way,
    input logic       [         WAY_W-1:0]             d_alt_way,
    // set of the request at D a cycle ago
    input logic       [         SET_W-1:0]             prev_d_set,
    input logic       [      NUM_WAYS-1:0]             d_mask,
    input logic                                        d_bypass,
    input logic                                        d_respec,
    input logic                                        d_respec_queued,
    input logic                                        d_mask_moved,
    input logic                                        d_holdable,
    // prefetch terms formed at C
    input logic                                        d_pf_room,

    // active way masks
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,

    // miss entries as they stand at D
    input logic [MSHRS_PER_BANK-1:0]             mshr_visible,
    input logic [MSHRS_PER_BANK-1:0]             mshr_has_read,
    input logic [MSHRS_PER_BANK-1:0]             mshr_full,
    input logic                                  mshr_free_any,
    input logic [        MSHR_W-1:0]             mshr_free_idx,
    input logic [     MAX_PARTS-1:0]             mshr_part_full,
    input logic [MSHRS_PER_BANK-1:0]             mshr_prefetch,
    input logic [MSHRS_PER_BANK-1:0][PART_W-1:0] mshr_parts,

    // entry making the fill pass at D
    input logic         [    LINE_BYTES-1:0] pass_wr_bytes,
    input logic                              pass_has_write,
    input logic         [WORDS_PER_LINE-1:0] pass_poison,
    input logic         [        LINE_W-1:0] pass_data,
    input mshr_target_t [   MAX_TARGETS-1:0] pass_targets,
    input logic         [   MAX_TARGETS-1:0] pass_target_valid,
    input logic                              pass_preload,
    input logic                              pass_prefetch,
    input logic                              pass_failed,

    // eviction buffer at D
    input  logic                     eb_grant_ready,
    input  logic          [EB_W-1:0] eb_grant_idx,
    input  logic                     eb_lookup_hit,
    input  logic          [EB_W-1:0] eb_lookup_idx,
    input  logic                     eb_lookup_full,
    output logic                     eb_alloc,
    output sbk_eb_alloc_t            eb_alloc_rec,
    output logic                     eb_claim,
    output logic          [EB_W-1:0] eb_claim_idx,
    input  logic                     victim_busy,
    output logic                     victim_reserve,

    // the patrol's correction slot
    input logic patrol_free,

    // exclusive monitor
    input  logic xmon_hit,
    output logic xmon_valid,
    output logic xmon_write,
    output logic xmon_excl,
    output logic xmon_commit,

    // data RAM bookings and set holds from M and E, response space
    input logic                   book_now,
    input logic                   book_next,
    input logic                   hold_m,
    input logic [      SET_W-1:0] hold_m_set,
    input logic                   hold_e,
    input logic [      SET_W-1:0] hold_e_set,
    input logic [RSP_COUNT_W-1:0] rsp_count,
    input logic [            1:0] rsp_inflight,

    // outcome at D
    output logic                        hold_d,
    output logic                        hold_base,
    output logic                        ram_read,
    output logic                        read_alt,
    output sbk_dres_t                   dres,
    output logic      [NUM_SOURCES-1:0] kill,

    // tag and LRU writes
    output logic                                  tag_write,
    output logic       [NUM_WAYS-1:0]             tag_write_ways,
    output logic       [NUM_WAYS-1:0]             tag_write_install,
    output tag_entry_t [NUM_WAYS-1:0]             tag_write_row,
    output logic                                  lru_write,
    output logic       [NUM_WAYS-1:0][RANK_W-1:0] lru_write_ranks,
    output logic       [NUM_WAYS-1:0]             lru_write_flags,

    // miss entry updates
    output logic                      mshr_alloc,
    output logic                      mshr_alloc_preload,
    output logic                      mshr_alloc_pf,
    output logic         [MSHR_W-1:0] mshr_alloc_idx,
    output line_source_e              mshr_alloc_source,
    output logic         [  EB_W-1:0] mshr_alloc_eb_idx,
    output logic                      mshr_merge,
    output logic         [MSHR_W-1:0] mshr_merge_idx,
    output mshr_target_t              mshr_target,
    output logic                      mshr_pass,
    output logic                      mshr_pass_bypass,

    // work for the data stages
    output logic                           data_valid,
    output data_op_e                       data_op,
    output logic      [         SET_W-1:0] data_set,
    output logic      [         WAY_W-1:0] data_way,
    output logic      [   LINE_ADDR_W-1:0] data_line,
    output logic      [        LINE_W-1:0] data_wdata,
    output logic      [    LINE_BYTES-1:0] data_wstrb,
    output logic      [WORDS_PER_LINE-1:0] data_poison,
    output logic                           data_victim,
    output logic      [          EB_W-1:0] data_eb_idx,
    output rsp_info_t                      data_rsp,

    // events and engine results
    output sbk_perf_evt_t perf,
    output sbk_err_evt_t  tag_err,
    output sbk_eng_rsp_t  eng
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK_INDEX);
  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);
  localparam int unsigned MSHR_IDX_W = $clog2(MSHRS_PER_BANK);

  function automatic logic [WAY_W-1:0] lowest_way(input logic [NUM_WAYS-1:0] ways);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int i = NUM_WAYS - 1; i >= 0; i--) begin
      if (ways[i]) way = WAY_W'(i);
    end
    return way;
  endfunction

  // one-hot of the lowest entry, and its index, with no chain over the entries
  function automatic logic [MSHRS_PER_BANK-1:0] lowest_one(
      input logic [MSHRS_PER_BANK-1:0] entries);
    logic [MSHRS_PER_BANK-1:0] below;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      below[i] = |(entries & ((MSHRS_PER_BANK'(1) << i) - MSHRS_PER_BANK'(1)));
    end
    return entries & ~below;
  endfunction

  function automatic logic [MSHR_W-1:0] index_of(input logic [MSHRS_PER_BANK-1:0] one);
    logic [MSHR_W-1:0] entry;
    entry = '0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (one[i]) entry = entry | MSHR_W'(i);
    end
    return entry;
  endfunction

  // request at D, of which the monitor fields go straight to the port
  /* verilator lint_off UNUSEDSIGNAL */
  sbk_req_t                      req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [         SET_W-1:0] d_set;
  logic                          is_port;
  logic                          is_read;
  logic                          is_write;
  logic                          is_fill;
  logic                          is_correct;
  logic                          is_engine;
  logic                          is_prefetch;
  logic     [      NUM_WAYS-1:0] mask;
  logic                          hit_any;
  logic                          bad_any;
  logic                          corr_any;
  logic     [         WAY_W-1:0] hit_way;
  logic     [     WAY_IDX_W-1:0] hit_index;
  logic                          hit_dirty;
  logic     [MSHRS_PER_BANK-1:0] match;
  logic                          match_any;
  logic     [        MSHR_W-1:0] match_idx;
  logic     [MSHRS_PER_BANK-1:0] match_first;
  logic                          match_full;
  logic                          match_has_read;
  logic                          partial_write;
  logic                          eb_ready;

  assign req            = d_req.req;
  assign d_set          = line_set(req.line, BANK_BITS, SET_BITS);
  assign is_read        = d_req.cls == CLS_READ;
  assign is_write       = d_req.cls == CLS_WRITE;
  assign is_port        = is_read || is_write;
  assign is_fill        = d_req.cls == CLS_FILL;
  assign is_correct     = d_req.cls == CLS_CORRECT;
  assign is_engine      = d_req.cls inside {CLS_PRELOAD, CLS_RELEASE, CLS_MAINT, CLS_SCRUB};
  assign is_prefetch    = d_req.cls == CLS_PREFETCH;
  assign mask           = cfg_mask[req.part][NUM_WAYS-1:0];
  assign hit_any        = |d_hit;
  assign bad_any        = |d_bad;
  assign corr_any       = |d_corr;
  assign hit_way        = d_way;
  assign hit_index      = hit_way[WAY_IDX_W-1:0];
  assign hit_dirty      = d_row[hit_index].dirty;

  // Entries that installed their line or failed stop matching from the next cycle on.
  assign match          = d_match & mshr_visible;
  assign match_any      = |match;
  assign match_first    = lowest_one(match);
  assign match_idx      = index_of(match_first);
  assign match_full     = |(match_first & mshr_full);
  assign match_has_read = |(match_first & mshr_has_read);

  assign partial_write  = |(touched_words(d_wstrb) & ~full_words(d_wstrb));
  assign eb_ready       = eb_grant_ready && !victim_busy;

  // hazards that hold D, all from registered state
  logic need_now;
  logic need_next;
  logic hold_book;
  logic hold_set;
  logic hold_rsp;
  logic blocked;
  logic eng_ready;
  logic eng_decide_hold;
  logic leave;

  // Full-word write hits and installs write at M. Engine requests read at D whether or not they
  // use the line, which keeps the booking check off the decision.
  assign need_now  = (is_port && hit_any && !bad_any) || is_fill || is_correct || is_engine;
  assign need_next = is_fill || (is_write && hit_any && !bad_any && !partial_write);
  assign hold_book = (need_now && book_now) || (need_next && book_next);
  assign hold_set  = (hold_m && hold_m_set == d_set) || (hold_e && hold_e_set == d_set);
  assign hold_rsp  = is_port && 32'(rsp_count) + 32'(rsp_inflight) + 1 > RSP_FIFO_DEPTH;
  assign blocked   = hold_book || hold_set || hold_rsp || d_respec;
  assign eng_ready = d_valid && is_engine && !blocked;

  // The hold of D is the terms known early and the mask change, which comes late. The monitor
  // selects its lookup by the early terms alone, because only a fill or a preload holds for a
  // mask change and neither uses its answer. The first preload cycle holds whether or not D is
  // blocked, so read_alt stands in for the engine's decision hold. A prefetch is dropped where
  // another request would hold.
  assign hold_base = d_holdable
      && (hold_book || hold_set || hold_rsp || d_respec_queued || read_alt);
  assign hold_d    = hold_base || d_mask_moved;

  // the data RAM read at D is side-effect free, so it does not wait for the decision
  assign ram_read  = d_valid && need_now;
  assign leave     = d_valid && !hold_d;

  // victim choice and rank update
  logic                             repl_bypass;
  logic [    WAY_W-1:0]             victim_way;
  logic [WAY_IDX_W-1:0]             victim_index;
  logic [TAG_MAX_W-1:0]             victim_tag;
  logic [   PART_W-1:0]             victim_owner;
  logic                             victim_dirty;
  // the victim was chosen ahead of D, only the touch is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             repl_unused_bypass;
  logic [    WAY_W-1:0]             repl_unused_victim;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_WAYS-1:0][RANK_W-1:0] touched_ranks;
  logic [ NUM_WAYS-1:0][RANK_W-1:0] demoted_ranks;
  logic [ NUM_WAYS-1:0][RANK_W-1:0] released_ranks;
  logic [ NUM_WAYS-1:0]             row_valid;
  logic [ NUM_WAYS-1:0]             row_lock;
  logic [    WAY_W-1:0]             touch_way;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      row_valid[way] = d_row[way].valid && !d_bad[way];
      row_lock[way]  = d_row[way].lock && !d_bad[way];
    end
  end

  // uncorrectable entries are dropped by every pass that meets them
  tag_entry_t [NUM_WAYS-1:0] base_row;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      base_row[way] = d_bad[way] ? '0 : d_row[way];
    end
  end

  // engine operations
  logic                         eng_accept;
  reason_e                      eng_reason;
  logic       [     MSHR_W-1:0] eng_reason_mshr;
  logic                         eng_alloc;
  data_op_e                     eng_data_op;
  logic       [      WAY_W-1:0] eng_data_way;
  logic                         eng_eb_alloc;
  eb_kind_e                     eng_eb_kind;
  logic       [LINE_ADDR_W-1:0] eng_eb_line;
  logic       [     PART_W-1:0] eng_eb_part;
  logic       [   NUM_WAYS-1:0] eng_write_ways;
  logic       [   NUM_WAYS-1:0] eng_install_ways;
  tag_entry_t [   NUM_WAYS-1:0] eng_row;
  logic                         eng_touch;
  logic       [      WAY_W-1:0] eng_touch_way;
  logic       [   NUM_WAYS-1:0] eng_release_ways;
  logic       [   NUM_WAYS-1:0] eng_release_candidates;
  logic                         eng_occ_inc;
  logic       [   NUM_WAYS-1:0] eng_occ_dec;
  logic                         eng_writeback;
  logic       [     PART_W-1:0] eng_writeback_part;
  logic                         eng_result_valid;
  logic                         eng_result_pending;
  logic                         eng_result_fail;

  sbk_bank_eng #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .NUM_WAYS(NUM_WAYS)
  ) u_eng (
      .clk               (clk),
      .rst_n             (rst_n),
      .ready             (eng_ready),
      .leave             (leave && is_engine),
      .respec            (d_respec),
      .d_req             (d_req),
      .d_row             (d_row),
      .base_row          (base_row),
      .row_valid         (row_valid),
      .d_hit             (d_hit),
      .d_way             (d_way),
      .d_alt_way         (d_alt_way),
      .d_bypass          (d_bypass),
      .mask              (d_mask),
      .match_any         (match_any),
      .match_idx         (match_idx),
      .quota_full        (mshr_part_full[req.part]),
      .mshr_free_any     (mshr_free_any),
      .eb_ready          (eb_ready),
      .patrol_free       (patrol_free),
      .decide_hold       (eng_decide_hold),
      .read_alt          (read_alt),
      .accept            (eng_accept),
      .reason            (eng_reason),
      .reason_mshr       (eng_reason_mshr),
      .alloc             (eng_alloc),
      .data_op           (eng_data_op),
      .data_way          (eng_data_way),
      .eb_alloc          (eng_eb_alloc),
      .eb_kind           (eng_eb_kind),
      .eb_line           (eng_eb_line),
      .eb_part           (eng_eb_part),
      .write_ways        (eng_write_ways),
      .install_ways      (eng_install_ways),
      .new_row           (eng_row),
      .touch             (eng_touch),
      .touch_way         (eng_touch_way),
      .release_ways      (eng_release_ways),
      .release_candidates(eng_release_candidates),
      .occ_inc           (eng_occ_inc),
      .occ_dec           (eng_occ_dec),
      .writeback         (eng_writeback),
      .writeback_part    (eng_writeback_part),
      .result_valid      (eng_result_valid),
      .result_pending    (eng_result_pending),
      .result_fail       (eng_result_fail)
  );

  // the touched way is the relocation target once the victim cycle is over, else the D way
  assign touch_way = eng_touch_way;

  sbk_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .valid         (row_valid),
      .lock          (row_lock),
      .ranks         (d_ranks),
      .mask          (mask),
      .bypass        (repl_unused_bypass),
      .victim_way    (repl_unused_victim),
      .touch_way     (touch_way),
      .touched_ranks (touched_ranks),
      .demoted_ranks (demoted_ranks),
      .release_ways  (eng_release_candidates),
      .released_ranks(released_ranks)
  );

  assign repl_bypass  = d_bypass;
  assign victim_way   = d_way;
  assign victim_index = victim_way[WAY_IDX_W-1:0];
  assign victim_tag   = d_row[victim_index].tag;
  assign victim_owner = d_row[victim_index].owner;
  assign victim_dirty = row_valid[victim_index] && d_row[victim_index].dirty;

  // the decision
  logic                      accept;
  reason_e                   reason;
  logic       [  MSHR_W-1:0] reason_mshr;
  logic       [NUM_WAYS-1:0] decided_ways;
  tag_entry_t [NUM_WAYS-1:0] new_row;
  logic                      touch_hit;
  logic                      dirty_hit;
  logic                      count_hit;
  logic                      count_miss;
  logic                      install;
  logic                      prefetch_alloc;

  always_comb begin
    accept            = 1'b0;
    reason            = RSN_NONE;
    reason_mshr       = '0;
    count_hit         = 1'b0;
    count_miss        = 1'b0;

    mshr_alloc        = 1'b0;
    mshr_merge        = 1'b0;
    mshr_merge_idx    = match_idx;
    mshr_pass         = 1'b0;
    mshr_pass_bypass  = 1'b0;

    eb_alloc          = 1'b0;
    eb_alloc_rec      = '0;
    victim_reserve    = 1'b0;

    data_op           = DOP_NONE;
    data_way          = hit_way;
    data_line         = req.line;
    data_wdata        = d_wdata;
    data_wstrb        = d_wstrb;
    data_poison       = '0;
    data_victim       = 1'b0;
    data_rsp          = '0;

    eb_alloc_rec.line = req.line;
    eb_alloc_rec.part = req.part;

    data_rsp.is_write = is_write;
    data_rsp.port     = req.port;
    data_rsp.rtag     = req.rtag;
    data_rsp.resp     = req.excl ? RESP_EXOKAY : RESP_OKAY;

    if (leave) begin
      case (d_req.cls)
        CLS_READ: begin
          if (bad_any) begin
            accept         = 1'b1;
            data_rsp.valid = 1'b1;
            data_rsp.resp  = RESP_SLVERR;
          end else if (hit_any) begin
            accept         = 1'b1;
            count_hit      = 1'b1;
            data_op        = DOP_READ;
            data_rsp.valid = 1'b1;
          end else if (match_any) begin
            if (match_full) begin
              reason      = RSN_TARGETS_FULL;
              reason_mshr = match_idx;
            end else begin
              accept     = 1'b1;
              count_miss = 1'b1;
              mshr_merge = 1'b1;
            end
          end else if (mshr_part_full[req.part]) begin
            reason = RSN_QUOTA;
          end else if (!mshr_free_any) begin
            reason = RSN_MSHR_FULL;
          end else begin
            accept     = 1'b1;
            count_miss = 1'b1;
            mshr_alloc = 1'b1;
          end
        end

        CLS_WRITE: begin
          if (bad_any) begin
            accept         = 1'b1;
            data_rsp.valid = 1'b1;
            data_rsp.resp  = RESP_SLVERR;
          end else if (req.excl && !xmon_hit) begin
            // failed exclusive write: performs nothing
            accept         = 1'b1;
            count_hit      = hit_any;
            count_miss     = !hit_any;
            data_rsp.valid = 1'b1;
            data_rsp.resp  = RESP_OKAY;
          end else if (hit_any) begin
            accept         = 1'b1;
            count_hit      = 1'b1;
            data_op        = partial_write ? DOP_RMW : DOP_WRITE;
            data_rsp.valid = 1'b1;
          end else if (match_any) begin
            if (match_has_read) begin
              reason      = RSN_LINE_BUSY;
              reason_mshr = match_idx;
            end else if (match_full) begin
              reason      = RSN_TARGETS_FULL;
              reason_mshr = match_idx;
            end else begin
              accept     = 1'b1;
              count_miss = 1'b1;
              mshr_merge = 1'b1;
            end
          end else if (mask == '0) begin
            // bypass write straight to the eviction buffer
            if (!eb_ready) begin
              reason = RSN_EB_FULL;
            end else begin
              accept                         = 1'b1;
              count_miss                     = 1'b1;
              eb_alloc                       = 1'b1;
              eb_alloc_rec.kind              = EB_BYPASS;
              eb_alloc_rec.full              = req.full_line;
              eb_alloc_rec.target_valid[0]   = 1'b1;
              eb_alloc_rec.targets[0].port   = req.port;
              eb_alloc_rec.targets[0].rtag   = req.rtag;
              eb_alloc_rec.targets[0].exokay = req.excl;
              victim_reserve                 = 1'b1;
              data_op                        = DOP_BYPASS;
            end
          end else if (mshr_part_full[req.part]) begin
            reason = RSN_QUOTA;
          end else if (!mshr_free_any) begin
            reason = RSN_MSHR_FULL;
          end else begin
            accept     = 1'b1;
            count_miss = 1'b1;
            mshr_alloc = 1'b1;
          end
        end

        CLS_FILL: begin
          data_line  = way_line(victim_tag, d_set, BANK_ID, BANK_BITS, SET_BITS);
          data_wdata = pass_data;
          data_wstrb = pass_wr_bytes;
          if (pass_failed) begin
            // a preload whose fill failed: its merged requests are answered SLVERR
            accept    = 1'b1;
            mshr_pass = 1'b1;
          end else if (repl_bypass) begin
            // nothing to install: merged writes leave as one bypass write
            if (pass_has_write && !eb_ready) begin
              reason = RSN_EB_FULL;
            end else begin
              accept           = 1'b1;
              mshr_pass        = 1'b1;
              mshr_pass_bypass = 1'b1;
              if (pass_has_write) begin
                eb_alloc          = 1'b1;
                eb_alloc_rec.kind = EB_BYPASS;
                eb_alloc_rec.full = &pass_wr_bytes;
                for (int target = 0; target < MAX_TARGETS; target++) begin
                  eb_alloc_rec.target_valid[target] =
                      pass_target_valid[target] && pass_targets[target].is_write;
                  eb_alloc_rec.targets[target].port = pass_targets[target].port;
                  eb_alloc_rec.targets[target].rtag = pass_targets[target].rtag;
                  eb_alloc_rec.targets[target].exokay = pass_targets[target].resp == RESP_EXOKAY;
                  eb_alloc_rec.targets[target].poisoned = pass_targets[target].resp == RESP_SLVERR;
                end
                victim_reserve = 1'b1;
                data_op        = DOP_BYPASS;
                data_line      = req.line;
                data_poison    = pass_poison;
              end
            end
          end else if (victim_dirty && !eb_ready) begin
            reason = RSN_EB_FULL;
          end else begin
            accept      = 1'b1;
            mshr_pass   = 1'b1;
            data_op     = DOP_FILL;
            data_way    = victim_way;
            data_poison = pass_poison;
            data_victim = victim_dirty;
            if (victim_dirty) begin
              eb_alloc          = 1'b1;
              eb_alloc_rec.line = data_line;
              eb_alloc_rec.kind = EB_VICTIM;
              eb_alloc_rec.full = 1'b1;
              eb_alloc_rec.part = victim_owner;
              victim_reserve    = 1'b1;
            end
          end
        end

        // a prefetch never waits: it allocates or is dropped
        CLS_PREFETCH: begin
          accept     = 1'b1;
          mshr_alloc = prefetch_alloc;
        end

        CLS_CORRECT: begin
          accept   = 1'b1;
          data_op  = DOP_CORRECT;
          data_way = req.way;
        end

        CLS_PRELOAD, CLS_RELEASE, CLS_MAINT, CLS_SCRUB: begin
          accept      = eng_accept;
          mshr_alloc  = eng_alloc;
          reason      = eng_reason;
          reason_mshr = eng_reason_mshr;
          data_op     = eng_data_op;
          data_way    = eng_data_way;
          data_line   = eng_eb_line;
          if (eng_eb_alloc) begin
            eb_alloc          = 1'b1;
            eb_alloc_rec.line = eng_eb_line;
            eb_alloc_rec.kind = eng_eb_kind;
            eb_alloc_rec.full = 1'b1;
            eb_alloc_rec.part = eng_eb_part;
            victim_reserve    = 1'b1;
          end
        end

        // nothing else reaches D
        default: begin
          accept = 1'b1;
        end
      endcase
    end else if (eng_decide_hold) begin
      // first cycle of a preload: a dirty relocation victim is written back
      data_op           = eng_data_op;
      data_way          = eng_data_way;
      data_line         = eng_eb_line;
      eb_alloc          = eng_eb_alloc;
      eb_alloc_rec.line = eng_eb_line;
      eb_alloc_rec.kind = eng_eb_kind;
      eb_alloc_rec.full = 1'b1;
      eb_alloc_rec.part = eng_eb_part;
      victim_reserve    = eng_eb_alloc;
    end
  end

  // Tag and LRU writes come from the few terms that decide a hit or an install, not from the
  // whole decision, because they are forwarded into the rows of T, C and D.
  assign touch_hit = leave && is_port && !bad_any && hit_any
      && !(is_write && req.excl && !xmon_hit);
  assign dirty_hit = touch_hit && is_write && !hit_dirty;
  assign install = leave && is_fill && !pass_failed && !repl_bypass && !(victim_dirty && !eb_ready);

  // The room and the victim candidates were found at C, the rest are the gates of any miss.
  assign prefetch_alloc = !blocked && !bad_any && !corr_any && !hit_any && !match_any
      && !eb_lookup_hit && !d_bypass && d_pf_room && mshr_free_any && !mshr_part_full[req.part];

  always_comb begin
    decided_ways      = '0;
    tag_write_install = '0;
    // the engine unit writes ways only where it accepts, and never where a miss entry decides
    new_row           = is_engine ? eng_row : base_row;
    if (is_engine) begin
      decided_ways      = eng_write_ways;
      tag_write_install = eng_install_ways;
    end
    if (dirty_hit) begin
      decided_ways[hit_index]  = 1'b1;
      new_row[hit_index].dirty = 1'b1;
    end
    if (install) begin
      decided_ways[victim_index]      = 1'b1;
      tag_write_install[victim_index] = 1'b1;
      new_row[victim_index].tag       = line_tag(req.line, BANK_BITS, SET_BITS);
      new_row[victim_index].valid     = 1'b1;
      new_row[victim_index].dirty     = pass_has_write;
      new_row[victim_index].lock      = pass_preload;
      new_row[victim_index].owner     = req.part;
    end
  end

  // miss allocation and the eviction buffer lookup
  assign mshr_alloc_preload = is_engine;
  assign mshr_alloc_pf      = is_prefetch;
  assign mshr_alloc_idx     = mshr_free_idx;
  assign mshr_alloc_eb_idx  = eb_lookup_idx;
  assign eb_claim_idx       = eb_lookup_idx;

  always_comb begin
    eb_claim = 1'b0;
    if (is_write && req.full_line) begin
      mshr_alloc_source = SRC_LINE_NONE;
    end else if (eb_lookup_hit && eb_lookup_full) begin
      mshr_alloc_source = SRC_LINE_FORWARD;
      eb_claim          = mshr_alloc;
    end else if (eb_lookup_hit) begin
      mshr_alloc_source = SRC_LINE_WAIT_EB;
    end else begin
      mshr_alloc_source = SRC_LINE_MEMORY;
    end
  end

  assign mshr_target.is_write = is_write;
  assign mshr_target.port = req.port;
  assign mshr_target.rtag = req.rtag;
  assign mshr_target.resp = req.excl ? RESP_EXOKAY : RESP_OKAY;

  // tag write: the decision plus the repair of corrected and uncorrectable entries
  assign tag_write_ways = leave ? (decided_ways | d_bad | d_corr) : '0;
  assign tag_write = |tag_write_ways;
  assign tag_write_row = new_row;

  assign lru_write = touch_hit || install || (is_engine && (eng_touch || |eng_release_ways));
  assign lru_write_ranks = (d_req.cls == CLS_RELEASE) ? released_ranks
      : (is_fill && pass_prefetch) ? demoted_ranks : touched_ranks;

  // prefetched flags: set by a prefetch install, cleared by any other install and by a port hit,
  // and carried along by a relocation
  always_comb begin
    lru_write_flags = d_flags;
    if (touch_hit) lru_write_flags[hit_index] = 1'b0;
    if (install) lru_write_flags[victim_index] = pass_prefetch;
    if (is_engine) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (eng_install_ways[way]) lru_write_flags[way] = d_flags[hit_index];
      end
    end
  end

  // data stages
  assign data_valid           = (accept && (data_op != DOP_NONE || data_rsp.valid))
      || (eng_decide_hold && eng_eb_alloc);
  assign data_set = d_set;
  assign data_eb_idx = eb_grant_idx;

  // outcome broadcast and kill of younger requests of a rejected source
  assign dres.valid = leave;
  assign dres.accept = accept;
  assign dres.src = d_req.src;
  assign dres.reason = accept ? RSN_NONE : reason;
  assign dres.mshr = reason_mshr;

  always_comb begin
    kill = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (leave && !accept && d_req.src == SRC_W'(source)) kill[source] = 1'b1;
    end
  end

  // exclusive monitor
  assign xmon_valid  = d_valid && is_port;
  assign xmon_write  = is_write;
  assign xmon_excl   = req.excl;
  assign xmon_commit = accept && is_port && !bad_any;

  // Ways dropped for an uncorrectable entry count against the owner they read with, when they
  // read valid and that owner is built.
  logic [NUM_WAYS-1:0] occ_dec;
  logic                preload_pass;

  always_comb begin
    occ_dec = '0;
    if (leave) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        occ_dec[way] = d_bad[way] && d_row[way].valid && 32'(d_row[way].owner) < NUM_PARTITIONS;
      end
    end
    if (install && row_valid[victim_index]) occ_dec[victim_index] = 1'b1;
    if (is_engine && (leave || eng_decide_hold)) occ_dec = occ_dec | eng_occ_dec;
  end

  assign preload_pass = leave && is_fill && accept && pass_preload;

  // a demand that uses a prefetch: the first merge into its entry, or a hit on its line
  logic useful_merge;
  logic useful_hit;

  assign useful_merge = mshr_merge && |(match_first & mshr_prefetch);
  assign useful_hit   = touch_hit && d_flags[hit_index];

  // events and engine results, registered
  logic              tag_err_valid_q;
  logic              tag_err_uncorr_q;
  logic [ WAY_W-1:0] tag_err_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf            <= '0;
      tag_err_valid_q <= 1'b0;
      eng             <= '0;
    end else begin
      perf.hit          <= count_hit;
      perf.miss         <= count_miss;
      perf.req_part     <= req.part;
      perf.req_line     <= req.line;
      perf.occ_inc      <= install || (leave && is_engine && eng_occ_inc);
      perf.occ_inc_part <= req.part;
      perf.occ_dec      <= MAX_WAYS'(occ_dec);
      for (int way = 0; way < MAX_WAYS; way++) begin
        perf.occ_dec_part[way] <= (way < NUM_WAYS) ? d_row[way%NUM_WAYS].owner : '0;
      end
      perf.writeback      <= (install && victim_dirty) || (is_engine && eng_writeback);
      perf.writeback_part <= is_engine ? eng_writeback_part : victim_owner;
      perf.pf_issued      <= is_prefetch && mshr_alloc;
      perf.pf_useful      <= useful_merge || useful_hit;
      perf.pf_part        <= useful_merge ? mshr_parts[match_idx[MSHR_IDX_W-1:0]]
          : useful_hit ? d_row[hit_index].owner : req.part;
      tag_err_valid_q     <= leave && (bad_any || corr_any);
      eng.valid           <= eng_result_valid || preload_pass;
      eng.engine          <= preload_pass ? ENG_LOCK : req.port;
      eng.pending         <= eng_result_pending && !preload_pass;
      eng.fail            <= preload_pass ? (pass_failed || repl_bypass) : eng_result_fail;
    end
  end

  always_ff @(posedge clk) begin
    tag_err_uncorr_q <= bad_any;
    tag_err_way_q    <= bad_any ? lowest_way(d_bad) : lowest_way(d_corr);
  end

  // A tag event logs set and bank only, so its line is formed from the set of D, which the
  // pipeline keeps for its RAM writes.
  always_comb begin
    tag_err.valid = tag_err_valid_q;
    tag_err.etype = tag_err_uncorr_q ? ERR_TAG_UNCORR : ERR_TAG_CORR;
    tag_err.line  = way_line('0, prev_d_set, BANK_ID, BANK_BITS, SET_BITS);
    tag_err.bank  = BANK_ID;
    tag_err.set   = prev_d_set;
    tag_err.way   = tag_err_way_q;
  end

endmodule
