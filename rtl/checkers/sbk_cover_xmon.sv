module sbk_cover_xmon
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned ENTRIES   = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [  ENTRIES-1:0] free_entry,
    input logic [NUM_BANKS-1:0] check,
    input logic [NUM_BANKS-1:0] write,
    input logic [NUM_BANKS-1:0] excl,
    input logic [NUM_BANKS-1:0] commit
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_BANKS-1:0] reserve;
  logic [NUM_BANKS-1:0] exclusive_write;

  assign reserve         = check & ~write & excl & commit;
  assign exclusive_write = check & write & excl & commit;

  cp_exclusive_replace_oldest :
  cover property (reserve != '0 && free_entry == '0);
  cp_exclusive_two_banks :
  cover property ($countones(exclusive_write) > 1);

endmodule
