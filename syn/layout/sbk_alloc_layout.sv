module sbk_alloc_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // monitor side
    input  logic [UMON_SLOTS-1:0]                                    umon_bind_enable,
    input  logic [UMON_SLOTS-1:0][       PART_W-1:0]                 umon_bind_part,
    input  logic                                                     umon_auto_alloc,
    input  logic [  MAX_WAYS-1:0]                                    umon_pool,
    input  logic [  MAX_WAYS-1:0]                                    umon_pin,
    input  logic [ MAX_PARTS-1:0][          WAY_W:0]                 umon_min_ways,
    input  logic [ MAX_PARTS-1:0]                                    umon_part_auto,
    input  logic                                                     umon_epoch_end,
    input  logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] umon_count,
    output logic                                                     umon_alloc_busy,
    output logic                                                     umon_alloc_err,
    output logic                                                     umon_epoch_irq,

    // mask table side
    output logic                               mask_alloc_commit,
    output logic [MAX_PARTS-1:0]               mask_alloc_part_sel,
    output logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask_alloc_mask,
    input  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask_active
);

  sbk_umon_if umon ();
  sbk_mask_if mask ();

  assign umon.bind_enable    = umon_bind_enable;
  assign umon.bind_part      = umon_bind_part;
  assign umon.auto_alloc     = umon_auto_alloc;
  assign umon.pool           = umon_pool;
  assign umon.pin            = umon_pin;
  assign umon.min_ways       = umon_min_ways;
  assign umon.part_auto      = umon_part_auto;
  assign umon.epoch_end      = umon_epoch_end;
  assign umon.count          = umon_count;
  assign umon_alloc_busy     = umon.alloc_busy;
  assign umon_alloc_err      = umon.alloc_err;
  assign umon_epoch_irq      = umon.epoch_irq;

  assign mask_alloc_commit   = mask.alloc_commit;
  assign mask_alloc_part_sel = mask.alloc_part_sel;
  assign mask_alloc_mask     = mask.alloc_mask;
  assign mask.active         = mask_active;

  sbk_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .umon (umon),
      .mask (mask)
  );

endmodule
