module sbk_alloc_rank_node
  import sbk_alloc_pkg::*;
(
    input logic clk,

    // lower holds the lower slots and wins a tie
    input sbk_alloc_best_t lower,
    input sbk_alloc_best_t upper,

    output sbk_alloc_best_t winner
);

  sbk_alloc_best_t    lower_q;
  sbk_alloc_best_t    upper_q;
  sbk_alloc_product_t lower_product_q;
  sbk_alloc_product_t upper_product_q;
  logic               upper_wins;
  sbk_alloc_best_t    winner_q;

  // cross products first, the comparison one cycle later
  always_ff @(posedge clk) begin
    lower_q         <= lower;
    upper_q         <= upper;
    lower_product_q <= cross_product(lower.sum, upper.extent);
    upper_product_q <= cross_product(upper.sum, lower.extent);
  end

  assign upper_wins = upper_q.valid && (!lower_q.valid || product_greater(
      upper_product_q, lower_product_q
  ));

  always_ff @(posedge clk) begin
    winner_q <= upper_wins ? upper_q : lower_q;
  end

  assign winner = winner_q;

endmodule
