module lint_umon_ctr
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                init_done,
    input  sbk_umon_evt_t [   NUM_BANKS-1:0]                                    evt,
    input  logic          [  UMON_SLOTS-1:0]                                    bind_enable,
    input  logic          [  UMON_SLOTS-1:0][       PART_W-1:0]                 bind_part,
    input  logic          [  UMON_SLOTS-1:0]                                    bind_write,
    input  logic          [  APB_DATA_W-1:0]                                    epoch_len,
    input  logic          [ UMON_SLOT_W-1:0]                                    read_slot,
    input  logic          [UMON_INDEX_W-1:0]                                    read_index,
    output logic          [  UMON_CNT_W-1:0]                                    read_data,
    output logic                                                                epoch_end,
    output logic          [  UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] count
);

  sbk_umon_if umon ();

  assign umon.bind_enable = bind_enable;
  assign umon.bind_part   = bind_part;
  assign umon.bind_write  = bind_write;
  assign umon.epoch_len   = epoch_len;
  assign umon.read_slot   = read_slot;
  assign umon.read_index  = read_index;
  assign read_data        = umon.read_data;
  assign epoch_end        = umon.epoch_end;
  assign count            = umon.count;

  // allocation side, outside this block
  logic unused_alloc;
  assign umon.auto_alloc = 1'b0;
  assign umon.pool = '0;
  assign umon.pin = '0;
  assign umon.min_ways = '0;
  assign umon.part_auto = '0;
  assign umon.alloc_busy = 1'b0;
  assign umon.alloc_err = 1'b0;
  assign umon.epoch_irq = 1'b0;
  assign unused_alloc = ^{umon.auto_alloc, umon.pool, umon.pin, umon.min_ways, umon.part_auto,
                          umon.alloc_busy, umon.alloc_err, umon.epoch_irq};

  sbk_umon_ctr #(
      .NUM_BANKS(NUM_BANKS)
  ) u_ctr (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .evt      (evt),
      .umon     (umon.counters)
  );

endmodule
