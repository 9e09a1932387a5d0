// flat-port shell around sbk_alloc for the C++ testbench
module tb_alloc
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // snapshot inputs
    input logic [                          UMON_SLOTS-1:0] bind_enable,
    input logic [                   UMON_SLOTS*PART_W-1:0] bind_part,
    input logic                                            auto_alloc,
    input logic [                            MAX_WAYS-1:0] pool,
    input logic [                            MAX_WAYS-1:0] pin,
    input logic [                 MAX_PARTS*(WAY_W+1)-1:0] min_ways,
    input logic [                           MAX_PARTS-1:0] part_auto,
    input logic                                            epoch_end,
    input logic [UMON_SLOTS*UMON_COUNTERS*UMON_CNT_W-1:0] count,
    input logic [                  MAX_PARTS*MAX_WAYS-1:0] active,

    // engine outputs
    output logic                          alloc_busy,
    output logic                          alloc_err,
    output logic                          epoch_irq,
    output logic                          alloc_commit,
    output logic [         MAX_PARTS-1:0] alloc_part_sel,
    output logic [MAX_PARTS*MAX_WAYS-1:0] alloc_mask
);

  sbk_umon_if umon ();
  sbk_mask_if mask ();

  // snapshot inputs
  assign umon.bind_enable = bind_enable;
  assign umon.bind_part = bind_part;
  assign umon.auto_alloc = auto_alloc;
  assign umon.pool = pool;
  assign umon.pin = pin;
  assign umon.min_ways = min_ways;
  assign umon.part_auto = part_auto;
  assign umon.epoch_end = epoch_end;
  assign umon.count = count;
  assign mask.active = active;

  // signals of other units, held quiet
  assign umon.bind_write = '0;
  assign umon.epoch_len = '0;
  assign umon.read_slot = '0;
  assign umon.read_index = '0;
  assign umon.read_data = '0;
  assign mask.shadow_write = 1'b0;
  assign mask.shadow_part = '0;
  assign mask.shadow_data = '0;
  assign mask.commit = 1'b0;
  assign mask.shadow = '0;

  // engine outputs
  assign alloc_busy = umon.alloc_busy;
  assign alloc_err = umon.alloc_err;
  assign epoch_irq = umon.epoch_irq;
  assign alloc_commit = mask.alloc_commit;
  assign alloc_part_sel = mask.alloc_part_sel;
  assign alloc_mask = mask.alloc_mask;

  sbk_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .umon (umon),
      .mask (mask)
  );

endmodule
