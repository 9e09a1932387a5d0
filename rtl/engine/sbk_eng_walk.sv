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
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;
  localparam int unsigned GROUP_W = LINE_ADDR_W - BANK_BITS;
  localparam int unsigned GROUP_LOW_W = GROUP_W / 2;
  localparam int unsigned GROUP_HIGH_W = GROUP_W - GROUP_LOW_W;
  localparam logic [LINE_ADDR_W-1:0] BANK = LINE_ADDR_W'(BANK_INDEX);
  localparam logic [LINE_ADDR_W-1:0] LOW_MASK = LINE_ADDR_W'(NUM_BANKS - 1);
  localparam int unsigned LAST_SET = (SETS_PER_BANK - 1) * NUM_BANKS + BANK_INDEX;
  localparam logic [LINE_ADDR_W-1:0] LAST_SET_LINE = LINE_ADDR_W'(LAST_SET);
  localparam logic [LINE_ADDR_W-1:0] SECOND_SET_LINE = LINE_ADDR_W'(NUM_BANKS + BANK_INDEX);

  // Lines are grouped by NUM_BANKS, and each group holds one line of this bank. The range is
  // counted in groups, widened by one bit, so a first line past the top of the address space
  // lands above every last group, and a last line below zero shows up in the top bit. The bank's
  // first group, the group after it and its last group are formed over three cycles: the low
  // halves from the range registers in every cycle, the high halves at start, and the compare of
  // first and last as the cursor loads. The range registers are written by APB transfers, so
  // they hold their value in the cycle before any command write.
  logic                   first_past;
  logic                   last_short;
  logic [     WIDE_W-1:0] first_base;
  logic [     WIDE_W-1:0] last_base;

  // low halves, every cycle
  logic [        LOW_W:0] first_low_q;
  logic [        LOW_W:0] second_low_q;
  logic [        LOW_W:0] last_low_q;
  logic [     HIGH_W-1:0] first_high_q;
  logic [     HIGH_W-1:0] last_high_q;

  // high halves and the low compare, at start
  logic                   loading;
  logic                   load_all_sets;
  logic [     HIGH_W-1:0] first_group_high_q;
  logic [     HIGH_W-1:0] second_group_high_q;
  logic [     HIGH_W-1:0] last_group_high_q;
  logic [      LOW_W-1:0] first_group_low_q;
  logic [      LOW_W-1:0] second_group_low_q;
  logic [      LOW_W-1:0] last_group_low_q;
  logic                   low_greater_q;
  logic                   low_equal_q;

  // the compare, as the cursor loads
  logic                   bank_empty;
  logic                   bank_single;
  logic [    GROUP_W-1:0] first_group;
  logic [    GROUP_W-1:0] second_group;
  logic [    GROUP_W-1:0] last_group;
  logic [LINE_ADDR_W-1:0] bank_first;
  logic [LINE_ADDR_W-1:0] bank_second;
  logic [LINE_ADDR_W-1:0] bank_last;

  // cursor
  logic [   GROUP_LOW_W-1:0] next_low_q;
  logic [  GROUP_HIGH_W-1:0] next_high_q;
  logic                      next_low_full_q;
  logic [   LINE_ADDR_W-1:0] line_next;
  logic [   LINE_ADDR_W-1:0] final_line;
  logic                      at_final;

  function automatic logic [GROUP_W-1:0] group_of(input logic [LINE_ADDR_W-1:0] value);
    return GROUP_W'(value >> BANK_BITS);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] bank_line(input logic [GROUP_W-1:0] group);
    return (LINE_ADDR_W'(group) << BANK_BITS) | BANK;
  endfunction

  assign first_past = (first_line & LOW_MASK) > BANK;
  assign first_base = WIDE_W'(first_line >> BANK_BITS);
  assign last_base  = WIDE_W'(last_line >> BANK_BITS);

  if (BANK_INDEX == 0) begin : g_bank_zero
    assign last_short = 1'b0;
  end else begin : g_bank_above_zero
    assign last_short = (last_line & LOW_MASK) < BANK;
  end

  always_ff @(posedge clk) begin
    first_low_q  <= {1'b0, first_base[LOW_W-1:0]} + (LOW_W + 1)'(first_past);
    second_low_q <= {1'b0, first_base[LOW_W-1:0]} + (LOW_W + 1)'(first_past) + (LOW_W + 1)'(1);
    last_low_q   <= {1'b0, last_base[LOW_W-1:0]} - (LOW_W + 1)'(last_short);
    first_high_q <= first_base[WIDE_W-1:LOW_W];
    last_high_q  <= last_base[WIDE_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else begin
      loading <= start && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      load_all_sets       <= all_sets;
      first_group_high_q  <= first_high_q + HIGH_W'(first_low_q[LOW_W]);
      second_group_high_q <= first_high_q + HIGH_W'(second_low_q[LOW_W]);
      last_group_high_q   <= last_high_q - HIGH_W'(last_low_q[LOW_W]);
      first_group_low_q   <= first_low_q[LOW_W-1:0];
      second_group_low_q  <= second_low_q[LOW_W-1:0];
      last_group_low_q    <= last_low_q[LOW_W-1:0];
      low_greater_q       <= first_low_q[LOW_W-1:0] > last_low_q[LOW_W-1:0];
      low_equal_q         <= first_low_q[LOW_W-1:0] == last_low_q[LOW_W-1:0];
    end
  end

  assign first_group = GROUP_W'({first_group_high_q, first_group_low_q});
  assign second_group = GROUP_W'({second_group_high_q, second_group_low_q});
  assign last_group = GROUP_W'({last_group_high_q, last_group_low_q});
  assign bank_empty = last_group_high_q[HIGH_W-1] || first_group_high_q > last_group_high_q ||
      (first_group_high_q == last_group_high_q && low_greater_q);
  assign bank_single = first_group_high_q == last_group_high_q && low_equal_q;
  assign bank_first = bank_line(first_group);
  assign bank_second = bank_line(second_group);
  assign bank_last = bank_line(last_group);

  // cursor
  // The line after the current one, split into halves with a registered carry, and its match
  // with the final line are kept in registers, so a step only moves them along.
  assign line_next = bank_line({next_high_q, next_low_q});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active          <= 1'b0;
      line            <= '0;
      next_low_q      <= '0;
      next_high_q     <= '0;
      next_low_full_q <= 1'b0;
      final_line      <= '0;
      at_final        <= 1'b0;
    end else if (stop) begin
      active <= 1'b0;
    end else if (loading) begin
      active <= load_all_sets || !bank_empty;
      if (load_all_sets) begin
        line            <= BANK;
        next_low_q      <= GROUP_LOW_W'(group_of(SECOND_SET_LINE));
        next_high_q     <= GROUP_HIGH_W'(group_of(SECOND_SET_LINE) >> GROUP_LOW_W);
        next_low_full_q <= &GROUP_LOW_W'(group_of(SECOND_SET_LINE));
        final_line      <= LAST_SET_LINE;
        at_final        <= SETS_PER_BANK == 1;
      end else begin
        line            <= bank_first;
        next_low_q      <= GROUP_LOW_W'(group_of(bank_second));
        next_high_q     <= GROUP_HIGH_W'(group_of(bank_second) >> GROUP_LOW_W);
        next_low_full_q <= &GROUP_LOW_W'(group_of(bank_second));
        final_line      <= bank_last;
        at_final        <= bank_single;
      end
    end else if (advance) begin
      if (at_final) begin
        active <= 1'b0;
      end else begin
        line            <= line_next;
        next_low_q      <= next_low_q + GROUP_LOW_W'(1);
        next_low_full_q <= next_low_q == ~GROUP_LOW_W'(1);
        if (next_low_full_q) next_high_q <= next_high_q + GROUP_HIGH_W'(1);
        at_final <= line_next == final_line;
      end
    end
  end

  assign busy = loading || active;

endmodule
