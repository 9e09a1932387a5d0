module sbk_eng_walk
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS  = 4,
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
  localparam logic [WIDE_W-1:0] STRIDE = WIDE_W'(NUM_BANKS);
  localparam int unsigned LAST_SET = (SETS_PER_BANK - 1) * NUM_BANKS + BANK_INDEX;
  localparam logic [LINE_ADDR_W-1:0] LAST_SET_LINE = LINE_ADDR_W'(LAST_SET);

  logic [LINE_ADDR_W-1:0] first_base;
  logic [LINE_ADDR_W-1:0] last_base;
  logic [     WIDE_W-1:0] bank_first;
  logic [     WIDE_W-1:0] bank_last;
  logic                   bank_empty;
  logic [LINE_ADDR_W-1:0] final_line;

  // The range is widened by one bit, so a first line past the top of the address space compares
  // above every last line, and a last line below zero shows up in the top bit.
  assign first_base = ((first_line >> BANK_BITS) << BANK_BITS) | BANK;
  assign last_base  = ((last_line >> BANK_BITS) << BANK_BITS) | BANK;
  assign bank_first = {1'b0, first_base} + ((first_base < first_line) ? STRIDE : '0);
  assign bank_last  = {1'b0, last_base} - ((last_base > last_line) ? STRIDE : '0);
  assign bank_empty = bank_last[LINE_ADDR_W] || bank_first > bank_last;

  // cursor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      line       <= '0;
      final_line <= '0;
    end else if (start) begin
      active     <= all_sets || !bank_empty;
      line       <= all_sets ? BANK : bank_first[LINE_ADDR_W-1:0];
      final_line <= all_sets ? LAST_SET_LINE : bank_last[LINE_ADDR_W-1:0];
    end else if (stop) begin
      active <= 1'b0;
    end else if (advance) begin
      if (line == final_line) begin
        active <= 1'b0;
      end else begin
        line <= line + LINE_ADDR_W'(NUM_BANKS);
      end
    end
  end

endmodule
