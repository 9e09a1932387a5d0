// The engines and their queues with flat ports, so lint and synthesis lint can check them alone.
module tb_engine_flat
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic clean_busy,

    // bank side
    output logic         [NUM_BANKS-1:0] queue_valid,
    output sbk_req_t     [NUM_BANKS-1:0] queue_req,
    input  logic         [NUM_BANKS-1:0] queue_issue,
    input  sbk_dres_t    [NUM_BANKS-1:0] dres,
    input  sbk_wake_t    [NUM_BANKS-1:0] wake,
    input  sbk_eng_rsp_t [NUM_BANKS-1:0] rsp,

    // lock commands and status
    input  logic                  lock_cmd_valid,
    input  logic [           1:0] lock_cmd,
    input  logic [    PART_W-1:0] lock_part,
    input  logic [    ADDR_W-1:0] lock_start,
    input  logic [    ADDR_W-1:0] lock_end,
    output logic                  lock_busy,
    output logic                  lock_done,
    output logic                  lock_done_event,
    output logic [APB_DATA_W-1:0] lock_fail_count,

    // maintenance commands and status
    input  logic              maint_cmd_valid,
    input  logic [       1:0] maint_op,
    input  logic [       1:0] maint_scope,
    input  logic [PART_W-1:0] maint_part,
    input  logic [BANK_W-1:0] maint_bank,
    input  logic [ SET_W-1:0] maint_set,
    input  logic [ WAY_W-1:0] maint_way,
    input  logic [ADDR_W-1:0] maint_start,
    input  logic [ADDR_W-1:0] maint_end,
    output logic              maint_busy,
    output logic              maint_done,
    output logic              maint_done_event,

    // scrubber
    input  logic                  scrub_enable,
    input  logic [APB_DATA_W-1:0] scrub_interval,
    output logic                  scrub_busy
);

  sbk_engctl_if ctl ();
  sbk_eng_if lock_req[NUM_BANKS] ();
  sbk_eng_if maint_req[NUM_BANKS] ();
  sbk_eng_if scrub_req[NUM_BANKS] ();
  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_bank_stat_if stat[NUM_BANKS] ();

  assign ctl.lock_cmd_valid  = lock_cmd_valid;
  assign ctl.lock_cmd        = lock_cmd;
  assign ctl.lock_part       = lock_part;
  assign ctl.lock_start      = lock_start;
  assign ctl.lock_end        = lock_end;
  assign lock_busy           = ctl.lock_busy;
  assign lock_done           = ctl.lock_done;
  assign lock_done_event     = ctl.lock_done_event;
  assign lock_fail_count     = ctl.lock_fail_count;

  assign ctl.maint_cmd_valid = maint_cmd_valid;
  assign ctl.maint_op        = maint_op;
  assign ctl.maint_scope     = maint_scope;
  assign ctl.maint_part      = maint_part;
  assign ctl.maint_bank      = maint_bank;
  assign ctl.maint_set       = maint_set;
  assign ctl.maint_way       = maint_way;
  assign ctl.maint_start     = maint_start;
  assign ctl.maint_end       = maint_end;
  assign maint_busy          = ctl.maint_busy;
  assign maint_done          = ctl.maint_done;
  assign maint_done_event    = ctl.maint_done_event;

  assign ctl.scrub_enable    = scrub_enable;
  assign ctl.scrub_interval  = scrub_interval;
  assign scrub_busy          = ctl.scrub_busy;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign stat[b].dres      = dres[b];
    assign stat[b].wake      = wake[b];
    assign stat[b].eng       = rsp[b];
    assign stat[b].init_done = init_done;
    assign engine_q[b].issue = queue_issue[b];
    assign queue_valid[b]    = engine_q[b].valid;
    assign queue_req[b]      = engine_q[b].req;

    sbk_eng_queue u_queue (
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
      .rsp      (rsp)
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
      .rsp       (rsp),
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
      .rsp      (rsp)
  );

endmodule
