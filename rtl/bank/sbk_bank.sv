module sbk_bank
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

    sbk_bank_req_if.bank  req,
    sbk_bank_stat_if.bank stat,
    sbk_queue_if.source   fill_q,
    sbk_queue_if.source   correct_q,
    sbk_wbuf_if.bank      wbuf,
    sbk_xmon_if.bank      xmon,
    sbk_rsp_if.source     rsp,
    sbk_fill_if.bank      fill,
    sbk_eb_if.bank        eb,
    sbk_cfg_if.unit       cfg,
    sbk_evt_if.source     evt
);

  localparam int unsigned FILL_SOURCE = 32'(SRC_FILL);

  if (NUM_PARTITIONS < 1 || NUM_PARTITIONS > MAX_PARTS) begin : g_bad_parts
    $error("sbk_bank: NUM_PARTITIONS must be 1 to %0d", MAX_PARTS);
  end

  // reset sweep
  logic             sweep_valid;
  logic [SET_W-1:0] sweep_set;
  logic             init_done;

  sbk_bank_init #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_init (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_valid(sweep_valid),
      .sweep_set  (sweep_set),
      .done       (init_done)
  );

  // stages A to D
  logic                                               d_valid;
  stage_req_t                                         d_req;
  tag_entry_t   [      NUM_WAYS-1:0]                  d_row;
  logic         [      NUM_WAYS-1:0][     RANK_W-1:0] d_ranks;
  logic         [      NUM_WAYS-1:0]                  d_flags;
  logic         [      NUM_WAYS-1:0]                  d_hit;
  logic         [      NUM_WAYS-1:0]                  d_bad;
  logic         [      NUM_WAYS-1:0]                  d_corr;
  logic         [MSHRS_PER_BANK-1:0]                  d_match;
  logic         [        LINE_W-1:0]                  d_wdata;
  logic         [    LINE_BYTES-1:0]                  d_wstrb;
  logic         [         WAY_W-1:0]                  d_way;
  logic         [         WAY_W-1:0]                  d_alt_way;
  logic         [         SET_W-1:0]                  prev_d_set;
  logic         [      NUM_WAYS-1:0]                  d_mask;
  logic                                               d_bypass;
  logic                                               d_respec;
  logic                                               d_respec_queued;
  logic                                               d_mask_moved;
  logic                                               d_holdable;
  logic                                               c_valid;
  stage_req_t                                         c_req;
  // stage status for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               hold_c;
  logic                                               pipe_rsp_space;
  logic                                               err_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // decisions at D
  logic                                               hold_d;
  logic                                               hold_base;
  logic                                               ram_read;
  logic                                               read_alt;
  sbk_dres_t                                          dres;
  logic         [   NUM_SOURCES-1:0]                  kill;
  logic                                               tag_write;
  logic         [      NUM_WAYS-1:0]                  tag_write_ways;
  logic         [      NUM_WAYS-1:0]                  tag_write_install;
  tag_entry_t   [      NUM_WAYS-1:0]                  tag_write_row;
  logic                                               lru_write;
  logic         [      NUM_WAYS-1:0][     RANK_W-1:0] lru_write_ranks;
  logic         [      NUM_WAYS-1:0]                  lru_write_flags;

  // miss entries
  logic         [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] mshr_lines;
  logic         [MSHRS_PER_BANK-1:0]                  mshr_visible;
  logic         [MSHRS_PER_BANK-1:0]                  mshr_has_read;
  logic         [MSHRS_PER_BANK-1:0]                  mshr_full;
  logic         [MSHRS_PER_BANK-1:0]                  mshr_idle;
  logic         [MSHRS_PER_BANK-1:0]                  mshr_prefetch;
  logic         [MSHRS_PER_BANK-1:0][     PART_W-1:0] mshr_parts;
  logic                                               mshr_free_any;
  logic         [        MSHR_W-1:0]                  mshr_free_idx;
  logic         [     MAX_PARTS-1:0]                  mshr_part_full;
  logic                                               mshr_alloc;
  logic                                               mshr_alloc_preload;
  logic                                               mshr_alloc_pf;
  logic         [        MSHR_W-1:0]                  mshr_alloc_idx;
  line_source_e                                       mshr_alloc_source;
  logic         [          EB_W-1:0]                  mshr_alloc_eb_idx;
  logic                                               mshr_merge;
  logic         [        MSHR_W-1:0]                  mshr_merge_idx;
  mshr_target_t                                       mshr_target;
  logic                                               mshr_pass;
  logic                                               mshr_pass_bypass;
  logic         [    LINE_BYTES-1:0]                  pass_wr_bytes;
  logic                                               pass_has_write;
  logic         [WORDS_PER_LINE-1:0]                  pass_poison;
  logic         [        LINE_W-1:0]                  pass_data;
  mshr_target_t [   MAX_TARGETS-1:0]                  pass_targets;
  logic         [   MAX_TARGETS-1:0]                  pass_target_valid;
  logic                                               pass_preload;
  logic                                               pass_prefetch;
  logic                                               pass_failed;
  logic                                               mshr_rsp_push;
  sbk_rsp_t                                           mshr_rsp_line;
  logic                                               mshr_rsp_space;
  logic                                               wake_mshr_free;
  logic         [     MAX_PARTS-1:0]                  wake_quota_free;
  logic         [     MAX_MSHRS-1:0]                  wake_mshr_busy;
  sbk_err_evt_t                                       fill_err;
  logic                                               eb_free;

  // data stages and responses
  logic                                               data_valid;
  data_op_e                                           data_op;
  logic         [         SET_W-1:0]                  data_set;
  logic         [         WAY_W-1:0]                  data_way;
  logic         [   LINE_ADDR_W-1:0]                  data_line;
  logic         [        LINE_W-1:0]                  data_wdata;
  logic         [    LINE_BYTES-1:0]                  data_wstrb;
  logic         [WORDS_PER_LINE-1:0]                  data_poison;
  logic                                               data_victim;
  logic         [          EB_W-1:0]                  data_eb_idx;
  rsp_info_t                                          data_rsp;
  logic                                               book_now;
  logic                                               book_next;
  logic                                               hold_m;
  logic         [         SET_W-1:0]                  hold_m_set;
  logic                                               hold_e;
  logic         [         SET_W-1:0]                  hold_e_set;
  logic         [               1:0]                  rsp_inflight;
  logic                                               pipe_rsp_push;
  sbk_rsp_t                                           pipe_rsp_line;
  logic         [   RSP_COUNT_W-1:0]                  pipe_rsp_count;
  logic                                               victim_reserve;
  logic                                               victim_busy;
  logic                                               victim_load;
  sbk_eb_data_t                                       victim_line;
  logic                                               correct_push;
  logic         [         SET_W-1:0]                  correct_set;
  logic         [         WAY_W-1:0]                  correct_way;
  logic                                               scrub_end;
  logic                                               patrol_free;

  // events
  sbk_err_evt_t                                       tag_err;
  sbk_err_evt_t                                       data_err;

  sbk_bank_pipe #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req.valid),
      .req_src          (req.src),
      .req_req          (req.req),
      .req_ready        (req.ready),
      .sweep_valid      (sweep_valid),
      .sweep_set        (sweep_set),
      .init_done        (init_done),
      .mshr_line        (mshr_lines),
      .mshr_visible     (mshr_visible),
      .cfg_mask         (cfg.mask),
      .wbuf_port        (wbuf.rd_port),
      .wbuf_slot        (wbuf.rd_slot),
      .wbuf_data        (wbuf.rd_data),
      .wbuf_strb        (wbuf.rd_strb),
      .c_port           (xmon.c_port),
      .c_axi_id         (xmon.c_axi_id),
      .c_line           (xmon.c_line),
      .c_valid          (c_valid),
      .c_req            (c_req),
      .d_valid          (d_valid),
      .d_req            (d_req),
      .d_row            (d_row),
      .d_ranks          (d_ranks),
      .d_flags          (d_flags),
      .d_hit            (d_hit),
      .d_bad            (d_bad),
      .d_corr           (d_corr),
      .d_match          (d_match),
      .d_wdata          (d_wdata),
      .d_wstrb          (d_wstrb),
      .d_way            (d_way),
      .d_alt_way        (d_alt_way),
      .prev_d_set       (prev_d_set),
      .d_mask           (d_mask),
      .d_bypass         (d_bypass),
      .d_respec         (d_respec),
      .d_respec_queued  (d_respec_queued),
      .d_mask_moved     (d_mask_moved),
      .d_holdable       (d_holdable),
      .hold_d           (hold_d),
      .hold_base        (hold_base),
      .kill             (kill),
      .tag_write        (tag_write),
      .tag_write_ways   (tag_write_ways),
      .tag_write_install(tag_write_install),
      .tag_write_row    (tag_write_row),
      .lru_write        (lru_write),
      .lru_write_ranks  (lru_write_ranks),
      .lru_write_flags  (lru_write_flags),
      .alloc            (mshr_alloc),
      .alloc_idx        (mshr_alloc_idx),
      .hold_c           (hold_c)
  );

  // wait order of the MSHRs, quota units and buffer entries: a freed unit goes to the source that
  // has waited longest for it, so the inputs of the decision are gated for the source at D
  logic                   rsv_mshr_free_any;
  logic [  MAX_PARTS-1:0] rsv_part_full;
  logic                   rsv_eb_grant_ready;
  logic [NUM_SOURCES-1:0] rsv_behind;
  logic [  MAX_PARTS-1:0] quota_free_q;

  sbk_bank_rsv #(
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_rsv (
      .clk             (clk),
      .rst_n           (rst_n),
      .dres            (dres),
      .dres_part       (d_req.req.part),
      .d_src           (d_req.src),
      .mshr_free_any   (mshr_free_any),
      .mshr_part_full  (mshr_part_full),
      .eb_grant_ready  (eb.grant_ready),
      .quota_free      (quota_free_q),
      .eb_alloc        (eb.alloc),
      .d_mshr_free_any (rsv_mshr_free_any),
      .d_part_full     (rsv_part_full),
      .d_eb_grant_ready(rsv_eb_grant_ready),
      .behind          (rsv_behind),
      .eb_want         (eb.want),
      .eb_done         (eb.done)
  );

  // prefetch terms formed at C
  logic d_pf_room;
  // the request at D may allocate, for the checker of the prefetch limits
  /* verilator lint_off UNUSEDSIGNAL */
  logic d_may_alloc;
  /* verilator lint_on UNUSEDSIGNAL */

  sbk_bank_pf #(
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
  ) u_pf (
      .clk            (clk),
      .rst_n          (rst_n),
      .c_valid        (c_valid),
      .c_req          (c_req),
      .hold_c         (hold_c),
      .d_valid        (d_valid),
      .mshr_idle      (mshr_idle),
      .mshr_prefetch  (mshr_prefetch),
      .mshr_parts     (mshr_parts),
      .cfg_pf_reserve (cfg.pf_reserve),
      .cfg_pf_mshr_max(cfg.pf_mshr_max),
      .d_room         (d_pf_room),
      .d_may_alloc    (d_may_alloc)
  );

  sbk_bank_ctl #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .d_valid           (d_valid),
      .d_req             (d_req),
      .d_row             (d_row),
      .d_ranks           (d_ranks),
      .d_flags           (d_flags),
      .d_hit             (d_hit),
      .d_bad             (d_bad),
      .d_corr            (d_corr),
      .d_match           (d_match),
      .d_wdata           (d_wdata),
      .d_wstrb           (d_wstrb),
      .d_way             (d_way),
      .d_alt_way         (d_alt_way),
      .prev_d_set        (prev_d_set),
      .d_mask            (d_mask),
      .d_bypass          (d_bypass),
      .d_respec          (d_respec),
      .d_respec_queued   (d_respec_queued),
      .d_mask_moved      (d_mask_moved),
      .d_holdable        (d_holdable),
      .d_pf_room         (d_pf_room),
      .cfg_mask          (cfg.mask),
      .mshr_visible      (mshr_visible),
      .mshr_has_read     (mshr_has_read),
      .mshr_full         (mshr_full),
      .mshr_free_any     (rsv_mshr_free_any),
      .mshr_free_idx     (mshr_free_idx),
      .mshr_part_full    (rsv_part_full),
      .mshr_prefetch     (mshr_prefetch),
      .mshr_parts        (mshr_parts),
      .pass_wr_bytes     (pass_wr_bytes),
      .pass_has_write    (pass_has_write),
      .pass_poison       (pass_poison),
      .pass_data         (pass_data),
      .pass_targets      (pass_targets),
      .pass_target_valid (pass_target_valid),
      .pass_preload      (pass_preload),
      .pass_prefetch     (pass_prefetch),
      .pass_failed       (pass_failed),
      .eb_grant_ready    (rsv_eb_grant_ready),
      .eb_grant_idx      (eb.grant_idx),
      .eb_lookup_hit     (eb.lookup_hit),
      .eb_lookup_idx     (eb.lookup_idx),
      .eb_lookup_full    (eb.lookup_full),
      .eb_alloc          (eb.alloc),
      .eb_alloc_rec      (eb.alloc_rec),
      .eb_claim          (eb.claim),
      .eb_claim_idx      (eb.claim_idx),
      .victim_busy       (victim_busy),
      .victim_reserve    (victim_reserve),
      .patrol_free       (patrol_free),
      .xmon_hit          (xmon.hit),
      .xmon_valid        (xmon.valid),
      .xmon_write        (xmon.write),
      .xmon_excl         (xmon.excl),
      .xmon_commit       (xmon.commit),
      .book_now          (book_now),
      .book_next         (book_next),
      .hold_m            (hold_m),
      .hold_m_set        (hold_m_set),
      .hold_e            (hold_e),
      .hold_e_set        (hold_e_set),
      .rsp_count         (pipe_rsp_count),
      .rsp_inflight      (rsp_inflight),
      .hold_d            (hold_d),
      .hold_base         (hold_base),
      .ram_read          (ram_read),
      .read_alt          (read_alt),
      .dres              (dres),
      .kill              (kill),
      .tag_write         (tag_write),
      .tag_write_ways    (tag_write_ways),
      .tag_write_install (tag_write_install),
      .tag_write_row     (tag_write_row),
      .lru_write         (lru_write),
      .lru_write_ranks   (lru_write_ranks),
      .lru_write_flags   (lru_write_flags),
      .mshr_alloc        (mshr_alloc),
      .mshr_alloc_preload(mshr_alloc_preload),
      .mshr_alloc_pf     (mshr_alloc_pf),
      .mshr_alloc_idx    (mshr_alloc_idx),
      .mshr_alloc_source (mshr_alloc_source),
      .mshr_alloc_eb_idx (mshr_alloc_eb_idx),
      .mshr_merge        (mshr_merge),
      .mshr_merge_idx    (mshr_merge_idx),
      .mshr_target       (mshr_target),
      .mshr_pass         (mshr_pass),
      .mshr_pass_bypass  (mshr_pass_bypass),
      .data_valid        (data_valid),
      .data_op           (data_op),
      .data_set          (data_set),
      .data_way          (data_way),
      .data_line         (data_line),
      .data_wdata        (data_wdata),
      .data_wstrb        (data_wstrb),
      .data_poison       (data_poison),
      .data_victim       (data_victim),
      .data_eb_idx       (data_eb_idx),
      .data_rsp          (data_rsp),
      .perf              (evt.perf),
      .tag_err           (tag_err),
      .eng               (stat.eng)
  );

  assign eb.lookup_line = d_req.req.line;
  assign eb.claim_mshr  = mshr_alloc_idx;

  assign xmon.port      = d_req.req.port;
  assign xmon.axi_id    = d_req.req.axi_id;
  assign xmon.line      = d_req.req.line;
  assign xmon.hold      = hold_base;

  sbk_mshr #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .lines            (mshr_lines),
      .visible          (mshr_visible),
      .idle             (mshr_idle),
      .prefetch         (mshr_prefetch),
      .parts            (mshr_parts),
      .has_read         (mshr_has_read),
      .full             (mshr_full),
      .free_any         (mshr_free_any),
      .free_idx         (mshr_free_idx),
      .part_full        (mshr_part_full),
      .cfg_quota        (cfg.quota),
      .alloc            (mshr_alloc),
      .alloc_idx        (mshr_alloc_idx),
      .alloc_source     (mshr_alloc_source),
      .alloc_eb_idx     (mshr_alloc_eb_idx),
      .alloc_line       (d_req.req.line),
      .alloc_part       (d_req.req.part),
      .alloc_preload    (mshr_alloc_preload),
      .alloc_prefetch   (mshr_alloc_pf),
      .merge            (mshr_merge),
      .merge_idx        (mshr_merge_idx),
      .target           (mshr_target),
      .wdata            (d_wdata),
      .wstrb            (d_wstrb),
      .pass             (mshr_pass),
      .pass_bypass      (mshr_pass_bypass),
      .pass_idx         (d_req.req.mshr),
      .pass_wr_bytes    (pass_wr_bytes),
      .pass_has_write   (pass_has_write),
      .pass_poison      (pass_poison),
      .pass_data        (pass_data),
      .pass_targets     (pass_targets),
      .pass_target_valid(pass_target_valid),
      .pass_preload     (pass_preload),
      .pass_prefetch    (pass_prefetch),
      .pass_failed      (pass_failed),
      .fill_valid       (fill_q.valid),
      .fill_req         (fill_q.req),
      .fill_issue       (fill_q.issue),
      .dres             (dres),
      .eb_free          (eb_free && !rsv_behind[FILL_SOURCE]),
      .ar_valid         (fill.ar_valid),
      .ar_ready         (fill.ar_ready),
      .ar_line          (fill.ar_line),
      .ar_mshr          (fill.ar_mshr),
      .r_valid          (fill.r_valid),
      .r_mshr           (fill.r_mshr),
      .r_data           (fill.r_data),
      .r_last           (fill.r_last),
      .r_err            (fill.r_err),
      .r_poison         (fill.r_poison),
      .fwd_valid        (eb.fwd_valid),
      .fwd_mshr         (eb.fwd_mshr),
      .fwd_data         (eb.fwd_data),
      .fwd_poison       (eb.fwd_poison),
      .eb_busy          (eb.busy),
      .rsp_push         (mshr_rsp_push),
      .rsp_line         (mshr_rsp_line),
      .rsp_space        (mshr_rsp_space),
      .wake_mshr_free   (wake_mshr_free),
      .wake_quota_free  (wake_quota_free),
      .wake_mshr_busy   (wake_mshr_busy),
      .fill_err         (fill_err)
  );

  sbk_bank_data #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_WAYS(NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .data_valid  (data_valid),
      .data_op     (data_op),
      .data_set    (data_set),
      .data_way    (data_way),
      .data_line   (data_line),
      .data_wdata  (data_wdata),
      .data_wstrb  (data_wstrb),
      .data_poison (data_poison),
      .data_victim (data_victim),
      .data_eb_idx (data_eb_idx),
      .data_rsp    (data_rsp),
      .read_valid  (ram_read),
      .read_set    (data_set),
      .read_way    (read_alt ? d_alt_way : d_way),
      .book_now    (book_now),
      .book_next   (book_next),
      .hold_m      (hold_m),
      .hold_m_set  (hold_m_set),
      .hold_e      (hold_e),
      .hold_e_set  (hold_e_set),
      .rsp_inflight(rsp_inflight),
      .rsp_push    (pipe_rsp_push),
      .rsp_line    (pipe_rsp_line),
      .victim_load (victim_load),
      .victim_line (victim_line),
      .correct_push(correct_push),
      .correct_set (correct_set),
      .correct_way (correct_way),
      .scrub_end   (scrub_end),
      .data_err    (data_err)
  );

  sbk_bank_rsp u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_push     (pipe_rsp_push),
      .pipe_rsp      (pipe_rsp_line),
      .pipe_count    (pipe_rsp_count),
      .pipe_space    (pipe_rsp_space),
      .mshr_push     (mshr_rsp_push),
      .mshr_rsp      (mshr_rsp_line),
      .mshr_ready    (mshr_rsp_space),
      .rsp_valid     (rsp.valid),
      .rsp_line      (rsp.rsp),
      .rsp_ready     (rsp.ready),
      .victim_reserve(victim_reserve),
      .victim_load   (victim_load),
      .victim_line   (victim_line),
      .victim_busy   (victim_busy),
      .eb_data_valid (eb.data_valid),
      .eb_data       (eb.data),
      .eb_data_ready (eb.data_ready)
  );

  sbk_bank_corr #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (correct_push),
      .push_scrub (scrub_end),
      .push_set   (correct_set),
      .push_way   (correct_way),
      .reserve    (data_valid && data_op == DOP_SCRUB),
      .scrub_end  (scrub_end),
      .patrol_free(patrol_free),
      .valid      (correct_q.valid),
      .req        (correct_q.req),
      .issue      (correct_q.issue),
      .dres       (dres)
  );

  sbk_bank_evt u_evt (
      .clk     (clk),
      .rst_n   (rst_n),
      .tag_err (tag_err),
      .data_err(data_err),
      .fill_err(fill_err),
      .err     (evt.err),
      .lost    (err_lost)
  );

  // Wake levels are registered, so a source sees a freed resource one cycle later and its
  // eligibility starts from registers. The buffer's promise and the patrol slot are registers
  // already.
  logic                 mshr_free_q;
  logic [MAX_MSHRS-1:0] mshr_busy_q;

  assign eb_free = eb.grant_ready && !victim_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_free_q  <= 1'b0;
      quota_free_q <= '0;
      mshr_busy_q  <= '0;
    end else begin
      mshr_free_q  <= wake_mshr_free;
      quota_free_q <= wake_quota_free;
      mshr_busy_q  <= wake_mshr_busy;
    end
  end

  // broadcast to the sources of this bank
  assign stat.dres              = dres;
  assign stat.init_done         = init_done;
  assign stat.wake.mshr_free    = mshr_free_q;
  assign stat.wake.quota_free   = quota_free_q;
  assign stat.wake.mshr_busy    = mshr_busy_q;
  assign stat.wake.eb_free      = eb_free;
  assign stat.wake.correct_free = patrol_free;
  assign stat.wake.behind       = rsv_behind;

endmodule
