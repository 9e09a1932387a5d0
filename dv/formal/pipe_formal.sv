module pipe_formal
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 2,
    parameter int unsigned SETS_PER_BANK  = 4,
    parameter int unsigned NUM_WAYS       = 4,
    parameter int unsigned MSHRS_PER_BANK = 4,
    // the install rule is checked on fill passes, or else on preload relocations
    parameter bit          RELOCATION     = 1'b0,
    // a fill pass that leaves D never hits its line, as the bank checker asserts
    parameter bit          FILL_MISSES    = 1'b0
) (
    input logic clk,

    // arbiter winner and configuration
    input logic                               req_valid,
    input logic [SRC_W-1:0]                   req_src,
    input sbk_req_t                           req_req,
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,
    input logic [LINE_W-1:0]                  wbuf_data,
    input logic [LINE_BYTES-1:0]              wbuf_strb,

    // miss entries, eviction buffer, exclusive monitor and data stages, free
    input logic [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] mshr_lines,
    input logic [MSHRS_PER_BANK-1:0] mshr_visible,
    input logic [MSHRS_PER_BANK-1:0] mshr_has_read,
    input logic [MSHRS_PER_BANK-1:0] mshr_full,
    input logic mshr_free_any,
    input logic [ MSHR_W-1:0] mshr_free_idx,
    input logic [ MAX_PARTS-1:0] mshr_part_full,
    input logic [ LINE_BYTES-1:0] pass_wr_bytes,
    input logic [WORDS_PER_LINE-1:0] pass_poison,
    input logic [ LINE_W-1:0] pass_data,
    input mshr_target_t [ MAX_TARGETS-1:0] pass_targets,
    input logic [ MAX_TARGETS-1:0] pass_target_valid,
    input logic pass_preload,
    input logic pass_failed,
    // prefetch entries and the prefetch room formed at C, free
    input logic [MSHRS_PER_BANK-1:0] mshr_prefetch,
    input logic [MSHRS_PER_BANK-1:0][PART_W-1:0] mshr_parts,
    input logic pass_prefetch,
    input logic d_pf_room,
    input logic book_now,
    input logic book_next,
    input logic hold_m,
    input logic [ SET_W-1:0] hold_m_set,
    input logic hold_e,
    input logic [ SET_W-1:0] hold_e_set,
    input logic [ 1:0] rsp_inflight,
    input logic [ RSP_COUNT_W-1:0] pipe_rsp_count,
    input logic victim_busy,
    input logic eb_grant_ready,
    input logic [EB_W-1:0] eb_grant_idx,
    input logic eb_lookup_hit,
    input logic [EB_W-1:0] eb_lookup_idx,
    input logic eb_lookup_full,
    input logic xmon_hit,
    input logic patrol_free
);

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // The reset sweep is left out, so the tag and LRU RAMs start from any contents.
  logic             sweep_valid;
  logic [SET_W-1:0] sweep_set;
  logic             init_done;

  assign sweep_valid = 1'b0;
  assign sweep_set   = '0;
  assign init_done   = 1'b1;

  logic d_valid;
  stage_req_t d_req;
  tag_entry_t [ NUM_WAYS-1:0] d_row;
  logic [ NUM_WAYS-1:0][ RANK_W-1:0] d_ranks;
  logic [ NUM_WAYS-1:0] d_hit;
  logic [ NUM_WAYS-1:0] d_bad;
  logic [ NUM_WAYS-1:0] d_corr;
  logic [MSHRS_PER_BANK-1:0] d_match;
  logic [ LINE_W-1:0] d_wdata;
  logic [ LINE_BYTES-1:0] d_wstrb;
  logic [ WAY_W-1:0] d_way;
  logic [ WAY_W-1:0] d_alt_way;
  logic [ SET_W-1:0] prev_d_set;
  logic [ NUM_WAYS-1:0] d_mask;
  logic d_bypass;
  logic d_respec;
  logic d_respec_queued;
  logic d_mask_moved;
  logic d_holdable;
  logic [ NUM_WAYS-1:0] d_flags;
  logic [ NUM_WAYS-1:0] lru_write_flags;
  logic mshr_alloc_pf;
  logic c_valid;
  stage_req_t c_req;
  logic hold_c;
  logic pipe_rsp_space;
  logic err_lost;
  logic hold_d;
  logic hold_base;
  logic ram_read;
  logic read_alt;
  sbk_dres_t dres;
  logic [ NUM_SOURCES-1:0] kill;
  logic tag_write;
  logic [ NUM_WAYS-1:0] tag_write_ways;
  logic [ NUM_WAYS-1:0] tag_write_install;
  tag_entry_t [ NUM_WAYS-1:0] tag_write_row;
  logic lru_write;
  logic [ NUM_WAYS-1:0][ RANK_W-1:0] lru_write_ranks;
  logic mshr_alloc;
  logic mshr_alloc_preload;
  logic [ MSHR_W-1:0] mshr_alloc_idx;
  line_source_e mshr_alloc_source;
  logic [ EB_W-1:0] mshr_alloc_eb_idx;
  logic mshr_merge;
  logic [ MSHR_W-1:0] mshr_merge_idx;
  mshr_target_t mshr_target;
  logic mshr_pass;
  logic mshr_pass_bypass;
  logic mshr_rsp_push;
  sbk_rsp_t mshr_rsp_line;
  logic mshr_rsp_space;
  logic wake_mshr_free;
  logic [ MAX_PARTS-1:0] wake_quota_free;
  logic [ MAX_MSHRS-1:0] wake_mshr_busy;
  sbk_err_evt_t fill_err;
  logic eb_free;
  logic data_valid;
  data_op_e data_op;
  logic [ SET_W-1:0] data_set;
  logic [ WAY_W-1:0] data_way;
  logic [ LINE_ADDR_W-1:0] data_line;
  logic [ LINE_W-1:0] data_wdata;
  logic [ LINE_BYTES-1:0] data_wstrb;
  logic [WORDS_PER_LINE-1:0] data_poison;
  logic data_victim;
  logic [ EB_W-1:0] data_eb_idx;
  rsp_info_t data_rsp;
  logic pipe_rsp_push;
  sbk_rsp_t pipe_rsp_line;
  logic victim_reserve;
  logic victim_load;
  sbk_eb_data_t victim_line;
  logic correct_push;
  logic [ SET_W-1:0] correct_set;
  logic [ WAY_W-1:0] correct_way;
  logic req_ready;
  logic [PORT_W-1:0] wbuf_port;
  logic [WSLOT_W-1:0] wbuf_slot;
  logic eb_alloc;
  sbk_eb_alloc_t eb_alloc_rec;
  logic eb_claim;
  logic [EB_W-1:0] eb_claim_idx;
  logic xmon_valid;
  logic xmon_write;
  logic xmon_excl;
  logic xmon_commit;
  logic [PORT_W-1:0] xmon_c_port;
  logic [S_ID_W-1:0] xmon_c_axi_id;
  logic [LINE_ADDR_W-1:0] xmon_c_line;
  sbk_perf_evt_t perf;
  sbk_eng_rsp_t eng;

  // units under proof
  sbk_bank_pipe #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_src          (req_src),
      .req_req          (req_req),
      .req_ready        (req_ready),
      .sweep_valid      (sweep_valid),
      .sweep_set        (sweep_set),
      .init_done        (init_done),
      .mshr_line        (mshr_lines),
      .mshr_visible     (mshr_visible),
      .cfg_mask         (cfg_mask),
      .wbuf_port        (wbuf_port),
      .wbuf_slot        (wbuf_slot),
      .wbuf_data        (wbuf_data),
      .wbuf_strb        (wbuf_strb),
      .c_port           (xmon_c_port),
      .c_axi_id         (xmon_c_axi_id),
      .c_line           (xmon_c_line),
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

  sbk_bank_ctl #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK)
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
      .cfg_mask          (cfg_mask),
      .mshr_visible      (mshr_visible),
      .mshr_has_read     (mshr_has_read),
      .mshr_full         (mshr_full),
      .mshr_free_any     (mshr_free_any),
      .mshr_free_idx     (mshr_free_idx),
      .mshr_part_full    (mshr_part_full),
      .mshr_prefetch     (mshr_prefetch),
      .mshr_parts        (mshr_parts),
      .pass_wr_bytes     (pass_wr_bytes),
      .pass_poison       (pass_poison),
      .pass_data         (pass_data),
      .pass_targets      (pass_targets),
      .pass_target_valid (pass_target_valid),
      .pass_preload      (pass_preload),
      .pass_prefetch     (pass_prefetch),
      .pass_failed       (pass_failed),
      .eb_grant_ready    (eb_grant_ready),
      .eb_grant_idx      (eb_grant_idx),
      .eb_lookup_hit     (eb_lookup_hit),
      .eb_lookup_idx     (eb_lookup_idx),
      .eb_lookup_full    (eb_lookup_full),
      .eb_alloc          (eb_alloc),
      .eb_alloc_rec      (eb_alloc_rec),
      .eb_claim          (eb_claim),
      .eb_claim_idx      (eb_claim_idx),
      .victim_busy       (victim_busy),
      .victim_reserve    (victim_reserve),
      .patrol_free       (patrol_free),
      .xmon_hit          (xmon_hit),
      .xmon_valid        (xmon_valid),
      .xmon_write        (xmon_write),
      .xmon_excl         (xmon_excl),
      .xmon_commit       (xmon_commit),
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
      .perf              (perf),
      .tag_err           (tag_err),
      .eng               (eng)
  );

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);

  typedef tag_entry_t [NUM_WAYS-1:0] row_t;

  function automatic logic unique_lines(input row_t row, input logic [NUM_WAYS-1:0] ignore);
    logic result;
    result = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = way + 1; other < NUM_WAYS; other++) begin
        if (row[way].valid && row[other].valid && !ignore[way] && !ignore[other]
            && row[way].tag == row[other].tag) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  function automatic logic permutation(input logic [NUM_WAYS-1:0][RANK_W-1:0] ranks);
    logic result;
    result = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (32'(ranks[way]) >= NUM_WAYS) result = 1'b0;
      for (int other = way + 1; other < NUM_WAYS; other++) begin
        if (ranks[way] == ranks[other]) result = 1'b0;
      end
    end
    return result;
  endfunction

  // what the sources can send, and the ranks of a set
  always_comb begin
    if (req_valid) begin
      assume (decode_class(req_src, req_req.op) != CLS_INVALID);
      assume (line_bank(req_req.line, BANK_BITS) == BANK_W'(BANK_INDEX));
      assume (32'(req_req.way) < NUM_WAYS);
    end
    if (started && d_valid) assume (permutation(d_ranks));

    // Without this, the array's free start can hold the line of a fill pass that then fails, and
    // a preload behind it in C takes the fill's way for its own.
    if (FILL_MISSES && started && d_valid && !hold_d && d_req.cls == CLS_FILL) assume (!(|d_hit));
  end

  // tag array rows as written since reset, with the write decided last cycle applied
  logic [SET_BITS-1:0]                           d_set;
  logic [TAG_MAX_W-1:0]                          d_tag;
  row_t                                          new_row;
  row_t [SETS_PER_BANK-1:0]                      shadow;
  logic [SETS_PER_BANK-1:0][NUM_WAYS-1:0]        known;
  logic                                          pending;
  logic [SET_BITS-1:0]                           pending_set;
  logic [NUM_WAYS-1:0]                           pending_ways;
  row_t                                          pending_row;
  row_t                                          current;
  logic [NUM_WAYS-1:0]                           current_known;

  assign d_set = SET_BITS'(line_set(d_req.req.line, BANK_BITS, SET_BITS));
  assign d_tag = line_tag(d_req.req.line, BANK_BITS, SET_BITS);

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      new_row[way] = tag_write_ways[way] ? tag_write_row[way] : d_row[way];
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      known   <= '0;
      pending <= 1'b0;
    end else begin
      pending <= tag_write;
      if (pending) begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          if (pending_ways[way]) begin
            shadow[pending_set][way] <= pending_row[way];
            known[pending_set][way]  <= 1'b1;
          end
        end
      end
    end
    pending_set  <= d_set;
    pending_ways <= tag_write_ways;
    pending_row  <= tag_write_row;
  end

  always_comb begin
    current       = shadow[d_set];
    current_known = known[d_set];
    if (pending && pending_set == d_set) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (pending_ways[way]) begin
          current[way]       = pending_row[way];
          current_known[way] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started && d_valid) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        // the D row is the array as written, and the hits are its compare
        if (current_known[way]) assert (d_row[way] == current[way] && !d_bad[way]);
        assert (d_hit[way] == (d_row[way].valid && !d_bad[way] && d_row[way].tag == d_tag));

        // an install never evicts a locked line or a line outside the requester's mask
        if (tag_write_ways[way] && tag_write_install[way] && d_row[way].valid && !d_bad[way]
            && d_row[way].tag != tag_write_row[way].tag
            && d_req.cls == (RELOCATION ? CLS_PRELOAD : CLS_FILL)) begin
          assert (!d_row[way].lock);
          assert (cfg_mask[d_req.req.part][way]);
        end
      end

      // A write keeps a row free of a second copy of a line. A fill whose line is already in the
      // row is left out, because the miss entry rules that out (bank checker).
      if (tag_write && unique_lines(d_row, d_bad) && !(d_req.cls == CLS_FILL && |d_hit)) begin
        assert (unique_lines(new_row, '0));
      end
    end
  end

endmodule
