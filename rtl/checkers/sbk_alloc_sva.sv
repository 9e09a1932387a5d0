module sbk_alloc_sva
  import sbk_pkg::*;
  import sbk_alloc_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                epoch_end,
    input logic                                auto_alloc,
    input logic [UMON_SLOTS-1:0]               bind_enable,
    input logic [UMON_SLOTS-1:0][  PART_W-1:0] bind_part,
    input logic [  MAX_WAYS-1:0]               pool,
    input logic [  MAX_WAYS-1:0]               pin,
    input logic [ MAX_PARTS-1:0][     WAY_W:0] min_ways,
    input logic [ MAX_PARTS-1:0]               part_auto,
    input logic [ MAX_PARTS-1:0][MAX_WAYS-1:0] active,

    input logic                               alloc_commit,
    input logic [MAX_PARTS-1:0]               alloc_part_sel,
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] alloc_mask,
    input logic                               alloc_busy,
    input logic                               alloc_err,
    input logic                               epoch_irq,

    // engine internals
    input logic [UMON_SLOTS-1:0]              member,
    input logic [UMON_SLOTS-1:0][COUNT_W-1:0] way_count,
    input logic                               granting,
    input logic                               winner_valid,
    input logic [  EXTENT_W-1:0]              winner_extent,
    input logic [   COUNT_W-1:0]              remaining
);

  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));

  // Longest run: setup, then one round per way with R running down from NUM_WAYS, the last of
  // them handing its way out alone, then keep and fill at two cycles a slot, and commit.
  localparam int unsigned PREP_CYCLES = 3;
  localparam int unsigned ROUND_CYCLES = RANK_CYCLES + 3;
  localparam int unsigned ASSIGN_CYCLES = 4 * UMON_SLOTS + 2;
  localparam int unsigned BUSY_LIMIT = PREP_CYCLES + NUM_WAYS * (NUM_WAYS + 1) / 2 +
      NUM_WAYS * ROUND_CYCLES + 1 + ASSIGN_CYCLES;
  localparam int unsigned BUSY_COUNT_W = $clog2(BUSY_LIMIT + 2);

  typedef logic [MAX_WAYS-1:0] way_vec_t;

  function automatic int way_total(input way_vec_t ways);
    int total;
    total = 0;
    for (int w = 0; w < MAX_WAYS; w++) total += int'(ways[w]);
    return total;
  endfunction

  // inputs as they stood at the last epoch end, taken here apart from the engine's own copy
  logic                                      snap_auto_q;
  logic     [  UMON_SLOTS-1:0]               snap_enable_q;
  logic     [  UMON_SLOTS-1:0][  PART_W-1:0] snap_part_q;
  way_vec_t                                  snap_pool_q;
  way_vec_t                                  snap_pin_q;
  logic     [   MAX_PARTS-1:0][     WAY_W:0] snap_min_q;
  logic     [   MAX_PARTS-1:0]               snap_part_auto_q;
  logic     [   MAX_PARTS-1:0][MAX_WAYS-1:0] snap_active_q;

  logic     [  UMON_SLOTS-1:0]               taking_part;
  logic     [  UMON_SLOTS-1:0]               taking_part_now;
  logic     [   MAX_PARTS-1:0]               expected_sel;
  way_vec_t                                  pool_ways;
  way_vec_t                                  held;
  logic     [  UMON_SLOTS-1:0][MAX_WAYS-1:0] pinned;
  way_vec_t                                  pool_left;
  int                                        ways_left;
  int                                        start_total;
  logic                                      minima_exceed;

  logic     [    MAX_WAYS-1:0][    PART_W:0] holders;
  int                                        committed_total;
  logic                                      holders_one;
  logic                                      removed_free;
  logic                                      outside_kept;
  logic                                      pins_kept;
  logic                                      starts_kept;
  logic                                      counts_match;
  int                                        member_total;

  logic                                      pending_q;
  logic                                      committed_q;
  logic     [BUSY_COUNT_W-1:0]               busy_count_q;

  function automatic logic [UMON_SLOTS-1:0] participants(
      input logic [UMON_SLOTS-1:0] enable, input logic [UMON_SLOTS-1:0][PART_W-1:0] part,
      input logic [MAX_PARTS-1:0] part_auto_bits);
    logic [UMON_SLOTS-1:0] result;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      result[s] = enable[s] && int'(part[s]) < NUM_PARTITIONS && part_auto_bits[part[s]];
      for (int lower = 0; lower < s; lower++) begin
        if (enable[lower] && part[lower] == part[s]) result[s] = 1'b0;
      end
    end
    return result;
  endfunction

  assign taking_part_now = participants(bind_enable, bind_part, part_auto);

  always_ff @(posedge clk) begin
    if (epoch_end && !alloc_busy) begin
      snap_auto_q      <= auto_alloc;
      snap_enable_q    <= bind_enable;
      snap_part_q      <= bind_part;
      snap_pool_q      <= pool & WAY_MASK;
      snap_pin_q       <= pin & pool & WAY_MASK;
      snap_min_q       <= min_ways;
      snap_part_auto_q <= part_auto;
      snap_active_q    <= active;
    end
  end

  // expected starting state of the run
  always_comb begin
    taking_part  = participants(snap_enable_q, snap_part_q, snap_part_auto_q);
    expected_sel = '0;
    pool_ways    = snap_pool_q;
    held         = '0;
    start_total  = 0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      if (taking_part[s]) begin
        expected_sel[snap_part_q[s]] = 1'b1;
        pinned[s] = snap_active_q[snap_part_q[s]] & pool_ways & snap_pin_q & ~held;
        held = held | (snap_active_q[snap_part_q[s]] & pool_ways);
        if (int'(snap_min_q[snap_part_q[s]]) > way_total(pinned[s])) begin
          start_total += int'(snap_min_q[snap_part_q[s]]);
        end else begin
          start_total += way_total(pinned[s]);
        end
      end else begin
        pinned[s] = '0;
      end
    end
    pool_left     = pool_ways & ~(snap_pin_q & ~held);
    ways_left     = way_total(pool_left);
    minima_exceed = start_total > ways_left;
  end

  // the committed masks against the snapshot
  always_comb begin
    holders         = '0;
    committed_total = 0;
    outside_kept    = 1'b1;
    pins_kept       = 1'b1;
    starts_kept     = 1'b1;
    counts_match    = 1'b1;
    member_total    = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      if (alloc_part_sel[p]) begin
        committed_total += way_total(alloc_mask[p] & pool_ways);
        if (((alloc_mask[p] ^ snap_active_q[p]) & ~pool_ways & WAY_MASK) != '0) begin
          outside_kept = 1'b0;
        end
        for (int w = 0; w < MAX_WAYS; w++) begin
          holders[w] += (PART_W + 1)'(alloc_mask[p][w] & pool_ways[w]);
        end
      end
    end
    for (int s = 0; s < UMON_SLOTS; s++) begin
      if (taking_part[s]) begin
        if ((alloc_mask[snap_part_q[s]] & pinned[s]) != pinned[s]) pins_kept = 1'b0;
        if (way_total(
                alloc_mask[snap_part_q[s]] & pool_ways
            ) < int'(snap_min_q[snap_part_q[s]])) begin
          starts_kept = 1'b0;
        end
        if (way_total(alloc_mask[snap_part_q[s]] & pool_ways) != int'(way_count[s])) begin
          counts_match = 1'b0;
        end
      end
      if (member[s]) member_total += int'(way_count[s]);
    end
    holders_one  = 1'b1;
    removed_free = 1'b1;
    for (int w = 0; w < MAX_WAYS; w++) begin
      if (pool_left[w] && holders[w] != (PART_W + 1)'(1)) holders_one = 1'b0;
      if (pool_ways[w] && !pool_left[w] && holders[w] != '0) removed_free = 1'b0;
    end
  end

  // epoch ends waiting for their interrupt, and the length of a run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      committed_q  <= 1'b0;
      busy_count_q <= '0;
    end else begin
      if (epoch_end) begin
        pending_q <= 1'b1;
      end else if (epoch_irq) begin
        pending_q <= 1'b0;
      end
      if (epoch_end) begin
        committed_q <= 1'b0;
      end else if (alloc_commit) begin
        committed_q <= 1'b1;
      end
      if (!alloc_busy) begin
        busy_count_q <= '0;
      end else if (busy_count_q <= BUSY_COUNT_W'(BUSY_LIMIT)) begin
        busy_count_q <= busy_count_q + BUSY_COUNT_W'(1);
      end
    end
  end

  // epochs are far longer than a run
  a_no_epoch_end_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_end |-> !alloc_busy && !pending_q);

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_count_q <= BUSY_COUNT_W'(BUSY_LIMIT));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {alloc_busy, alloc_err, epoch_irq, alloc_commit}
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !alloc_busy && !alloc_err && !epoch_irq && !alloc_commit);

  // run start and end
  a_run_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_end && auto_alloc && |taking_part_now |=> alloc_busy);

  a_skip_answers_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_end && !(auto_alloc && |taking_part_now) |=> epoch_irq && !alloc_busy);

  a_busy_only_after_epoch_end :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(alloc_busy) |-> $past(epoch_end));

  a_irq_answers_epoch_end :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_irq |-> pending_q);

  a_irq_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_irq |=> !epoch_irq);

  // A reset of one cycle ends a run with rst_n high again at the next sample, so the edges below
  // are taken only when the cycle before was out of reset.
  a_run_end_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(
      alloc_busy
  ) |-> epoch_irq || $past(
      epoch_irq
  ));

  a_run_ends_with_commit_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(
      alloc_busy
  ) |-> committed_q != minima_exceed);

  // ALLOC_ERR rises when a run gives up and falls after a commit
  a_err_only_when_minima_exceed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      alloc_err
  ) |-> $fell(
      alloc_busy
  ) && minima_exceed);

  a_give_up_sets_err :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(
      alloc_busy
  ) && minima_exceed |-> alloc_err);

  a_err_falls_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $fell(alloc_err) |-> $past(alloc_commit));

  a_commit_clears_err :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |=> !alloc_err);

  // the commit
  a_commit_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |=> !alloc_commit);

  a_commit_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_commit |-> alloc_busy && snap_auto_q && !minima_exceed && !committed_q);

  a_commit_irq :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> epoch_irq);

  a_commit_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> !$isunknown(
      alloc_part_sel
  ) && !$isunknown(
      alloc_mask
  ));

  a_commit_participants_only :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> alloc_part_sel == expected_sel);

  a_pool_way_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> holders_one);

  a_removed_pin_owned_by_none :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> removed_free);

  a_counts_sum_to_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_commit |-> committed_total == ways_left && member_total == ways_left);

  a_counts_match_masks :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> counts_match);

  a_outside_pool_kept :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> outside_kept);

  a_pins_kept :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> pins_kept);

  a_minimum_kept :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_commit |-> starts_kept);

  a_members_from_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_busy |-> member == taking_part);

  // a round's winner exists and fits the ways left
  a_winner_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      granting |-> winner_valid && winner_extent != '0 && COUNT_W'(winner_extent) <= remaining);

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_commit);
  c_give_up :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(alloc_err));
  c_pin_removed :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_commit && pool_left != pool_ways);
  c_wide_extent :
  cover property (@(posedge clk) disable iff (!rst_n) granting && winner_extent > EXTENT_W'(1));

endmodule
