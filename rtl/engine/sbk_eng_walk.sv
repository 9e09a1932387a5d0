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

    // this bank's lines, lowest first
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
  logic [LINE_ADDR_W-1:0] bank_first;
  logic [LINE_ADDR_W-1:0] bank_last;
  logic                   bank_empty;
  logic [LINE_ADDR_W-1:0] final_line;

  // The step to the bank's next line is written as gates, so that synthesis does not share one
  // carry chain between it and the range adders below, which would put the late start choice in
  // front of that chain.
  function automatic logic [LINE_ADDR_W-1:0] next_line(input logic [LINE_ADDR_W-1:0] value);
    logic [LINE_ADDR_W-1:0] ones;
    logic [LINE_ADDR_W-1:0] level;
    ones = value | LOW_MASK;
    ones = {ones[LINE_ADDR_W-2:0], 1'b1};
    for (int span = 1; span < LINE_ADDR_W; span = span * 2) begin
      level = ones;
      for (int bit_index = span; bit_index < LINE_ADDR_W; bit_index++) begin
        level[bit_index] = ones[bit_index] && ones[bit_index-span];
      end
      ones = level;
    end
    return value ^ (ones & ~LOW_MASK);
  endfunction

  // Lines are grouped by NUM_BANKS, and each group holds one line of this bank. The range is
  // counted in groups, widened by one bit, so a first line past the top of the address space
  // lands above every last group, and a last line below zero shows up in the top bit.
  assign first_past  = (first_line & LOW_MASK) > BANK;
  assign first_group = WIDE_W'(first_line >> BANK_BITS) + WIDE_W'(first_past);
  assign last_group  = WIDE_W'(last_line >> BANK_BITS) - WIDE_W'(last_short);
  assign bank_empty  = last_group[WIDE_W-1] || first_group > last_group;
  assign bank_first  = LINE_ADDR_W'(first_group << BANK_BITS) | BANK;
  assign bank_last   = LINE_ADDR_W'(last_group << BANK_BITS) | BANK;

  if (BANK_INDEX == 0) begin : g_bank_zero
    assign last_short = 1'b0;
  end else begin : g_bank_above_zero
    assign last_short = (last_line & LOW_MASK) < BANK;
  end

  // cursor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      line       <= '0;
      final_line <= '0;
    end else if (start) begin
      active     <= all_sets || !bank_empty;
      line       <= all_sets ? BANK : bank_first;
      final_line <= all_sets ? LAST_SET_LINE : bank_last;
    end else if (stop) begin
      active <= 1'b0;
    end else if (advance) begin
      if (line == final_line) begin
        active <= 1'b0;
      end else begin
        line <= next_line(line);
      end
    end
  end

endmodule
