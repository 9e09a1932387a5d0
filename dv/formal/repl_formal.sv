module repl_formal
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 4
) (
    input logic [NUM_WAYS-1:0]             valid,
    input logic [NUM_WAYS-1:0]             lock,
    input logic [NUM_WAYS-1:0][RANK_W-1:0] ranks,
    input logic [NUM_WAYS-1:0]             mask
);

  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);

  logic                                bypass;
  logic [   WAY_W-1:0]                 victim_way;
  logic [WAY_IDX_W-1:0]                victim;
  // only the victim choice is proved here
  logic [NUM_WAYS-1:0][RANK_W-1:0]     unused_touched;
  logic [NUM_WAYS-1:0][RANK_W-1:0]     unused_demoted;
  logic [NUM_WAYS-1:0][RANK_W-1:0]     unused_released;

  sbk_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .valid         (valid),
      .lock          (lock),
      .ranks         (ranks),
      .mask          (mask),
      .bypass        (bypass),
      .victim_way    (victim_way),
      .touch_way     ('0),
      .touched_ranks (unused_touched),
      .demoted_ranks (unused_demoted),
      .release_ways  ('0),
      .released_ranks(unused_released)
  );

  assign victim = victim_way[WAY_IDX_W-1:0];

  // ranks of one set are a permutation of the ways
  logic ranks_permutation;

  always_comb begin
    ranks_permutation = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (32'(ranks[way]) >= NUM_WAYS) ranks_permutation = 1'b0;
      for (int other = 0; other < NUM_WAYS; other++) begin
        if (other != way && ranks[other] == ranks[way]) ranks_permutation = 1'b0;
      end
    end
  end

  // candidates of the rule
  logic [NUM_WAYS-1:0] invalid_in_mask;
  logic [NUM_WAYS-1:0] unlocked_in_mask;
  logic                older_candidate;

  assign invalid_in_mask  = mask & ~valid;
  assign unlocked_in_mask = mask & valid & ~lock;

  always_comb begin
    older_candidate = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (unlocked_in_mask[way] && ranks[way] > ranks[victim]) older_candidate = 1'b1;
    end
  end

  always_comb begin
    assume (ranks_permutation);

    // bypass exactly when the mask holds no invalid and no unlocked way
    assert (bypass == (invalid_in_mask == '0 && unlocked_in_mask == '0));

    if (!bypass) begin
      // the victim lies in the mask, and is never a valid locked line
      assert (32'(victim_way) < NUM_WAYS);
      assert (mask[victim]);
      assert (!(valid[victim] && lock[victim]));

      // an invalid way in the mask is taken first, else the oldest unlocked way
      if (invalid_in_mask != '0) begin
        assert (!valid[victim]);
      end else begin
        assert (unlocked_in_mask[victim]);
        assert (!older_candidate);
      end
    end
  end

endmodule
