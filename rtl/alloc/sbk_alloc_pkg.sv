package sbk_alloc_pkg;
  import sbk_pkg::*;

  // C1 to C16 take part in the utility sums, the miss counter does not
  localparam int unsigned UTIL_COUNTERS = 16;

  // a sum of up to 16 counters, an extent of 1 to 17 and their product
  localparam int unsigned SUM_W = UMON_CNT_W + WAY_W;
  localparam int unsigned EXTENT_W = WAY_W + 1;
  localparam int unsigned PRODUCT_W = SUM_W + EXTENT_W;

  // counter position a(q) + j - 1 during the search, up to 17
  localparam int unsigned POSITION_W = WAY_W + 2;

  // way counts hold MIN_WAYS, which reaches 31, and their sum over the slots
  localparam int unsigned COUNT_W = WAY_W + 1;
  localparam int unsigned TOTAL_W = COUNT_W + UMON_SLOT_W;

  // cycles of the ranking tree, two per level
  localparam int unsigned RANK_LEVELS = UMON_SLOT_W;
  localparam int unsigned RANK_CYCLES = 2 * RANK_LEVELS;

  // A product is registered as two rows whose sum it is, and the compare behind the register adds
  // them. Formed with its carry network, a product did not fit one cycle. Every adder row shifts
  // the carry row left, so its bits below CARRY_LSB are 0 and are not kept.
  localparam int unsigned CARRY_LSB = EXTENT_W - 1;

  typedef struct packed {
    logic [PRODUCT_W-1:0]         sum;
    logic [PRODUCT_W-1:CARRY_LSB] carry;
  } sbk_alloc_product_t;

  // sum x extent: one shifted row per extent bit, reduced to two rows by full adders
  function automatic sbk_alloc_product_t cross_product(input logic [SUM_W-1:0] sum,
                                                       input logic [EXTENT_W-1:0] extent);
    logic               [ EXTENT_W-1:0][PRODUCT_W-1:0] rows;
    logic               [PRODUCT_W-1:0]                row_sum;
    logic               [PRODUCT_W-1:0]                row_carry;
    sbk_alloc_product_t                                product;
    for (int row = 0; row < EXTENT_W; row++) begin
      rows[row] = extent[row] ? PRODUCT_W'(sum) << row : '0;
    end
    product.sum = rows[0];
    row_carry   = rows[1];
    for (int row = 2; row < EXTENT_W; row++) begin
      row_sum = product.sum ^ row_carry ^ rows[row];
      row_carry = ((product.sum & row_carry) | (product.sum & rows[row]) |
                   (row_carry & rows[row])) << 1;
      product.sum = row_sum;
    end
    product.carry = row_carry[PRODUCT_W-1:CARRY_LSB];
    return product;
  endfunction

  function automatic logic product_greater(input sbk_alloc_product_t left,
                                           input sbk_alloc_product_t right);
    return left.sum + {left.carry, CARRY_LSB'(0)} > right.sum + {right.carry, CARRY_LSB'(0)};
  endfunction

  // best extent of one slot, or the winner of a ranking node
  typedef struct packed {
    logic                   valid;
    logic [UMON_SLOT_W-1:0] slot;
    logic [SUM_W-1:0]       sum;
    logic [EXTENT_W-1:0]    extent;
  } sbk_alloc_best_t;

endpackage
