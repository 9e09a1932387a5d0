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

  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] position_q;
  logic [UMON_CNT_W-1:0] counter;
  logic [     SUM_W-1:0] sum_q;
  logic [     SUM_W-1:0] sum_prev_q;

  logic [ PRODUCT_W-1:0] extent_product_q;
  logic [ PRODUCT_W-1:0] best_product_q;
  logic                  take;

  logic [     SUM_W-1:0] best_sum_q;
  logic [  EXTENT_W-1:0] best_extent_q;

  // counter C(a + j), zero past C16
  assign position = accumulate_first ? POSITION_W'(base) : position_q;
  assign counter  = (position < POSITION_W'(UTIL_COUNTERS)) ? counters[position[WAY_W-1:0]] : '0;

  always_ff @(posedge clk) begin
    if (accumulate) begin
      position_q <= position + POSITION_W'(1);
      sum_q      <= (accumulate_first ? '0 : sum_q) + SUM_W'(counter);
      sum_prev_q <= sum_q;
    end
  end

  // S(j) / j beats the best B / b exactly when S(j) x b > B x j. The two products of the next
  // extent are formed for both outcomes of this comparison, so the compare and the multiply each
  // get a cycle of their own without stalling the extents.
  assign take = compare_first || (extent_product_q > best_product_q);

  always_ff @(posedge clk) begin
    if (compare) begin
      if (take) begin
        best_sum_q       <= sum_prev_q;
        best_extent_q    <= extent;
        extent_product_q <= PRODUCT_W'(sum_q) * PRODUCT_W'(extent);
        best_product_q   <= PRODUCT_W'(sum_prev_q) * PRODUCT_W'(extent_next);
      end else begin
        extent_product_q <= PRODUCT_W'(sum_q) * PRODUCT_W'(best_extent_q);
        best_product_q   <= PRODUCT_W'(best_sum_q) * PRODUCT_W'(extent_next);
      end
    end
  end

  assign best_sum    = best_sum_q;
  assign best_extent = best_extent_q;

endmodule
