// configuration from the register block and the mask table to the units
interface sbk_cfg_if;
  import sbk_pkg::*;

  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask;
  logic [MAX_PARTS-1:0][MSHR_W:0] quota;
  logic [NUM_PORTS:0][WEIGHT_W-1:0] weight;

  // prefetch limits of every bank: PF_CTRL.RESERVE and PF_CFG[p].MSHR_MAX as written
  logic [MSHR_W:0] pf_reserve;
  logic [MAX_PARTS-1:0][MSHR_W:0] pf_mshr_max;

  modport regs(output quota, weight, pf_reserve, pf_mshr_max);
  modport mask_table(output mask);
  modport unit(input mask, quota, weight, pf_reserve, pf_mshr_max);

endinterface
