module sbk_regs_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS         = 4,
    parameter int unsigned NUM_WAYS          = 16,
    parameter int unsigned MSHRS_PER_BANK    = 16,
    parameter int unsigned UMON_SAMPLED_SETS = 32,
    parameter int unsigned NUM_PARTITIONS    = 16,
    parameter int unsigned PF_STREAMS        = 8,
    parameter int unsigned NUM_EVT_SOURCES   = NUM_BANKS + 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // configuration
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // settings to the units
    output logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,
    output logic [MAX_PARTS-1:0][    MSHR_W:0] cfg_quota,
    output logic [  NUM_PORTS:0][WEIGHT_W-1:0] cfg_weight,
    output logic [     MSHR_W:0]               cfg_pf_reserve,
    output logic [MAX_PARTS-1:0][    MSHR_W:0] cfg_pf_mshr_max,

    // allocation engine commit
    input  logic                               mask_alloc_commit,
    input  logic [MAX_PARTS-1:0]               mask_alloc_part_sel,
    input  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask_alloc_mask,
    output logic [MAX_PARTS-1:0][MAX_WAYS-1:0] mask_active,

    // utility monitors and allocation engine
    output logic [  UMON_SLOTS-1:0]             umon_bind_enable,
    output logic [  UMON_SLOTS-1:0][PART_W-1:0] umon_bind_part,
    output logic [  UMON_SLOTS-1:0]             umon_bind_write,
    output logic [  APB_DATA_W-1:0]             umon_epoch_len,
    output logic                                umon_auto_alloc,
    output logic [    MAX_WAYS-1:0]             umon_pool,
    output logic [    MAX_WAYS-1:0]             umon_pin,
    output logic [   MAX_PARTS-1:0][   WAY_W:0] umon_min_ways,
    output logic [   MAX_PARTS-1:0]             umon_part_auto,
    output logic [ UMON_SLOT_W-1:0]             umon_read_slot,
    output logic [UMON_INDEX_W-1:0]             umon_read_index,
    input  logic [  UMON_CNT_W-1:0]             umon_read_data,
    input  logic                                umon_alloc_busy,
    input  logic                                umon_alloc_err,
    input  logic                                umon_epoch_irq,

    // engine commands and status
    output logic                  ctl_lock_cmd_valid,
    output logic [           1:0] ctl_lock_cmd,
    output logic [    PART_W-1:0] ctl_lock_part,
    output logic [    ADDR_W-1:0] ctl_lock_start,
    output logic [    ADDR_W-1:0] ctl_lock_end,
    input  logic                  ctl_lock_busy,
    input  logic                  ctl_lock_done,
    input  logic                  ctl_lock_done_event,
    input  logic [APB_DATA_W-1:0] ctl_lock_fail_count,
    output logic                  ctl_maint_cmd_valid,
    output logic [           1:0] ctl_maint_op,
    output logic [           1:0] ctl_maint_scope,
    output logic [    PART_W-1:0] ctl_maint_part,
    output logic [    BANK_W-1:0] ctl_maint_bank,
    output logic [     SET_W-1:0] ctl_maint_set,
    output logic [     WAY_W-1:0] ctl_maint_way,
    output logic [    ADDR_W-1:0] ctl_maint_start,
    output logic [    ADDR_W-1:0] ctl_maint_end,
    input  logic                  ctl_maint_busy,
    input  logic                  ctl_maint_done,
    input  logic                  ctl_maint_done_event,
    output logic                  ctl_scrub_enable,
    output logic [APB_DATA_W-1:0] ctl_scrub_interval,
    input  logic                  ctl_scrub_busy,

    // prefetcher settings, levels and counters
    output logic                                      pfctl_enable,
    output logic [PF_THRESHOLD_W-1:0]                 pfctl_high,
    output logic [PF_THRESHOLD_W-1:0]                 pfctl_low,
    output logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_min_level,
    output logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_max_level,
    output logic                                      pfctl_cnt_clear,
    input  logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_level,
    output logic [          PART_W:0]                 pfctl_read_index,
    input  logic [    APB_DATA_W-1:0]                 pfctl_read_data,

    // events of the banks, the master and the front end
    input sbk_perf_evt_t [NUM_EVT_SOURCES-1:0] evt_perf,
    input sbk_err_evt_t  [NUM_EVT_SOURCES-2:0] evt_err,
    input sbk_err_evt_t                        evt_part_err,

    // interrupts
    output logic irq_err,
    output logic irq_epoch,
    output logic irq_done
);

  sbk_apb_if apb ();
  sbk_cfg_if cfg ();
  sbk_mask_if mask ();
  sbk_umon_if umon ();
  sbk_engctl_if ctl ();
  sbk_pfctl_if pfctl ();
  sbk_evt_if evt[NUM_EVT_SOURCES] ();

  assign apb.paddr            = paddr;
  assign apb.psel             = psel;
  assign apb.penable          = penable;
  assign apb.pwrite           = pwrite;
  assign apb.pwdata           = pwdata;
  assign apb.pstrb            = pstrb;
  assign apb.pprot            = pprot;
  assign pready               = apb.pready;
  assign prdata               = apb.prdata;
  assign pslverr              = apb.pslverr;

  assign cfg_mask             = cfg.mask;
  assign cfg_quota            = cfg.quota;
  assign cfg_weight           = cfg.weight;
  assign cfg_pf_reserve       = cfg.pf_reserve;
  assign cfg_pf_mshr_max      = cfg.pf_mshr_max;

  assign mask.alloc_commit    = mask_alloc_commit;
  assign mask.alloc_part_sel  = mask_alloc_part_sel;
  assign mask.alloc_mask      = mask_alloc_mask;
  assign mask_active          = mask.active;

  assign umon_bind_enable     = umon.bind_enable;
  assign umon_bind_part       = umon.bind_part;
  assign umon_bind_write      = umon.bind_write;
  assign umon_epoch_len       = umon.epoch_len;
  assign umon_auto_alloc      = umon.auto_alloc;
  assign umon_pool            = umon.pool;
  assign umon_pin             = umon.pin;
  assign umon_min_ways        = umon.min_ways;
  assign umon_part_auto       = umon.part_auto;
  assign umon_read_slot       = umon.read_slot;
  assign umon_read_index      = umon.read_index;
  assign umon.read_data       = umon_read_data;
  assign umon.alloc_busy      = umon_alloc_busy;
  assign umon.alloc_err       = umon_alloc_err;
  assign umon.epoch_irq       = umon_epoch_irq;

  assign ctl_lock_cmd_valid   = ctl.lock_cmd_valid;
  assign ctl_lock_cmd         = ctl.lock_cmd;
  assign ctl_lock_part        = ctl.lock_part;
  assign ctl_lock_start       = ctl.lock_start;
  assign ctl_lock_end         = ctl.lock_end;
  assign ctl.lock_busy        = ctl_lock_busy;
  assign ctl.lock_done        = ctl_lock_done;
  assign ctl.lock_done_event  = ctl_lock_done_event;
  assign ctl.lock_fail_count  = ctl_lock_fail_count;
  assign ctl_maint_cmd_valid  = ctl.maint_cmd_valid;
  assign ctl_maint_op         = ctl.maint_op;
  assign ctl_maint_scope      = ctl.maint_scope;
  assign ctl_maint_part       = ctl.maint_part;
  assign ctl_maint_bank       = ctl.maint_bank;
  assign ctl_maint_set        = ctl.maint_set;
  assign ctl_maint_way        = ctl.maint_way;
  assign ctl_maint_start      = ctl.maint_start;
  assign ctl_maint_end        = ctl.maint_end;
  assign ctl.maint_busy       = ctl_maint_busy;
  assign ctl.maint_done       = ctl_maint_done;
  assign ctl.maint_done_event = ctl_maint_done_event;
  assign ctl_scrub_enable     = ctl.scrub_enable;
  assign ctl_scrub_interval   = ctl.scrub_interval;
  assign ctl.scrub_busy       = ctl_scrub_busy;

  assign pfctl_enable         = pfctl.enable;
  assign pfctl_high           = pfctl.high;
  assign pfctl_low            = pfctl.low;
  assign pfctl_min_level      = pfctl.min_level;
  assign pfctl_max_level      = pfctl.max_level;
  assign pfctl_cnt_clear      = pfctl.cnt_clear;
  assign pfctl.level          = pfctl_level;
  assign pfctl_read_index     = pfctl.read_index;
  assign pfctl.read_data      = pfctl_read_data;

  for (genvar source = 0; source < NUM_EVT_SOURCES; source++) begin : g_evt
    assign evt[source].perf = evt_perf[source];
  end

  // The front end's partition error arrives later in the cycle than the registered events, so it
  // has a port of its own with its own budget. It stays the last source.
  for (genvar source = 0; source < NUM_EVT_SOURCES - 1; source++) begin : g_err
    assign evt[source].err = evt_err[source];
  end
  assign evt[NUM_EVT_SOURCES-1].err = evt_part_err;

  sbk_regs #(
      .NUM_BANKS        (NUM_BANKS),
      .NUM_WAYS         (NUM_WAYS),
      .MSHRS_PER_BANK   (MSHRS_PER_BANK),
      .UMON_SAMPLED_SETS(UMON_SAMPLED_SETS),
      .NUM_PARTITIONS   (NUM_PARTITIONS),
      .PF_STREAMS       (PF_STREAMS),
      .NUM_EVT_SOURCES  (NUM_EVT_SOURCES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .apb      (apb),
      .cfg      (cfg),
      .mask     (mask),
      .umon     (umon),
      .ctl      (ctl),
      .pfctl    (pfctl),
      .evt      (evt),
      .irq_err  (irq_err),
      .irq_epoch(irq_epoch),
      .irq_done (irq_done)
  );

  sbk_mask #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (mask),
      .cfg  (cfg)
  );

endmodule
