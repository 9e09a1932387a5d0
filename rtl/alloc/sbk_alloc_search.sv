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

  // products for extent j + 1, for either outcome of the comparison of extent j
  logic [ PRODUCT_W-1:0] taken_extent_product_q;
  logic [ PRODUCT_W-1:0] kept_extent_product_q;
  logic [ PRODUCT_W-1:0] taken_best_product_q;
  logic [ PRODUCT_W-1:0] kept_best_product_q;
  logic                  taken_q;
  logic [ PRODUCT_W-1:0] extent_product;
  logic [ PRODUCT_W-1:0] best_product;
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

  // S(j) / j beats the best B / b exactly when S(j) x b > B x j. The products of the next extent
  // are registered for both outcomes of this comparison and chosen after the register, so that no
  // multiplier sits behind the comparison and each gets a cycle of its own.
  assign extent_product = taken_q ? taken_extent_product_q : kept_extent_product_q;
  assign best_product   = taken_q ? taken_best_product_q : kept_best_product_q;
  assign take           = compare_first || (extent_product > best_product);

  always_ff @(posedge clk) begin
    if (compare) begin
      taken_q                <= take;
      taken_extent_product_q <= PRODUCT_W'(sum_q) * PRODUCT_W'(extent);
      taken_best_product_q   <= PRODUCT_W'(sum_prev_q) * PRODUCT_W'(extent_next);
      kept_extent_product_q  <= PRODUCT_W'(sum_q) * PRODUCT_W'(best_extent_q);
      kept_best_product_q    <= PRODUCT_W'(best_sum_q) * PRODUCT_W'(extent_next);
      if (take) begin
        best_sum_q    <= sum_prev_q;
        best_extent_q <= extent;
      end
    end
  end

  assign best_sum    = best_sum_q;
  assign best_extent = best_extent_q;

endmodule
