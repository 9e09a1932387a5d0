module sbk_umon_ctr
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input sbk_umon_evt_t       [NUM_BANKS-1:0] evt,
          sbk_umon_if.counters                 umon
);

  localparam int unsigned ADD_W = $clog2(NUM_BANKS + 1);
  localparam int unsigned CYCLE_W = APB_DATA_W;
  // shortest epoch, 65536 cycles
  localparam int unsigned MIN_EPOCH_W = 16;

  logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] count_q;
  logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][     ADD_W-1:0] added;
  logic [   CYCLE_W-1:0]                                    ahead_q;
  logic                                                     epoch_end_q;
  logic                                                     epoch_end;

  // The add is at most NUM_BANKS, so it goes into the low bits and the rest takes only a carry.
  // The carry flips each high bit whose lower high bits are all one. Synthesis builds a plain
  // increment or compare as a ripple chain, too slow at these widths ahead of the counter fan-out,
  // so the all-ones prefix and the compare are written as trees.
  localparam int unsigned LOW_W = 3;
  localparam int unsigned HIGH_W = UMON_CNT_W - LOW_W;

  // Bit i of the result is set when the bits below i are all one. Each level merges spans twice
  // as long, so the depth is logarithmic.
  function automatic logic [HIGH_W:0] high_ones_below(input logic [HIGH_W-1:0] value);
    logic [HIGH_W:0] prefix;
    logic [HIGH_W:0] level;
    prefix = {value, 1'b1};
    for (int span = 1; span <= HIGH_W; span = span * 2) begin
      level = prefix;
      for (int bit_index = span; bit_index <= HIGH_W; bit_index++) begin
        level[bit_index] = prefix[bit_index] && prefix[bit_index-span];
      end
      prefix = level;
    end
    return prefix;
  endfunction

  function automatic logic [CYCLE_W-1:0] cycle_ones_below(input logic [CYCLE_W-2:0] value);
    logic [CYCLE_W-1:0] prefix;
    logic [CYCLE_W-1:0] level;
    prefix = {value, 1'b1};
    for (int span = 1; span < CYCLE_W; span = span * 2) begin
      level = prefix;
      for (int bit_index = span; bit_index < CYCLE_W; bit_index++) begin
        level[bit_index] = prefix[bit_index] && prefix[bit_index-span];
      end
      prefix = level;
    end
    return prefix;
  endfunction

  function automatic logic [UMON_CNT_W-1:0] saturating_add(input logic [UMON_CNT_W-1:0] value,
                                                           input logic [ADD_W-1:0] amount);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W:0] ones_below;
    low        = {1'b0, value[LOW_W-1:0]} + (LOW_W + 1)'(amount);
    high       = value[UMON_CNT_W-1:LOW_W];
    ones_below = high_ones_below(high);
    if (!low[LOW_W]) begin
      return {high, low[LOW_W-1:0]};
    end else if (ones_below[HIGH_W]) begin
      return '1;
    end
    return {high ^ ones_below[HIGH_W-1:0], low[LOW_W-1:0]};
  endfunction

  function automatic logic [CYCLE_W-1:0] increment(input logic [CYCLE_W-1:0] value);
    return value ^ cycle_ones_below(value[CYCLE_W-2:0]);
  endfunction

  // pairs of (greater, equal) merged from the low bits up, in a tree of CYCLE_W leaves
  function automatic logic at_least(input logic [CYCLE_W-1:0] left,
                                    input logic [CYCLE_W-1:0] right);
    logic [CYCLE_W-1:0] greater;
    logic [CYCLE_W-1:0] equal;
    greater = left & ~right;
    equal   = ~(left ^ right);
    for (int span = 1; span < CYCLE_W; span = span * 2) begin
      for (int base = 0; base + span < CYCLE_W; base += 2 * span) begin
        greater[base] = greater[base+span] || (equal[base+span] && greater[base]);
        equal[base]   = equal[base+span] && equal[base];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // events of this cycle per counter
  always_comb begin
    for (int slot = 0; slot < UMON_SLOTS; slot++) begin
      for (int index = 0; index < UMON_COUNTERS; index++) begin
        added[slot][index] = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (evt[bank].valid && evt[bank].slot == UMON_SLOT_W'(slot) &&
              evt[bank].index == UMON_INDEX_W'(index)) begin
            added[slot][index] = added[slot][index] + ADD_W'(1);
          end
        end
      end
    end
  end

  // epoch timer
  // The epoch lasts max(EPOCH_LEN, 65536) cycles. ahead_q is the position of the next cycle in the
  // epoch, counted from 1. The end is compared a cycle early and registered, because it selects
  // the halving in every counter, so a new length is seen one cycle after the register takes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q     <= CYCLE_W'(2);
      epoch_end_q <= 1'b0;
    end else begin
      epoch_end_q <= init_done && !epoch_end_q && ahead_q[CYCLE_W-1:MIN_EPOCH_W] != '0 &&
          at_least(ahead_q, umon.epoch_len);
      if (epoch_end_q) begin
        ahead_q <= CYCLE_W'(2);
      end else if (init_done) begin
        ahead_q <= increment(ahead_q);
      end
    end
  end

  assign epoch_end = epoch_end_q;

  // counters
  // Both sums are formed before the late epoch_end picks one. A bind write clears the slot and
  // drops its events of the same cycle.
  for (genvar slot = 0; slot < UMON_SLOTS; slot++) begin : g_slot
    for (genvar index = 0; index < UMON_COUNTERS; index++) begin : g_counter
      logic [UMON_CNT_W-1:0] kept;
      logic [UMON_CNT_W-1:0] halved;

      assign kept   = saturating_add(count_q[slot][index], added[slot][index]);
      assign halved = saturating_add(count_q[slot][index] >> 1, added[slot][index]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count_q[slot][index] <= '0;
        end else if (umon.bind_write[slot]) begin
          count_q[slot][index] <= '0;
        end else if (epoch_end) begin
          count_q[slot][index] <= halved;
        end else begin
          count_q[slot][index] <= kept;
        end
      end
    end
  end

  // outputs
  assign umon.epoch_end = epoch_end;
  assign umon.count     = count_q;

  always_comb begin
    umon.read_data = '0;
    if (32'(umon.read_index) < UMON_COUNTERS) begin
      umon.read_data = count_q[umon.read_slot][umon.read_index];
    end
  end

  logic unused_binding;
  assign unused_binding = ^{umon.bind_enable, umon.bind_part};

endmodule
