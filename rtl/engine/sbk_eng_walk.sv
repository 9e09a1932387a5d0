module sbk_eng_walk
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned SETS_PER_BANK = 256,
    parameter int unsigned BANK_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // range of line addresses over all banks, inclusive, or every set of the bank with tag 0
    input logic                   start,
    input logic                   all_sets,
    input logic [LINE_ADDR_W-1:0] first_line,
    input logic [LINE_ADDR_W-1:0] last_line,
    input logic                   stop,

    // this bank's lines, lowest first, and busy from start until the last line is taken
    output logic                   busy,
    output logic                   active,
    output logic [LINE_ADDR_W-1:0] line,
    input  logic                   advance
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned WIDE_W = LINE_ADDR_W + 1;
  localparam logic [LINE_ADDR_W-1:0] BANK = LINE_ADDR_W'(BANK_INDEX);
  localparam logic [LINE_ADDR_W-1:0] LOW_MASK = LINE_ADDR_W'(NUM_BANKS - 1);
  localparam int unsigned LAST_SET = (SETS_PER_BANK - 1) * NUM_BANKS + BANK_INDEX;
  localparam logic [LINE_ADDR_W-1:0] LAST_SET_LINE = LINE_ADDR_W'(LAST_SET);

  logic                   first_past;
  logic                   last_short;
  logic [     WIDE_W-1:0] first_group;
  logic [     WIDE_W-1:0] last_group;

  logic                   loading;
  logic                   load_all_sets;
  logic [     WIDE_W-1:0] first_group_q;
  logic [     WIDE_W-1:0] last_group_q;
  logic                   bank_empty;
  logic [LINE_ADDR_W-1:0] bank_first;
  logic [LINE_ADDR_W-1:0] bank_second;
  logic [LINE_ADDR_W-1:0] bank_last;

  logic [LINE_ADDR_W-1:0] line_next;
  logic [LINE_ADDR_W-1:0] final_line;
  logic                   at_final;

  // The steps and the compare work on two halves, the upper half's result formed beside the lower
  // one and picked by it, because synthesis builds each of them as a ripple chain, too slow at the
  // full width.
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;
  localparam int unsigned GROUP_W = LINE_ADDR_W - BANK_BITS;
  localparam int unsigned GROUP_LOW_W = GROUP_W / 2;
  localparam int unsigned GROUP_HIGH_W = GROUP_W - GROUP_LOW_W;

  // value plus carry
  function automatic logic [WIDE_W-1:0] step_up(input logic [WIDE_W-1:0] value, input logic carry);
    logic [ LOW_W:0] low_sum;
    logic [HIGH_W-1:0] high_next;
    low_sum   = {1'b0, value[LOW_W-1:0]} + (LOW_W + 1)'(carry);
    high_next = value[WIDE_W-1:LOW_W] + HIGH_W'(1);
    return {low_sum[LOW_W] ? high_next : value[WIDE_W-1:LOW_W], low_sum[LOW_W-1:0]};
  endfunction

  // value minus borrow
  function automatic logic [WIDE_W-1:0] step_down(input logic [WIDE_W-1:0] value,
                                                  input logic borrow);
    return ~step_up(~value, borrow);
  endfunction

  function automatic logic greater(input logic [WIDE_W-1:0] left, input logic [WIDE_W-1:0] right);
    logic high_greater;
    logic high_equal;
    logic low_greater;
    high_greater = left[WIDE_W-1:LOW_W] > right[WIDE_W-1:LOW_W];
    high_equal   = left[WIDE_W-1:LOW_W] == right[WIDE_W-1:LOW_W];
    low_greater  = left[LOW_W-1:0] > right[LOW_W-1:0];
    return high_greater || (high_equal && low_greater);
  endfunction

  // the bank's next line, one group up
  function automatic logic [LINE_ADDR_W-1:0] next_line(input logic [LINE_ADDR_W-1:0] value);
    logic [     GROUP_W-1:0] group;
    logic [   GROUP_LOW_W:0] low_sum;
    logic [GROUP_HIGH_W-1:0] high_next;
    logic [     GROUP_W-1:0] group_next;
    group      = GROUP_W'(value >> BANK_BITS);
    low_sum    = {1'b0, group[GROUP_LOW_W-1:0]} + (GROUP_LOW_W + 1)'(1);
    high_next  = group[GROUP_W-1:GROUP_LOW_W] + GROUP_HIGH_W'(1);
    group_next = {
      low_sum[GROUP_LOW_W] ? high_next : group[GROUP_W-1:GROUP_LOW_W], low_sum[GROUP_LOW_W-1:0]
    };
    return (LINE_ADDR_W'(group_next) << BANK_BITS) | (value & LOW_MASK);
  endfunction

  // Lines are grouped by NUM_BANKS, and each group holds one line of this bank. The range is
  // counted in groups, widened by one bit, so a first line past the top of the address space
  // lands above every last group, and a last line below zero shows up in the top bit.
  assign first_past  = (first_line & LOW_MASK) > BANK;
  assign first_group = step_up(WIDE_W'(first_line >> BANK_BITS), first_past);
  assign last_group  = step_down(WIDE_W'(last_line >> BANK_BITS), last_short);

  if (BANK_INDEX == 0) begin : g_bank_zero
    assign last_short = 1'b0;
  end else begin : g_bank_above_zero
    assign last_short = (last_line & LOW_MASK) < BANK;
  end

  // range bounds, taken at start
  // The cursor loads one cycle later from these registers, so the range arithmetic and the
  // bounds compare fall in separate cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else begin
      loading <= start && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      load_all_sets <= all_sets;
      first_group_q <= first_group;
      last_group_q  <= last_group;
    end
  end

  assign bank_empty  = last_group_q[WIDE_W-1] || greater(first_group_q, last_group_q);
  assign bank_first  = LINE_ADDR_W'(first_group_q << BANK_BITS) | BANK;
  assign bank_second = next_line(bank_first);
  assign bank_last   = LINE_ADDR_W'(last_group_q << BANK_BITS) | BANK;

  // cursor
  // The line after the current one and its match with the final line are kept in registers, so
  // a step only moves them along.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      line       <= '0;
      line_next  <= '0;
      final_line <= '0;
      at_final   <= 1'b0;
    end else if (stop) begin
      active <= 1'b0;
    end else if (loading) begin
      active <= load_all_sets || !bank_empty;
      if (load_all_sets) begin
        line       <= BANK;
        line_next  <= next_line(BANK);
        final_line <= LAST_SET_LINE;
        at_final   <= SETS_PER_BANK == 1;
      end else begin
        line       <= bank_first;
        line_next  <= bank_second;
        final_line <= bank_last;
        at_final   <= first_group_q == last_group_q;
      end
    end else if (advance) begin
      if (at_final) begin
        active <= 1'b0;
      end else begin
        line      <= line_next;
        line_next <= next_line(line_next);
        at_final  <= line_next == final_line;
      end
    end
  end

  assign busy = loading || active;

endmodule
