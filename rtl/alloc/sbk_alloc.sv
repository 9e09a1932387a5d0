module sbk_alloc
  import sbk_pkg::*;
  import sbk_alloc_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    sbk_umon_if.alloc umon,
    sbk_mask_if.alloc mask
);

  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));
  localparam int unsigned STEP_W = EXTENT_W;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_PIN    = 4'd1,
    ST_COUNT  = 4'd2,
    ST_CHECK  = 4'd3,
    ST_SCAN   = 4'd4,
    ST_RANK   = 4'd5,
    ST_GRANT  = 4'd6,
    ST_SPREAD = 4'd7,
    ST_KEEP   = 4'd8,
    ST_FILL   = 4'd9,
    ST_FINISH = 4'd10,
    ST_COMMIT = 4'd11
  } state_e;

  typedef logic [MAX_WAYS-1:0] way_vec_t;
  typedef logic [UMON_SLOTS-1:0] slot_vec_t;
  typedef logic [UMON_SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t way_total(input way_vec_t ways);
    count_t total;
    total = '0;
    for (int w = 0; w < MAX_WAYS; w++) begin
      total = total + COUNT_W'(ways[w]);
    end
    return total;
  endfunction

  // the lowest need ways of avail: a way is taken when fewer than need ways of avail lie below it
  function automatic way_vec_t lowest_ways(input way_vec_t avail, input count_t need);
    way_vec_t take;
    for (int w = 0; w < MAX_WAYS; w++) begin
      take[w] = avail[w] && way_total(avail & ((way_vec_t'(1) << w) - way_vec_t'(1))) < need;
    end
    return take;
  endfunction

  function automatic slot_t first_member(input slot_vec_t members);
    slot_t slot;
    slot = '0;
    for (int s = UMON_SLOTS - 1; s >= 0; s--) begin
      if (members[s]) slot = slot_t'(s);
    end
    return slot;
  endfunction

  // the member after current in slot order, wrapping to the first
  function automatic slot_t next_member(input slot_vec_t members, input slot_t current);
    slot_t slot;
    logic  found;
    slot  = first_member(members);
    found = 1'b0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      if (!found && s > int'(current) && members[s]) begin
        slot  = slot_t'(s);
        found = 1'b1;
      end
    end
    return slot;
  endfunction

  state_e                                                              state_q;
  logic            [    STEP_W-1:0]                                    step_q;
  logic                                                                phase_q;
  slot_t                                                               slot;
  logic                                                                busy_q;
  logic                                                                err_q;
  logic                                                                irq_q;

  slot_vec_t                                                           participant;
  logic                                                                capture;
  logic                                                                start;

  logic            [UMON_SLOTS-1:0][UTIL_COUNTERS-1:0][UMON_CNT_W-1:0] counters_q;
  slot_vec_t                                                           member_q;
  logic            [UMON_SLOTS-1:0][       PART_W-1:0]                 part_q;
  logic            [UMON_SLOTS-1:0][     MAX_WAYS-1:0]                 old_mask_q;
  logic            [UMON_SLOTS-1:0][      COUNT_W-1:0]                 min_ways_q;
  way_vec_t                                                            pool_q;
  way_vec_t                                                            pin_q;

  logic            [UMON_SLOTS-1:0][     MAX_WAYS-1:0]                 current;
  logic            [UMON_SLOTS-1:0][     MAX_WAYS-1:0]                 first_holder;
  way_vec_t                                                            held;

  logic            [UMON_SLOTS-1:0][     MAX_WAYS-1:0]                 assigned_q;
  way_vec_t                                                            claimed_q;
  way_vec_t                                                            left_q;
  logic            [UMON_SLOTS-1:0][      COUNT_W-1:0]                 count_q;
  count_t                                                              ways_left_q;
  logic            [   TOTAL_W-1:0]                                    total;
  count_t                                                              remaining_q;

  logic            [UMON_SLOTS-1:0][        SUM_W-1:0]                 best_sum;
  logic            [UMON_SLOTS-1:0][     EXTENT_W-1:0]                 best_extent;
  sbk_alloc_best_t [UMON_SLOTS-1:0]                                    candidates;
  sbk_alloc_best_t                                                     winner;
  slot_t                                                               spread_slot_q;

  way_vec_t                                                            avail;
  logic            [UMON_SLOTS-1:0][      COUNT_W-1:0]                 slot_need;
  way_vec_t                                                            avail_q;
  count_t                                                              need_q;
  way_vec_t                                                            take;

  logic                                                                commit_q;
  logic            [ MAX_PARTS-1:0]                                    part_sel_q;
  logic            [ MAX_PARTS-1:0][     MAX_WAYS-1:0]                 mask_q;

  assign slot = step_q[UMON_SLOT_W-1:0];

  // participants: lowest enabled slot of each automatic partition
  always_comb begin
    for (int s = 0; s < UMON_SLOTS; s++) begin
      participant[s] = umon.bind_enable[s] && int'(umon.bind_part[s]) < NUM_PARTITIONS &&
          umon.part_auto[umon.bind_part[s]];
      for (int lower = 0; lower < s; lower++) begin
        if (umon.bind_enable[lower] && umon.bind_part[lower] == umon.bind_part[s]) begin
          participant[s] = 1'b0;
        end
      end
    end
  end

  // The snapshot is taken at every epoch end while idle, so that its wide load enable does not
  // wait for the participant logic.
  assign capture = state_q == ST_IDLE && umon.epoch_end;
  assign start   = capture && umon.auto_alloc && |participant;

  // snapshot
  always_ff @(posedge clk) begin
    if (capture) begin
      for (int s = 0; s < UMON_SLOTS; s++) begin
        counters_q[s] <= umon.count[s][UTIL_COUNTERS-1:0];
        old_mask_q[s] <= mask.active[umon.bind_part[s]] & WAY_MASK;
        min_ways_q[s] <= umon.min_ways[umon.bind_part[s]];
      end
      part_q <= umon.bind_part;
      pool_q <= umon.pool & WAY_MASK;
      pin_q  <= umon.pin & umon.pool & WAY_MASK;
    end
  end

  // pinned ways go to the first member holding them, and a pinned way nobody holds leaves the pool
  always_comb begin
    held = '0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      current[s]      = member_q[s] ? old_mask_q[s] & pool_q : '0;
      first_holder[s] = current[s] & ~held;
      held            = held | current[s];
    end
  end

  always_comb begin
    total = '0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      total = total + TOTAL_W'(count_q[s]);
    end
  end

  // keep and fill, one slot in two cycles
  // The first cycle picks the slot's free ways and need, and the second takes the lowest of them.
  // Every slot's need is formed before the slot is picked.
  always_comb begin
    for (int s = 0; s < UMON_SLOTS; s++) begin
      slot_need[s] = count_q[s] - way_total(assigned_q[s]);
    end
  end

  always_comb begin
    if (state_q == ST_KEEP) begin
      avail = old_mask_q[slot] & pool_q & ~claimed_q;
    end else begin
      avail = left_q & ~claimed_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!phase_q) begin
      avail_q <= avail;
      need_q  <= slot_need[slot];
    end
  end

  assign take = lowest_ways(avail_q, need_q);

  always_ff @(posedge clk) begin
    case (state_q)
      ST_PIN: begin
        for (int s = 0; s < UMON_SLOTS; s++) begin
          assigned_q[s] <= first_holder[s] & pin_q;
        end
        claimed_q <= pin_q & held;
        left_q    <= pool_q & ~(pin_q & ~held);
      end
      ST_COUNT: begin
        for (int s = 0; s < UMON_SLOTS; s++) begin
          if (!member_q[s]) begin
            count_q[s] <= '0;
          end else if (min_ways_q[s] > way_total(assigned_q[s])) begin
            count_q[s] <= min_ways_q[s];
          end else begin
            count_q[s] <= way_total(assigned_q[s]);
          end
        end
        ways_left_q <= way_total(left_q);
      end
      ST_GRANT: begin
        if (winner.valid && winner.sum != '0) begin
          count_q[winner.slot] <= count_q[winner.slot] + COUNT_W'(winner.extent);
        end
      end
      ST_SPREAD: begin
        count_q[spread_slot_q] <= count_q[spread_slot_q] + COUNT_W'(1);
      end
      ST_KEEP, ST_FILL: begin
        if (phase_q) begin
          assigned_q[slot] <= assigned_q[slot] | take;
          claimed_q        <= claimed_q | take;
        end
      end
      default: begin
      end
    endcase
  end

  // way count search
  for (genvar s = 0; s < UMON_SLOTS; s++) begin : g_slot
    sbk_alloc_search u_search (
        .clk             (clk),
        .counters        (counters_q[s]),
        .base            (count_q[s]),
        .accumulate      (state_q == ST_SCAN),
        .accumulate_first(state_q == ST_SCAN && step_q == '0),
        .compare         (state_q == ST_SCAN && step_q >= STEP_W'(2)),
        .compare_first   (state_q == ST_SCAN && step_q == STEP_W'(2)),
        .extent          (step_q - STEP_W'(1)),
        .extent_next     (step_q),
        .best_sum        (best_sum[s]),
        .best_extent     (best_extent[s])
    );

    assign candidates[s].valid  = member_q[s];
    assign candidates[s].slot   = slot_t'(s);
    assign candidates[s].sum    = best_sum[s];
    assign candidates[s].extent = best_extent[s];
  end

  sbk_alloc_rank u_rank (
      .clk       (clk),
      .candidates(candidates),
      .winner    (winner)
  );

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      step_q        <= '0;
      phase_q       <= 1'b0;
      busy_q        <= 1'b0;
      err_q         <= 1'b0;
      irq_q         <= 1'b0;
      member_q      <= '0;
      remaining_q   <= '0;
      spread_slot_q <= '0;
      commit_q      <= 1'b0;
      part_sel_q    <= '0;
    end else begin
      irq_q    <= 1'b0;
      commit_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            member_q <= participant;
            busy_q   <= 1'b1;
            state_q  <= ST_PIN;
          end else if (umon.epoch_end) begin
            irq_q <= 1'b1;
          end
        end
        ST_PIN: begin
          state_q <= ST_COUNT;
        end
        ST_COUNT: begin
          state_q <= ST_CHECK;
        end
        ST_CHECK: begin
          step_q <= '0;
          if (total > TOTAL_W'(ways_left_q)) begin
            err_q   <= 1'b1;
            irq_q   <= 1'b1;
            busy_q  <= 1'b0;
            state_q <= ST_IDLE;
          end else begin
            remaining_q <= ways_left_q - COUNT_W'(total);
            state_q     <= (TOTAL_W'(ways_left_q) == total) ? ST_KEEP : ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (step_q == STEP_W'(remaining_q) + STEP_W'(1)) begin
            step_q  <= '0;
            state_q <= ST_RANK;
          end else begin
            step_q <= step_q + STEP_W'(1);
          end
        end
        ST_RANK: begin
          if (step_q == STEP_W'(RANK_CYCLES - 1)) begin
            step_q  <= '0;
            state_q <= ST_GRANT;
          end else begin
            step_q <= step_q + STEP_W'(1);
          end
        end
        ST_GRANT: begin
          if (!winner.valid || winner.sum == '0) begin
            spread_slot_q <= first_member(member_q);
            state_q       <= ST_SPREAD;
          end else begin
            remaining_q <= remaining_q - COUNT_W'(winner.extent);
            state_q     <= (remaining_q == COUNT_W'(winner.extent)) ? ST_KEEP : ST_SCAN;
          end
        end
        ST_SPREAD: begin
          spread_slot_q <= next_member(member_q, spread_slot_q);
          remaining_q   <= remaining_q - COUNT_W'(1);
          if (remaining_q == COUNT_W'(1)) state_q <= ST_KEEP;
        end
        ST_KEEP: begin
          phase_q <= !phase_q;
          if (phase_q) begin
            step_q <= step_q + STEP_W'(1);
            if (slot == slot_t'(UMON_SLOTS - 1)) begin
              step_q  <= '0;
              state_q <= ST_FILL;
            end
          end
        end
        ST_FILL: begin
          phase_q <= !phase_q;
          if (phase_q) begin
            step_q <= step_q + STEP_W'(1);
            if (slot == slot_t'(UMON_SLOTS - 1)) begin
              step_q  <= '0;
              state_q <= ST_FINISH;
            end
          end
        end
        ST_FINISH: begin
          commit_q <= 1'b1;
          irq_q    <= 1'b1;
          for (int part = 0; part < MAX_PARTS; part++) begin
            part_sel_q[part] <= 1'b0;
            for (int s = 0; s < UMON_SLOTS; s++) begin
              if (member_q[s] && int'(part_q[s]) == part) part_sel_q[part] <= 1'b1;
            end
          end
          state_q <= ST_COMMIT;
        end
        ST_COMMIT: begin
          busy_q  <= 1'b0;
          err_q   <= 1'b0;
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // new masks: the old mask outside the pool and the assigned ways inside it
  always_ff @(posedge clk) begin
    if (state_q == ST_FINISH) begin
      for (int part = 0; part < MAX_PARTS; part++) begin
        mask_q[part] <= '0;
        for (int s = 0; s < UMON_SLOTS; s++) begin
          if (member_q[s] && int'(part_q[s]) == part) begin
            mask_q[part] <= (old_mask_q[s] & ~pool_q) | assigned_q[s];
          end
        end
      end
    end
  end

  assign mask.alloc_commit   = commit_q;
  assign mask.alloc_part_sel = part_sel_q;
  assign mask.alloc_mask     = mask_q;

  assign umon.alloc_busy     = busy_q;
  assign umon.alloc_err      = err_q;
  assign umon.epoch_irq      = irq_q;

endmodule
