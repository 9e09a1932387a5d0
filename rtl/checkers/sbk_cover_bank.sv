module sbk_cover_bank
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // stage D and its decision
    input logic                      leave,
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_req_t                d_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      accept,
    input reason_e                   reason,
    input logic                      hit_any,
    input logic                      bad_any,
    input logic                      corr_any,
    input logic       [   WAY_W-1:0] d_way,
    input logic       [NUM_WAYS-1:0] mask,
    input logic                      partial_write,
    input logic                      xmon_hit,

    // holds at D
    input logic d_valid,
    input logic hold_book,
    input logic hold_set,
    input logic hold_rsp,
    input logic respec,
    input logic decide_hold,

    // miss entries
    input logic         [MSHRS_PER_BANK-1:0]                  match_first,
    input logic                                               match_has_read,
    input logic         [MSHRS_PER_BANK-1:0]                  mshr_visible,
    input logic         [MSHRS_PER_BANK-1:0]                  mshr_in_flight,
    input logic         [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] mshr_lines,
    input logic         [MSHRS_PER_BANK-1:0]                  mshr_idle,
    input logic         [     MAX_PARTS-1:0]                  mshr_part_full,
    input logic                                               mshr_alloc,
    input logic                                               mshr_merge,
    input line_source_e                                       mshr_alloc_source,

    // fill pass
    input logic                             repl_bypass,
    input logic                             pass_failed,
    input logic                             pass_has_write,
    input logic                             pass_preload,
    input logic                             install,
    input logic                             victim_dirty,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [         WAY_W-1:0] victim_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_entry_t [      NUM_WAYS-1:0] d_row,
    input logic       [      NUM_WAYS-1:0] row_valid,
    input logic       [      NUM_WAYS-1:0] row_lock,
    input logic                             eb_grant_valid,
    input logic                             victim_busy,
    input logic       [   LINE_ADDR_W-1:0] victim_line,

    // engine requests
    input logic                eng_lock_hit,
    input logic                eng_locked_other,
    input logic                eng_relocate,
    input logic                eng_alt_dirty,
    input logic                eng_target_dirty,
    input logic                eng_target_lock,
    input logic [NUM_WAYS-1:0] eng_released,

    // active masks and events
    input logic          [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_err_evt_t                                data_err,
    input sbk_perf_evt_t                               perf
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);
  localparam int unsigned SET_SPAN = 2 ** SET_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  /* verilator lint_off UNUSEDSIGNAL */
  sbk_req_t                     req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         is_read;
  logic                         is_write;
  logic                         is_port;
  logic                         is_fill;
  logic                         is_preload;
  logic                         is_maint;
  logic                         is_release;
  logic                         is_scrub;
  logic                         rejected;
  logic                         match_any;
  logic     [      SET_W-1:0]   d_set;
  logic     [  WAY_IDX_W-1:0]   hit_index;
  logic     [  WAY_IDX_W-1:0]   victim_index;
  logic     [   NUM_WAYS-1:0]   usable;
  logic                         mask_changed;
  logic                         set_has_miss;
  logic                         way_in_build;

  assign req          = d_req.req;
  assign is_read      = d_req.cls == CLS_READ;
  assign is_write     = d_req.cls == CLS_WRITE;
  assign is_port      = is_read || is_write;
  assign is_fill      = d_req.cls == CLS_FILL;
  assign is_preload   = d_req.cls == CLS_PRELOAD;
  assign is_maint     = d_req.cls == CLS_MAINT;
  assign is_release   = d_req.cls == CLS_RELEASE;
  assign is_scrub     = d_req.cls == CLS_SCRUB;
  assign rejected     = leave && !accept;
  assign match_any    = |match_first;
  assign d_set        = line_set(req.line, BANK_BITS, SET_BITS);
  assign hit_index    = d_way[WAY_IDX_W-1:0];
  assign victim_index = victim_way[WAY_IDX_W-1:0];
  assign usable       = mask & ~(row_valid & row_lock);
  assign way_in_build = 32'(d_way) < NUM_WAYS;

  always_comb begin
    set_has_miss = 1'b0;
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      if (mshr_visible[entry] && line_set(mshr_lines[entry], BANK_BITS, SET_BITS) == d_set) begin
        set_has_miss = 1'b1;
      end
    end
  end

  // history kept by the checker
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask_q;
  logic                               commit_in_flight_q;
  logic                               alloc_q;
  logic [LINE_ADDR_W-1:0]             alloc_line_q;
  logic                               evicted_q;
  logic [LINE_ADDR_W-1:0]             evicted_line_q;
  logic                               quota_reject_q;
  logic [PART_W-1:0]                  quota_part_q;
  logic                               corrected_q;
  logic [SET_W-1:0]                   corrected_set_q;
  logic [SET_SPAN-1:0]                written_q;

  assign mask_changed = mask_q != cfg_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q             <= cfg_mask;
      commit_in_flight_q <= 1'b0;
      alloc_q            <= 1'b0;
      evicted_q          <= 1'b0;
      quota_reject_q     <= 1'b0;
      corrected_q        <= 1'b0;
      written_q          <= '0;
    end else begin
      mask_q <= cfg_mask;
      if (mask_changed && mshr_visible != '0) commit_in_flight_q <= 1'b1;
      else if (mshr_visible == '0) commit_in_flight_q <= 1'b0;

      alloc_q      <= leave && is_port && mshr_alloc;
      alloc_line_q <= req.line;

      evicted_q      <= install && victim_dirty;
      evicted_line_q <= victim_line;

      quota_reject_q <= rejected && is_port && reason == RSN_QUOTA;
      quota_part_q   <= req.part;

      if (leave && corr_any) begin
        corrected_q     <= 1'b1;
        corrected_set_q <= d_set;
      end

      if (install) written_q[d_set] <= 1'b1;
    end
  end

  // port requests
  cp_read_hit :
  cover property (leave && is_read && accept && hit_any && !bad_any);
  cp_write_hit :
  cover property (leave && is_write && accept && hit_any && !bad_any && !partial_write);
  cp_write_hit_partial :
  cover property (leave && is_write && accept && hit_any && !bad_any && partial_write);
  cp_hit_other_way :
  cover property (leave && is_port && accept && hit_any && !bad_any && !mask[hit_index]);
  cp_miss_fill_read :
  cover property (leave && is_read && mshr_alloc && mshr_alloc_source == SRC_LINE_MEMORY);
  cp_miss_fill_write :
  cover property (leave && is_write && mshr_alloc && mshr_alloc_source == SRC_LINE_MEMORY);
  cp_write_miss_full :
  cover property (leave && is_write && mshr_alloc && mshr_alloc_source == SRC_LINE_NONE);
  cp_merge_read :
  cover property (leave && is_read && mshr_merge);
  cp_merge_write_partial :
  cover property (leave && is_write && mshr_merge && partial_write);
  cp_merge_write_full :
  cover property (leave && is_write && mshr_merge && !partial_write);
  cp_eb_forward_alloc :
  cover property (leave && mshr_alloc && mshr_alloc_source == SRC_LINE_FORWARD);
  cp_eb_partial_wait :
  cover property (leave && mshr_alloc && mshr_alloc_source == SRC_LINE_WAIT_EB);
  cp_exclusive_success :
  cover property (leave && is_write && accept && req.excl && xmon_hit && !bad_any);
  cp_exclusive_fail :
  cover property (leave && is_write && accept && req.excl && !xmon_hit && !bad_any);
  cc_exclusive_after_eviction :
  cover property (leave && is_write && accept && req.excl && xmon_hit && !hit_any && !bad_any);

  // rejects at D
  cp_mshr_full :
  cover property (rejected && is_port && reason == RSN_MSHR_FULL);
  cp_mshr_full_preload :
  cover property (rejected && is_preload && reason == RSN_MSHR_FULL);
  cp_quota_reject :
  cover property (rejected && is_port && reason == RSN_QUOTA);
  cp_quota_reject_preload :
  cover property (rejected && is_preload && reason == RSN_QUOTA);
  cp_merge_targets_full_read :
  cover property (rejected && is_read && reason == RSN_TARGETS_FULL);
  cp_merge_targets_full_write :
  cover property (rejected && is_write && reason == RSN_TARGETS_FULL);
  cp_line_busy_write_after_read :
  cover property (rejected && is_write && reason == RSN_LINE_BUSY && match_has_read);
  cp_line_busy_preload :
  cover property (rejected && is_preload && reason == RSN_LINE_BUSY);
  cp_line_busy_maint :
  cover property (rejected && is_maint && reason == RSN_LINE_BUSY);
  // the request meets a miss entry whose fill pass is already in the pipeline
  cp_line_busy_pass_in_flight :
  cover property (leave && is_port && |(match_first & mshr_in_flight));
  cp_eb_full_bypass_write :
  cover property (rejected && is_write && reason == RSN_EB_FULL && !eb_grant_valid);
  cp_eb_full_victim_register :
  cover property (rejected && reason == RSN_EB_FULL && eb_grant_valid && victim_busy);
  cp_eb_full_fill_victim :
  cover property (rejected && is_fill && reason == RSN_EB_FULL && !repl_bypass);
  cp_eb_full_fill_bypass :
  cover property (rejected && is_fill && reason == RSN_EB_FULL && repl_bypass);
  cp_eb_full_clean :
  cover property (rejected && is_maint && reason == RSN_EB_FULL);
  cp_eb_full_relocation :
  cover property (rejected && is_preload && reason == RSN_EB_FULL);
  cp_reject_correct_busy :
  cover property (rejected && is_scrub && reason == RSN_CORRECT_BUSY);

  // holds at D
  cp_hold_data_booked :
  cover property (d_valid && hold_book);
  cp_hold_set :
  cover property (d_valid && hold_set);
  cp_hold_response_space :
  cover property (d_valid && hold_rsp);
  cp_hold_fill_reselect :
  cover property (d_valid && respec);
  cp_hold_preload_decide :
  cover property (decide_hold);

  // fill passes
  cp_dirty_eviction :
  cover property (install && victim_dirty);
  cp_bypass_read :
  cover property (leave && is_fill && accept && repl_bypass && mask == '0 && !pass_has_write);
  cp_bypass_write :
  cover property (leave && is_write && accept && !hit_any && !match_any && mask == '0);
  cp_bypass_merged_write :
  cover property (leave && is_fill && accept && repl_bypass && pass_has_write);
  cp_bypass_locked_mask :
  cover property (leave && is_fill && accept && repl_bypass && mask != '0 && usable == '0);
  cp_preload_fill :
  cover property (leave && is_fill && accept && pass_preload && !repl_bypass && !pass_failed);
  cp_preload_fill_failed :
  cover property (leave && is_fill && pass_failed);
  cc_commit_fill_in_flight :
  cover property (install && commit_in_flight_q && row_valid[victim_index]
      && d_row[victim_index].owner != req.part);
  cp_mask_commit_traffic :
  cover property (mask_changed && d_valid);

  // engine requests against the line they find
  cp_engine_request :
  cover property (leave && accept && (is_preload || is_release || is_maint || is_scrub));
  cp_preload_miss :
  cover property (leave && is_preload && accept && mshr_alloc);
  cp_preload_lock_in_place :
  cover property (leave && is_preload && accept && eng_lock_hit);
  cp_preload_lock_dirty :
  cover property (leave && is_preload && accept && eng_lock_hit && eng_target_dirty);
  cp_preload_relock_own :
  cover property (leave && is_preload && accept && eng_lock_hit && eng_target_lock);
  cc_lock_other_way :
  cover property (decide_hold && eng_relocate);
  cp_preload_relocate_clean_victim :
  cover property (decide_hold && eng_relocate && !eng_alt_dirty);
  cp_preload_relocate_dirty_victim :
  cover property (decide_hold && eng_relocate && eng_alt_dirty);
  cp_preload_fail_locked_other :
  cover property (decide_hold && eng_locked_other);
  cc_all_ways_locked :
  cover property (decide_hold && hit_any && !eng_locked_other && !mask[hit_index]
      && mask != '0 && usable == '0);
  cp_release :
  cover property (leave && is_release && eng_released != '0);
  cp_release_nothing :
  cover property (leave && is_release && eng_released == '0);
  cc_release_vs_miss :
  cover property (leave && is_release && eng_released != '0 && set_has_miss);
  cp_scrub_valid :
  cover property (leave && is_scrub && way_in_build && row_valid[hit_index]);
  cp_scrub_invalid :
  cover property (leave && is_scrub && !(way_in_build && row_valid[hit_index]));

  // errors
  cp_tag_single :
  cover property (leave && corr_any);
  cp_tag_double :
  cover property (leave && bad_any);
  cp_tag_stuck :
  cover property (leave && corr_any && corrected_q && corrected_set_q == d_set);
  cp_data_single :
  cover property (data_err.valid && data_err.etype == ERR_DATA_CORR);
  cp_data_poison :
  cover property (data_err.valid && data_err.etype == ERR_DATA_UNCORR);
  cp_correction_pass :
  cover property (leave && d_req.cls == CLS_CORRECT);

  // counter events
  cp_counters_hit :
  cover property (perf.hit);
  cp_counters_miss :
  cover property (perf.miss);
  cp_counters_occupancy :
  cover property (perf.occ_inc && perf.occ_dec != '0);
  cp_counters_writeback :
  cover property (perf.writeback);

  // design review cases
  dr1_second_miss_next_cycle :
  cover property (alloc_q && leave && is_port && req.line == alloc_line_q);
  dr2_victim_read_next_cycle :
  cover property (evicted_q && leave && is_port && req.line == evicted_line_q);
  dr3_set_held :
  cover property (d_valid && hold_set);
  dr4_target_list_full :
  cover property (rejected && reason == RSN_TARGETS_FULL);
  dr5_quota_freed_after_reject :
  cover property (quota_reject_q && !mshr_part_full[quota_part_q]);
  dr6_fill_pass_tag_correction :
  cover property (leave && is_fill && corr_any);
  dr9_last_miss_entry :
  cover property (leave && is_port && mshr_alloc && $countones(mshr_idle) <= 1);
  dr10_victim_register_full :
  cover property (rejected && reason == RSN_EB_FULL && victim_busy);
  dr11_first_install_of_set :
  cover property (install && !written_q[d_set]);
  dr14_stuck_tag_again :
  cover property (leave && corr_any && corrected_q && corrected_set_q == d_set);
  dr16_preload_meets_miss :
  cover property (rejected && is_preload && reason == RSN_LINE_BUSY);

endmodule
