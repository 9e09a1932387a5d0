module sbk_alloc_search
  import sbk_pkg::*;
  import sbk_alloc_pkg::*;
(
    input logic clk,

    input logic [UTIL_COUNTERS-1:0][UMON_CNT_W-1:0] counters,
    input logic [      COUNT_W-1:0]                 base,

    // running sums
    input logic accumulate,
    input logic accumulate_first,

    // comparison of extent j against the best so far, with j + 1 for the products ahead
    input logic                compare,
    input logic                compare_first,
    input logic [EXTENT_W-1:0] extent,
    input logic [EXTENT_W-1:0] extent_next,

    output logic [   SUM_W-1:0] best_sum,
    output logic [EXTENT_W-1:0] best_extent
);

  logic               [POSITION_W-1:0] position;
  logic               [POSITION_W-1:0] next_position;
  logic               [POSITION_W-1:0] position_q;
  logic               [UMON_CNT_W-1:0] first_counter;
  logic               [UMON_CNT_W-1:0] next_counter;
  logic               [UMON_CNT_W-1:0] counter_q;
  logic               [     SUM_W-1:0] sum_q;
  logic               [     SUM_W-1:0] sum_prev_q;

  // products for extent j + 1, for either outcome of the comparison of extent j
  sbk_alloc_product_t                  taken_extent_product_q;
  sbk_alloc_product_t                  kept_extent_product_q;
  sbk_alloc_product_t                  taken_best_product_q;
  sbk_alloc_product_t                  kept_best_product_q;
  logic                                taken_q;
  logic                                take_after_taken;
  logic                                take_after_kept;
  logic                                take;

  logic               [     SUM_W-1:0] best_sum_q;
  logic               [  EXTENT_W-1:0] best_extent_q;

  // counter C(a + j), zero past C16
  // The first step loads its counter without an add. Each later counter is read one step ahead
  // into counter_q, so the running sum takes no counter mux in front of its adder.
  assign position = accumulate_first ? POSITION_W'(base) : position_q;
  assign next_position = position + POSITION_W'(1);
  assign first_counter = (POSITION_W'(base) < POSITION_W'(UTIL_COUNTERS)) ?
      counters[base[WAY_W-1:0]] : '0;
  assign next_counter  = (next_position < POSITION_W'(UTIL_COUNTERS)) ?
      counters[next_position[WAY_W-1:0]] : '0;

  always_ff @(posedge clk) begin
    if (accumulate) begin
      position_q <= next_position;
      counter_q  <= next_counter;
      sum_q      <= accumulate_first ? SUM_W'(first_counter) : sum_q + SUM_W'(counter_q);
      sum_prev_q <= sum_q;
    end
  end

  // S(j) / j beats the best B / b exactly when S(j) x b > B x j. The products of the next extent
  // are registered for both outcomes of this comparison, and both pairs are compared, so that no
  // multiplier sits behind the comparison and the outcome picks only a bit.
  assign take_after_taken = product_greater(taken_extent_product_q, taken_best_product_q);
  assign take_after_kept = product_greater(kept_extent_product_q, kept_best_product_q);
  assign take = compare_first || (taken_q ? take_after_taken : take_after_kept);

  always_ff @(posedge clk) begin
    if (compare) begin
      taken_q                <= take;
      taken_extent_product_q <= cross_product(sum_q, extent);
      taken_best_product_q   <= cross_product(sum_prev_q, extent_next);
      kept_extent_product_q  <= cross_product(sum_q, best_extent_q);
      kept_best_product_q    <= cross_product(best_sum_q, extent_next);
      if (take) begin
        best_sum_q    <= sum_prev_q;
        best_extent_q <= extent;
      end
    end
  end

  assign best_sum    = best_sum_q;
  assign best_extent = best_extent_q;

endmodule
