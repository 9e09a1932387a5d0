// configuration the tests drive into the bank, and the clock they wait on
interface sbk_bank_tb_ctl_if (
    input logic clk
);
  import sbk_pkg::*;

  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask;
  logic [MAX_PARTS-1:0][MSHR_W:0] quota;
  logic [NUM_PORTS:0][WEIGHT_W-1:0] weight;
  logic [MSHR_W:0] pf_reserve;
  logic [MAX_PARTS-1:0][MSHR_W:0] pf_mshr_max;

endinterface
