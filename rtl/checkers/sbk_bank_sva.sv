module sbk_bank_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // arbiter into A
    input logic             req_valid,
    input logic             req_ready,
    input logic [SRC_W-1:0] req_src,
    input op_e              req_op,
    input logic             init_done,

    // stage D
    input logic                                          d_valid,
    input stage_req_t                                    d_req,
    input tag_entry_t [      NUM_WAYS-1:0]               d_row,
    input logic       [      NUM_WAYS-1:0][  RANK_W-1:0] d_ranks,
    input logic       [      NUM_WAYS-1:0]               d_hit,
    input logic       [      NUM_WAYS-1:0]               d_bad,
    input logic       [MSHRS_PER_BANK-1:0]               d_match,
    input logic       [MSHRS_PER_BANK-1:0]               mshr_visible,
    input logic                                          hold_d,
    input logic                                          xmon_hold,
    input logic                                          hold_c,
    input logic                                          dres_valid,
    input logic                                          dres_accept,
    input reason_e                                       dres_reason,
    input logic       [     MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,

    // decisions at D
    input logic                                  tag_write,
    input logic       [NUM_WAYS-1:0]             tag_write_ways,
    input tag_entry_t [NUM_WAYS-1:0]             tag_write_row,
    input logic       [   WAY_W-1:0]             d_way,
    input logic       [NUM_WAYS-1:0]             d_way_mask,
    input logic                                  respec,
    input logic                                  respec_sel,
    input logic       [NUM_WAYS-1:0]             release_ways,
    input logic                                  pass_failed,
    input logic                                  mshr_merge,
    input logic                                  mshr_alloc,
    input logic                                  lru_write,
    input logic       [NUM_WAYS-1:0][RANK_W-1:0] lru_write_ranks,
    input logic                                  mshr_pass,
    input logic                                  mshr_pass_bypass,
    input logic                                  data_valid,
    input data_op_e                              data_op,
    input logic       [   WAY_W-1:0]             data_way,
    input logic                                  data_victim,
    input logic                                  book_now,
    input logic                                  book_next,

    // outputs and their handshakes
    input logic         rsp_valid,
    input logic         rsp_ready,
    input sbk_rsp_t     rsp_line,
    input logic         pipe_rsp_push,
    input logic         pipe_rsp_space,
    input logic         eb_data_valid,
    input logic         eb_data_ready,
    input sbk_eb_data_t eb_data,
    input logic         eb_alloc,
    input logic         eb_grant_valid,
    input logic         victim_reserve,
    input logic         victim_busy,
    input logic         fill_valid,
    input logic         fill_issue,
    input logic         correct_valid,
    input logic         correct_issue,
    input logic         err_lost,
    input sbk_eng_rsp_t eng
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic is_permutation(input logic [NUM_WAYS-1:0][RANK_W-1:0] ranks);
    logic [NUM_WAYS-1:0] seen;
    seen = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (32'(ranks[way]) < NUM_WAYS) seen[ranks[way]] = 1'b1;
    end
    return &seen;
  endfunction

  function automatic logic released_oldest(input logic [NUM_WAYS-1:0][RANK_W-1:0] ranks,
                                           input logic [NUM_WAYS-1:0] released);
    logic ok;
    ok = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (released[way] && 32'(ranks[way]) < NUM_WAYS - $countones(released)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic [NUM_WAYS-1:0] tag_write_row_locked(
      input tag_entry_t [NUM_WAYS-1:0] row);
    logic [NUM_WAYS-1:0] locked;
    for (int way = 0; way < NUM_WAYS; way++) begin
      locked[way] = row[way].valid && row[way].lock;
    end
    return locked;
  endfunction

  function automatic logic one_copy(input tag_entry_t [NUM_WAYS-1:0] row,
                                    input logic [NUM_WAYS-1:0] bad);
    logic ok;
    ok = 1'b1;
    for (int first = 0; first < NUM_WAYS; first++) begin
      for (int second = first + 1; second < NUM_WAYS; second++) begin
        if (row[first].valid && row[second].valid && !bad[first] && !bad[second]
            && row[first].tag == row[second].tag) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  logic                d_leave;
  logic [NUM_WAYS-1:0] d_mask;
  logic [NUM_WAYS-1:0] d_valid_ways;
  logic [NUM_WAYS-1:0] d_locked_ways;
  logic                fill_install;
  logic                write_at_m;
  logic                expected_bypass;
  logic [   WAY_W-1:0] expected_victim;

  assign d_leave      = d_valid && !hold_d;
  assign d_mask       = cfg_mask[d_req.req.part][NUM_WAYS-1:0];
  assign fill_install = data_valid && data_op == DOP_FILL;
  assign write_at_m   = fill_install || (data_valid && data_op == DOP_WRITE);

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      d_valid_ways[way]  = d_row[way].valid && !d_bad[way];
      d_locked_ways[way] = d_valid_ways[way] && d_row[way].lock;
    end
  end

  // victim that the D row gives, against the way chosen ahead of D
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_WAYS-1:0][RANK_W-1:0] unused_ranks;
  logic [NUM_WAYS-1:0][RANK_W-1:0] unused_demoted;
  logic [NUM_WAYS-1:0][RANK_W-1:0] unused_released;
  /* verilator lint_on UNUSEDSIGNAL */

  sbk_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_expected (
      .valid         (d_valid_ways),
      .lock          (d_locked_ways),
      .ranks         (d_ranks),
      .mask          (d_mask),
      .bypass        (expected_bypass),
      .victim_way    (expected_victim),
      .touch_way     ('0),
      .touched_ranks (unused_ranks),
      .demoted_ranks (unused_demoted),
      .release_ways  ('0),
      .released_ranks(unused_released)
  );

  // arbiter handshake
  no_request_before_sweep :
  assert property (!init_done |-> !req_ready)
  else $error("sbk_bank: ready before the reset sweep ended");

  known_request :
  assert property (req_valid && req_ready |-> decode_class(req_src, req_op) != CLS_INVALID)
  else $error("sbk_bank: source %0d sent opcode %0d", req_src, req_op);

  tag_write_bubble :
  assert property (tag_write |=> !req_ready)
  else $error("sbk_bank: request taken while the tag RAM is written");

  hold_blocks_arbiter :
  assert property (hold_c |-> !req_ready)
  else $error("sbk_bank: request taken while the pipeline holds");

  // stage D
  respec_select_copy :
  assert property (respec_sel == (respec && d_valid))
  else $error("sbk_bank: victim search select differs from the D respecification");

  held_request_stays :
  assert property (d_valid && hold_d |=> d_valid && $stable(d_req))
  else $error("sbk_bank: request changed while D held");

  // The monitor is told of the hold without the mask change, which only a fill or a preload waits
  // for, and neither reads the monitor's answer.
  monitor_hold_follows :
  assert property (d_valid && !(d_req.cls inside {CLS_FILL, CLS_PRELOAD}) |-> xmon_hold == hold_d)
  else $error("sbk_bank: monitor hold differs from the D hold for a request that reads its answer");

  monitor_hold_within :
  assert property (xmon_hold |-> hold_d)
  else $error("sbk_bank: monitor told of a hold that D does not make");

  outcome_when_leaving :
  assert property (dres_valid == d_leave)
  else $error("sbk_bank: outcome without a request leaving D");

  correction_accepted :
  assert property (dres_valid && d_req.src == SRC_CORRECT |-> dres_accept)
  else $error("sbk_bank: correction pass rejected");

  reject_has_reason :
  assert property (dres_valid && !dres_accept |-> dres_reason != RSN_NONE)
  else $error("sbk_bank: reject without a reason");

  one_copy_per_line :
  assert property (d_valid |-> one_copy(d_row, d_bad))
  else $error("sbk_bank: a line sits in two ways of set %0h", d_req.req.line);

  one_hit_way :
  assert property (d_valid |-> $onehot0(d_hit))
  else $error("sbk_bank: more than one way hits");

  hit_or_miss_entry :
  assert property (d_valid && |d_hit |-> !(|(d_match & mshr_visible)))
  else $error("sbk_bank: line both installed and held by a miss entry");

  lru_permutation :
  assert property (d_valid |-> is_permutation(d_ranks))
  else $error("sbk_bank: LRU ranks at D are not a permutation");

  lru_write_permutation :
  assert property (lru_write |-> is_permutation(lru_write_ranks))
  else $error("sbk_bank: LRU write is not a permutation");

  fill_pass_misses :
  assert property (d_leave && d_req.cls == CLS_FILL |-> !(|d_hit))
  else $error("sbk_bank: fill pass found its line installed");

  // replacement
  victim_in_mask :
  assert property (fill_install |-> d_mask[data_way])
  else $error("sbk_bank: victim way %0d outside the mask", data_way);

  victim_not_locked :
  assert property (fill_install |-> !d_locked_ways[data_way])
  else $error("sbk_bank: victim way %0d holds a locked line", data_way);

  bypass_only_without_victim :
  assert property (mshr_pass && mshr_pass_bypass |-> (d_mask & ~(d_locked_ways)) == '0)
  else $error("sbk_bank: fill bypassed although the mask has an unlocked way");

  dirty_victim_written_back :
  assert property (fill_install && d_valid_ways[data_way] && d_row[data_way].dirty
                   |-> data_victim && eb_alloc)
  else $error("sbk_bank: dirty victim dropped");

  // engine operations
  logic move;
  logic release_pass;

  assign move         = data_valid && data_op == DOP_MOVE;
  assign release_pass = d_leave && d_req.cls == CLS_RELEASE && dres_accept;

  one_copy_written :
  assert property (tag_write |-> one_copy(tag_write_row, '0))
  else $error("sbk_bank: tag write leaves a line in two ways of set %0h", d_req.req.line);

  move_drops_old_way :
  assert property (move |-> tag_write && tag_write_ways[d_way] && !tag_write_row[d_way].valid
                   && tag_write_ways[data_way] && tag_write_row[data_way].valid
                   && tag_write_row[data_way].lock)
  else $error("sbk_bank: relocation from way %0d to way %0d is not one row write", d_way, data_way);

  move_into_mask :
  assert property (move |-> d_way_mask[data_way] && !d_way_mask[d_way])
  else
    $error("sbk_bank: relocation from way %0d into way %0d, mask %h", d_way, data_way, d_way_mask);

  move_into_unlocked :
  assert property (move |-> !d_locked_ways[data_way] && d_hit[d_way])
  else $error("sbk_bank: relocation into locked way %0d or from a way that misses", data_way);

  release_ranks_permutation :
  assert property (release_pass |-> lru_write == |release_ways && (!lru_write || is_permutation(
      lru_write_ranks
  )))
  else $error("sbk_bank: release ranks are not a permutation");

  release_to_oldest :
  assert property (release_pass && |release_ways |-> released_oldest(lru_write_ranks, release_ways))
  else $error("sbk_bank: released ways do not hold the oldest ranks");

  release_only_locked :
  assert property (release_pass |-> (release_ways & ~d_locked_ways) == '0)
  else $error("sbk_bank: release of a way that holds no locked line");

  engine_never_merges :
  assert property (d_leave && d_req.cls inside {CLS_PRELOAD, CLS_RELEASE, CLS_MAINT, CLS_SCRUB}
                   |-> !mshr_merge && (!mshr_alloc || d_req.cls == CLS_PRELOAD))
  else $error("sbk_bank: engine request merged into or allocated a miss entry");

  locked_line_kept :
  assert property (tag_write && !(d_req.cls inside {CLS_MAINT, CLS_PRELOAD, CLS_RELEASE})
                   |-> (d_locked_ways & tag_write_ways & ~tag_write_row_locked(
      tag_write_row
  )) == '0)
  else $error("sbk_bank: a locked line lost its lock outside maintenance, preload and release");

  engine_result_known :
  assert property (!$isunknown(eng.valid) && (!eng.valid || !$isunknown(eng)))
  else $error("sbk_bank: engine result unknown");

  pending_only_for_preload :
  assert property (eng.valid && eng.pending |-> eng.engine == ENG_LOCK && !eng.fail)
  else $error("sbk_bank: pending result for engine %0d", eng.engine);

  // data RAM, one access per cycle
  data_ram_now_free :
  assert property (data_valid && (data_op inside {DOP_READ, DOP_WRITE, DOP_RMW, DOP_CORRECT,
                                                  DOP_CLEAN, DOP_SCRUB, DOP_MOVE}
                   || (data_op == DOP_FILL && data_victim)) |-> !book_now)
  else $error("sbk_bank: data RAM booked twice");

  data_ram_next_free :
  assert property (write_at_m |-> !book_next)
  else $error("sbk_bank: write at M collides with a rewrite");

  hit_way_used :
  assert property (data_valid && data_op inside {DOP_READ, DOP_WRITE, DOP_RMW} |-> d_hit[data_way])
  else $error("sbk_bank: data RAM way %0d is not the hit way", data_way);

  victim_as_chosen_at_d :
  assert property (fill_install |-> data_way == expected_victim)
  else $error("sbk_bank: victim way %0d, the D row gives %0d", data_way, expected_victim);

  bypass_as_chosen_at_d :
  assert property (mshr_pass && !pass_failed |-> mshr_pass_bypass == expected_bypass)
  else $error("sbk_bank: fill bypass differs from the choice on the D row");

  // eviction buffer and victim register
  alloc_has_grant :
  assert property (eb_alloc |-> eb_grant_valid)
  else $error("sbk_bank: eviction buffer entry used without a grant");

  victim_register_free :
  assert property (victim_reserve |-> !victim_busy)
  else $error("sbk_bank: victim register reserved twice");

  victim_data_held :
  assert property (eb_data_valid && !eb_data_ready |=> eb_data_valid && $stable(eb_data))
  else $error("sbk_bank: victim register changed before it was taken");

  // responses
  response_held :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_line))
  else $error("sbk_bank: response changed before it was taken");

  response_space_reserved :
  assert property (pipe_rsp_push |-> pipe_rsp_space)
  else $error("sbk_bank: response FIFO overflow");

  no_lost_error_event :
  assert property (!err_lost)
  else $error("sbk_bank: an error event was dropped");

  // own requesters
  fill_issue_when_valid :
  assert property (fill_issue |-> fill_valid)
  else $error("sbk_bank: fill pass issued while not offered");

  correct_issue_when_valid :
  assert property (correct_issue |-> correct_valid)
  else $error("sbk_bank: correction pass issued while not offered");

  // coverage
  tag_write_seen :
  cover property (tag_write);

  hold_seen :
  cover property (d_valid && hold_d);

  bypass_seen :
  cover property (mshr_pass && mshr_pass_bypass);

  move_seen :
  cover property (move);

  release_seen :
  cover property (release_pass && |release_ways);

  reject_seen :
  cover property (dres_valid && !dres_accept);

endmodule
