module sbk_repl
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16
) (
    // set state at D
    input logic [NUM_WAYS-1:0]             valid,
    input logic [NUM_WAYS-1:0]             lock,
    input logic [NUM_WAYS-1:0][RANK_W-1:0] ranks,
    input logic [NUM_WAYS-1:0]             mask,

    // victim choice
    output logic             bypass,
    output logic [WAY_W-1:0] victim_way,

    // ranks after touching one way, or after moving it to the oldest rank instead
    input  logic [   WAY_W-1:0]             touch_way,
    output logic [NUM_WAYS-1:0][RANK_W-1:0] touched_ranks,
    output logic [NUM_WAYS-1:0][RANK_W-1:0] demoted_ranks,

    // ranks after moving a group of ways to the oldest ranks
    input  logic [NUM_WAYS-1:0]             release_ways,
    output logic [NUM_WAYS-1:0][RANK_W-1:0] released_ranks
);

  logic [NUM_WAYS-1:0] invalid_in_mask;
  logic [NUM_WAYS-1:0] unlocked_in_mask;
  logic [NUM_WAYS-1:0] lowest_invalid;
  logic [NUM_WAYS-1:0] ranked;
  logic [NUM_WAYS-1:0] oldest_unlocked;
  logic [  RANK_W-1:0] touch_rank;
  logic [NUM_WAYS-1:0] victim;

  assign invalid_in_mask  = mask & ~valid;
  assign unlocked_in_mask = mask & valid & ~lock;

  // lowest invalid way in the mask
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      lowest_invalid[way] = invalid_in_mask[way];
      for (int lower = 0; lower < way; lower++) begin
        if (invalid_in_mask[lower]) lowest_invalid[way] = 1'b0;
      end
    end
  end

  // The oldest candidate is the one whose rank no other candidate exceeds, ties going to the
  // lower way. Every pair is compared at once, so the choice is not a chain over the ranks, and
  // it stays one-hot when a flipped rank bit leaves two ways at one rank. A way whose rank lies
  // outside the build takes no part, so no way is chosen when every candidate has such a rank.
  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      ranked[way] = unlocked_in_mask[way] && 32'(ranks[way]) < NUM_WAYS;
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      oldest_unlocked[way] = ranked[way];
      for (int other = 0; other < NUM_WAYS; other++) begin
        if (other < way && ranked[other] && ranks[other] >= ranks[way]) begin
          oldest_unlocked[way] = 1'b0;
        end
        if (other > way && ranked[other] && ranks[other] > ranks[way]) begin
          oldest_unlocked[way] = 1'b0;
        end
      end
    end
  end

  assign bypass = invalid_in_mask == '0 && unlocked_in_mask == '0;
  assign victim = (invalid_in_mask != '0) ? lowest_invalid : oldest_unlocked;

  // the victim is one-hot or empty
  always_comb begin
    victim_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (victim[way]) victim_way = victim_way | WAY_W'(way);
    end
  end

  // move one way to rank 0
  always_comb begin
    touch_rank = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (WAY_W'(way) == touch_way) touch_rank = ranks[way];
    end
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (WAY_W'(way) == touch_way) begin
        touched_ranks[way] = '0;
      end else if (ranks[way] < touch_rank) begin
        touched_ranks[way] = ranks[way] + RANK_W'(1);
      end else begin
        touched_ranks[way] = ranks[way];
      end
    end
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (WAY_W'(way) == touch_way) begin
        demoted_ranks[way] = RANK_W'(NUM_WAYS - 1);
      end else if (ranks[way] > touch_rank) begin
        demoted_ranks[way] = ranks[way] - RANK_W'(1);
      end else begin
        demoted_ranks[way] = ranks[way];
      end
    end
  end

  // A released way takes the rank after every kept way and after the released ways younger than
  // it. A kept way counts only the kept ways younger than it, so both orders survive.
  localparam int unsigned COUNT_W = RANK_W + 1;

  logic [NUM_WAYS-1:0][NUM_WAYS-1:0] younger;
  logic [ COUNT_W-1:0]               kept_count;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = 0; other < NUM_WAYS; other++) begin
        younger[way][other] = ranks[other] < ranks[way];
      end
    end
    kept_count = COUNT_W'(NUM_WAYS) - COUNT_W'($countones(release_ways));
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (release_ways[way]) begin
        released_ranks[way] =
            RANK_W'(kept_count + COUNT_W'($countones(younger[way] & release_ways)));
      end else begin
        released_ranks[way] = RANK_W'($countones(younger[way] & ~release_ways));
      end
    end
  end

endmodule
