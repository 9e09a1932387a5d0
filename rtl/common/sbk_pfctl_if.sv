// prefetcher settings from the register block, and its levels and counters back
interface sbk_pfctl_if;
  import sbk_pkg::*;

  // PF_CTRL and PF_CFG fields as written; the prefetcher applies their limits
  logic                                  enable;
  logic [PF_THRESHOLD_W-1:0]             high;
  logic [PF_THRESHOLD_W-1:0]             low;
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0]  min_level;
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0]  max_level;

  // CNT_CLEAR, one cycle
  logic                                  cnt_clear;

  // level registers, which the register block holds in the PF_CFG range for PF_LEVEL
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0]  level;

  // PF_ISSUED and PF_USEFUL read: index {useful, partition}, data in the same cycle
  logic [PART_W:0]                       read_index;
  logic [APB_DATA_W-1:0]                 read_data;

  modport regs(
      output enable, high, low, min_level, max_level, cnt_clear, read_index,
      input level, read_data
  );
  modport pf(
      input enable, high, low, min_level, max_level, cnt_clear, read_index,
      output level, read_data
  );

endinterface
