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

  // best extent of one slot, or the winner of a ranking node
  typedef struct packed {
    logic                   valid;
    logic [UMON_SLOT_W-1:0] slot;
    logic [SUM_W-1:0]       sum;
    logic [EXTENT_W-1:0]    extent;
  } sbk_alloc_best_t;

endpackage
