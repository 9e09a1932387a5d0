module sbk_engines_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS          = 4,
    parameter int unsigned NUM_WAYS           = 16,
    parameter int unsigned NUM_PARTITIONS     = 16,
    parameter int unsigned ENGINE_QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic clean_busy,

    // commands and status from and to the register block
    input  logic                  ctl_lock_cmd_valid,
    input  logic [           1:0] ctl_lock_cmd,
    input  logic [    PART_W-1:0] ctl_lock_part,
    input  logic [    ADDR_W-1:0] ctl_lock_start,
    input  logic [    ADDR_W-1:0] ctl_lock_end,
    output logic                  ctl_lock_busy,
    output logic                  ctl_lock_done,
    output logic                  ctl_lock_done_event,
    output logic [APB_DATA_W-1:0] ctl_lock_fail_count,
    input  logic                  ctl_maint_cmd_valid,
    input  logic [           1:0] ctl_maint_op,
    input  logic [           1:0] ctl_maint_scope,
    input  logic [    PART_W-1:0] ctl_maint_part,
    input  logic [    BANK_W-1:0] ctl_maint_bank,
    input  logic [     SET_W-1:0] ctl_maint_set,
    input  logic [     WAY_W-1:0] ctl_maint_way,
    input  logic [    ADDR_W-1:0] ctl_maint_start,
    input  logic [    ADDR_W-1:0] ctl_maint_end,
    output logic                  ctl_maint_busy,
    output logic                  ctl_maint_done,
    output logic                  ctl_maint_done_event,
    input  logic                  ctl_scrub_enable,
    input  logic [APB_DATA_W-1:0] ctl_scrub_interval,
    output logic                  ctl_scrub_busy,

    // engine input of each bank
    output logic     [NUM_BANKS-1:0] engine_q_valid,
    output sbk_req_t [NUM_BANKS-1:0] engine_q_req,
    input  logic     [NUM_BANKS-1:0] engine_q_issue,

    // stage D outcome and results of each bank
    input sbk_dres_t    [NUM_BANKS-1:0] stat_dres,
    input sbk_wake_t    [NUM_BANKS-1:0] stat_wake,
    input sbk_eng_rsp_t [NUM_BANKS-1:0] stat_eng,
    input logic         [NUM_BANKS-1:0] stat_init_done
);

  sbk_engctl_if ctl ();
  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_bank_stat_if stat[NUM_BANKS] ();
  sbk_eng_if lock_req[NUM_BANKS] ();
  sbk_eng_if maint_req[NUM_BANKS] ();
  sbk_eng_if scrub_req[NUM_BANKS] ();

  assign ctl.lock_cmd_valid   = ctl_lock_cmd_valid;
  assign ctl.lock_cmd         = ctl_lock_cmd;
  assign ctl.lock_part        = ctl_lock_part;
  assign ctl.lock_start       = ctl_lock_start;
  assign ctl.lock_end         = ctl_lock_end;
  assign ctl_lock_busy        = ctl.lock_busy;
  assign ctl_lock_done        = ctl.lock_done;
  assign ctl_lock_done_event  = ctl.lock_done_event;
  assign ctl_lock_fail_count  = ctl.lock_fail_count;
  assign ctl.maint_cmd_valid  = ctl_maint_cmd_valid;
  assign ctl.maint_op         = ctl_maint_op;
  assign ctl.maint_scope      = ctl_maint_scope;
  assign ctl.maint_part       = ctl_maint_part;
  assign ctl.maint_bank       = ctl_maint_bank;
  assign ctl.maint_set        = ctl_maint_set;
  assign ctl.maint_way        = ctl_maint_way;
  assign ctl.maint_start      = ctl_maint_start;
  assign ctl.maint_end        = ctl_maint_end;
  assign ctl_maint_busy       = ctl.maint_busy;
  assign ctl_maint_done       = ctl.maint_done;
  assign ctl_maint_done_event = ctl.maint_done_event;
  assign ctl.scrub_enable     = ctl_scrub_enable;
  assign ctl.scrub_interval   = ctl_scrub_interval;
  assign ctl_scrub_busy       = ctl.scrub_busy;

  // one engine queue per bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign engine_q_valid[b] = engine_q[b].valid;
    assign engine_q_req[b]   = engine_q[b].req;
    assign engine_q[b].issue = engine_q_issue[b];

    assign stat[b].dres      = stat_dres[b];
    assign stat[b].wake      = stat_wake[b];
    assign stat[b].eng       = stat_eng[b];
    assign stat[b].init_done = stat_init_done[b];

    sbk_eng_queue #(
        .DEPTH(ENGINE_QUEUE_DEPTH)
    ) u_eng_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .lock    (lock_req[b]),
        .maint   (maint_req[b]),
        .scrub   (scrub_req[b]),
        .engine_q(engine_q[b]),
        .stat    (stat[b])
    );
  end

  sbk_lock #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_lock (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (ctl),
      .req      (lock_req),
      .rsp      (stat_eng)
  );

  sbk_maint #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_maint (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .ctl       (ctl),
      .req       (maint_req),
      .rsp       (stat_eng),
      .clean_busy(clean_busy)
  );

  sbk_scrub #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_WAYS (NUM_WAYS)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (ctl),
      .req      (scrub_req),
      .rsp      (stat_eng)
  );

endmodule
