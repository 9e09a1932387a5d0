bind sbk_bank sbk_cover_bank #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_WAYS      (NUM_WAYS),
    .SETS_PER_BANK (SETS_PER_BANK),
    .MSHRS_PER_BANK(MSHRS_PER_BANK)
) u_cover_bank (
    .clk              (clk),
    .rst_n            (rst_n),
    .leave            (u_ctl.leave),
    .d_req            (d_req),
    .accept           (u_ctl.accept),
    .reason           (u_ctl.reason),
    .hit_any          (u_ctl.hit_any),
    .bad_any          (u_ctl.bad_any),
    .corr_any         (u_ctl.corr_any),
    .d_way            (u_ctl.d_way),
    .mask             (u_ctl.mask),
    .partial_write    (u_ctl.partial_write),
    .xmon_hit         (u_ctl.xmon_hit),
    .d_valid          (d_valid),
    .hold_book        (u_ctl.hold_book),
    .hold_set         (u_ctl.hold_set),
    .hold_rsp         (u_ctl.hold_rsp),
    .respec           (u_ctl.d_respec),
    .decide_hold      (u_ctl.eng_decide_hold),
    .match_first      (u_ctl.match_first),
    .match_has_read   (u_ctl.match_has_read),
    .mshr_visible     (mshr_visible),
    .mshr_in_flight   (u_mshr.in_flight_q),
    .mshr_lines       (u_mshr.lines),
    .mshr_idle        (u_mshr.idle),
    .mshr_part_full   (u_ctl.mshr_part_full),
    .mshr_alloc       (u_ctl.mshr_alloc),
    .mshr_merge       (u_ctl.mshr_merge),
    .mshr_alloc_source(u_ctl.mshr_alloc_source),
    .repl_bypass      (u_ctl.repl_bypass),
    .pass_failed      (u_ctl.pass_failed),
    .pass_has_write   (u_ctl.pass_has_write),
    .pass_preload     (u_ctl.pass_preload),
    .install          (u_ctl.install),
    .victim_dirty     (u_ctl.victim_dirty),
    .victim_way       (u_ctl.victim_way),
    .d_row            (u_ctl.d_row),
    .row_valid        (u_ctl.row_valid),
    .row_lock         (u_ctl.row_lock),
    .eb_grant_valid   (u_ctl.eb_grant_ready),
    .victim_busy      (u_ctl.victim_busy),
    .victim_line      (u_ctl.data_line),
    .eng_lock_hit     (u_ctl.u_eng.lock_q),
    .eng_locked_other (u_ctl.u_eng.locked_other),
    .eng_relocate     (u_ctl.u_eng.relocate),
    .eng_alt_dirty    (u_ctl.u_eng.alt_dirty),
    .eng_target_dirty (u_ctl.u_eng.way_entry.dirty),
    .eng_target_lock  (u_ctl.u_eng.way_entry.lock),
    .eng_released     (u_ctl.u_eng.released),
    .cfg_mask         (u_ctl.cfg_mask),
    .data_err         (data_err),
    .perf             (u_ctl.perf)
);

bind sbk_bank_eng sbk_cover_bank_eng u_cover_bank_eng (
    .clk         (clk),
    .rst_n       (rst_n),
    .leave       (leave),
    .accept      (accept),
    .d_req       (d_req),
    .target      (target),
    .target_dirty(target_dirty),
    .target_lock (way_entry.lock)
);

bind sbk_lock sbk_cover_lock u_cover_lock (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_walk (start_walk),
    .command    (command),
    .suspend_hit(suspend_hit),
    .finish_now (finish_now),
    .running    (running),
    .fail_seen  (fail_sum != '0)
);

bind sbk_evict sbk_cover_evict #(
    .NUM_BANKS(NUM_BANKS)
) u_cover_evict (
    .clk            (clk),
    .rst_n          (rst_n),
    .free_vec       (free_vec),
    .full_q         (full_q),
    .acked          (acked),
    .pred_valid_q   (pred_valid_q),
    .claim_q        (claim_q),
    .claim_set      (claim_set),
    .ack_set        (ack_set),
    .pending_targets(pending_targets),
    .alloc          (alloc),
    .alloc_rec      (alloc_rec),
    .alloc_hit      (alloc_hit),
    .data_valid     (data_valid),
    .forward_take   (forward_take),
    .b_valid        (wb.b_valid),
    .b_err          (wb.b_err),
    .b_idx          (wb.b_idx)
);

bind sbk_dnm sbk_cover_dnm u_cover_dnm (
    .clk         (clk),
    .rst_n       (rst_n),
    .line_valid  (wb.line_valid),
    .line_poison (wb.line_poison),
    .wb_match    (wb_match),
    .wb_mask     (wb_mask),
    .poison_valid(poison_valid_q),
    .ar_take     (ar_take),
    .fill_match  (fill_match),
    .fill_error  (r_valid_q && r_err_q),
    .err_event   (evt.err)
);

bind sbk_regs sbk_cover_regs #(
    .NUM_EVT_SOURCES(NUM_EVT_SOURCES)
) u_cover_regs (
    .clk      (clk),
    .rst_n    (rst_n),
    .irq_set  (REG_W'(irq_set)),
    .err_event(err_event),
    .commit   (mask.commit)
);

bind sbk_alloc sbk_cover_alloc u_cover_alloc (
    .clk       (clk),
    .rst_n     (rst_n),
    .pinning   (state_q == ST_PIN),
    .counting  (state_q == ST_COUNT),
    .checking  (state_q == ST_CHECK),
    .granting  (state_q == ST_GRANT),
    .committing(mask.alloc_commit),
    .over_pool (total > TOTAL_W'(ways_left_q)),
    .member    (member_q),
    .old_mask  (old_mask_q),
    .assigned  (assigned_q),
    .min_ways  (min_ways_q),
    .pool      (pool_q),
    .pin       (pin_q),
    .candidates(candidates),
    .winner    (winner)
);

bind sbk_umon_ctr sbk_cover_umon #(
    .NUM_BANKS(NUM_BANKS)
) u_cover_umon (
    .clk       (clk),
    .rst_n     (rst_n),
    .evt       (evt),
    .epoch_end (epoch_end),
    .bind_write(umon.bind_write)
);

bind sbk_bank_arb sbk_cover_arb u_cover_arb (
    .clk         (clk),
    .rst_n       (rst_n),
    .weight      (weight),
    .share       (share),
    .shared_valid(shared_valid),
    .issued      ({engine_q.issue, port_issue}),
    .used        (used),
    .stay        (stay)
);

bind sbk_port sbk_cover_port u_cover_port (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_avail(slot_avail),
    .rvalid    (axi.rvalid),
    .rready    (axi.rready),
    .err_valid (err_valid),
    .err_ready (err_ready)
);

bind sbk_xmon sbk_cover_xmon #(
    .NUM_BANKS(NUM_BANKS),
    .ENTRIES  (ENTRIES)
) u_cover_xmon (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_entry(free_entry),
    .check     (check),
    .write     (write),
    .excl      (excl),
    .commit    (commit)
);

bind sbk_llc sbk_cover_top u_cover_top (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(init_done),
    .arvalid  (s_arvalid),
    .arready  (s_arready),
    .awvalid  (s_awvalid),
    .awready  (s_awready),
    .rvalid   (s_rvalid),
    .bvalid   (s_bvalid)
);
