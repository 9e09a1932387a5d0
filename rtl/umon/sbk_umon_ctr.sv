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
  logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][     ADD_W-1:0] added_q;
  logic                                                     epoch_end;

  // The add is at most NUM_BANKS, so it goes into the low bits and the rest takes only a carry.
  // The carry flips each high bit whose lower high bits are all one. Synthesis builds a plain
  // increment as a ripple chain, too slow at this width ahead of the counter fan-out, so the
  // all-ones prefix is written as a tree.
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

  // events of this cycle per counter, registered ahead of the add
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_q <= '0;
    end else begin
      added_q <= added;
    end
  end

  // epoch timer
  // The epoch lasts max(EPOCH_LEN, 65536) cycles. The end selects the halving in every counter,
  // so it comes from a register, and the compare before it is split into halves over two cycles.
  // The timer therefore counts the position two cycles ahead, counted from 1 in the first cycle of
  // an epoch, and sees a new length two cycles after the register takes it. The two results
  // formed before an end assumed no restart and are dropped.
  localparam int unsigned TIMER_LOW_W = MIN_EPOCH_W;
  localparam int unsigned TIMER_HIGH_W = CYCLE_W - MIN_EPOCH_W;
  localparam logic [TIMER_LOW_W-1:0] TIMER_START = TIMER_LOW_W'(3);

  logic                    restart;
  logic [ TIMER_LOW_W-1:0] ahead_low_q;
  logic [TIMER_HIGH_W-1:0] ahead_high_q;
  logic                    low_full_q;
  logic                    high_nonzero_q;
  logic                    high_greater_q;
  logic                    high_equal_q;
  logic                    low_at_least_q;
  logic                    epoch_end_q;
  logic                    epoch_end_d;

  assign restart = epoch_end_q || !init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_low_q  <= TIMER_START;
      ahead_high_q <= '0;
      low_full_q   <= 1'b0;
    end else if (restart) begin
      ahead_low_q  <= TIMER_START;
      ahead_high_q <= '0;
      low_full_q   <= 1'b0;
    end else begin
      ahead_low_q <= ahead_low_q + TIMER_LOW_W'(1);
      low_full_q  <= ahead_low_q == ~TIMER_LOW_W'(1);
      if (low_full_q) ahead_high_q <= ahead_high_q + TIMER_HIGH_W'(1);
    end
  end

  // compare by halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_nonzero_q <= 1'b0;
      high_greater_q <= 1'b0;
      high_equal_q   <= 1'b0;
      low_at_least_q <= 1'b0;
      epoch_end_q    <= 1'b0;
      epoch_end_d    <= 1'b0;
    end else begin
      high_nonzero_q <= ahead_high_q != '0;
      high_greater_q <= ahead_high_q > umon.epoch_len[CYCLE_W-1:TIMER_LOW_W];
      high_equal_q   <= ahead_high_q == umon.epoch_len[CYCLE_W-1:TIMER_LOW_W];
      low_at_least_q <= ahead_low_q >= umon.epoch_len[TIMER_LOW_W-1:0];
      epoch_end_d    <= epoch_end_q;
      epoch_end_q    <= init_done && !epoch_end_q && !epoch_end_d && high_nonzero_q &&
          (high_greater_q || (high_equal_q && low_at_least_q));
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

      assign kept   = saturating_add(count_q[slot][index], added_q[slot][index]);
      assign halved = saturating_add(count_q[slot][index] >> 1, added_q[slot][index]);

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
