module sbk_frontend_shared_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // port queues, by bank
    input  logic     [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_valid,
    input  sbk_req_t [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_req,
    output logic     [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_issue,
    input  logic     [  NUM_PORTS:0][ WEIGHT_W-1:0] cfg_weight,

    // engine input and the banks' own requesters
    input  logic     [NUM_BANKS-1:0] engine_q_valid,
    input  sbk_req_t [NUM_BANKS-1:0] engine_q_req,
    output logic     [NUM_BANKS-1:0] engine_q_issue,
    input  logic     [NUM_BANKS-1:0] fill_q_valid,
    input  sbk_req_t [NUM_BANKS-1:0] fill_q_req,
    output logic     [NUM_BANKS-1:0] fill_q_issue,
    input  logic     [NUM_BANKS-1:0] correct_q_valid,
    input  sbk_req_t [NUM_BANKS-1:0] correct_q_req,
    output logic     [NUM_BANKS-1:0] correct_q_issue,
    input  logic     [NUM_BANKS-1:0] pf_q_valid,
    input  sbk_req_t [NUM_BANKS-1:0] pf_q_req,
    output logic     [NUM_BANKS-1:0] pf_q_issue,

    // arbiter winners into stage A
    output logic     [NUM_BANKS-1:0]            bank_req_valid,
    output logic     [NUM_BANKS-1:0][SRC_W-1:0] bank_req_src,
    output sbk_req_t [NUM_BANKS-1:0]            bank_req_req,
    input  logic     [NUM_BANKS-1:0]            bank_req_ready,

    // responses toward the ports
    input  logic     [NUM_BANKS-1:0] bank_rsp_valid,
    input  sbk_rsp_t [NUM_BANKS-1:0] bank_rsp_rsp,
    output logic     [NUM_BANKS-1:0] bank_rsp_ready,
    input  logic                     eb_rsp_valid,
    input  sbk_rsp_t                 eb_rsp_rsp,
    output logic                     eb_rsp_ready,
    output logic     [NUM_PORTS-1:0] port_rsp_valid,
    output sbk_rsp_t [NUM_PORTS-1:0] port_rsp,

    // exclusive monitor, by bank
    input  logic [NUM_BANKS-1:0]                  xmon_valid,
    input  logic [NUM_BANKS-1:0]                  xmon_write,
    input  logic [NUM_BANKS-1:0]                  xmon_excl,
    input  logic [NUM_BANKS-1:0][     PORT_W-1:0] xmon_port,
    input  logic [NUM_BANKS-1:0][     S_ID_W-1:0] xmon_axi_id,
    input  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] xmon_line,
    input  logic [NUM_BANKS-1:0]                  xmon_commit,
    input  logic [NUM_BANKS-1:0]                  xmon_hold,
    input  logic [NUM_BANKS-1:0][     PORT_W-1:0] xmon_c_port,
    input  logic [NUM_BANKS-1:0][     S_ID_W-1:0] xmon_c_axi_id,
    input  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] xmon_c_line,
    output logic [NUM_BANKS-1:0]                  xmon_hit,

    // partition errors of the ports and their event toward the register block
    input  logic         [NUM_PORTS-1:0]                  err_valid,
    input  logic         [NUM_PORTS-1:0][LINE_ADDR_W-1:0] err_line,
    output logic         [NUM_PORTS-1:0]                  err_ready,
    output sbk_err_evt_t                                  evt_part_err,

    // init flags of the banks and the directory slices, and their AND
    input  logic [NUM_BANKS-1:0] init_flag_bank,
    input  logic [NUM_BANKS-1:0] init_flag_directory,
    output logic                 init_all
);

  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_queue_if fill_q[NUM_BANKS] ();
  sbk_queue_if correct_q[NUM_BANKS] ();
  sbk_queue_if pf_q[NUM_BANKS] ();
  sbk_bank_req_if bank_req[NUM_BANKS] ();
  sbk_rsp_if bank_rsp[NUM_BANKS] ();
  sbk_rsp_if eb_rsp ();
  sbk_xmon_if xmon[NUM_BANKS] ();
  sbk_evt_if evt ();

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign engine_q[b].valid  = engine_q_valid[b];
    assign engine_q[b].req    = engine_q_req[b];
    assign engine_q_issue[b]  = engine_q[b].issue;
    assign fill_q[b].valid    = fill_q_valid[b];
    assign fill_q[b].req      = fill_q_req[b];
    assign fill_q_issue[b]    = fill_q[b].issue;
    assign correct_q[b].valid = correct_q_valid[b];
    assign correct_q[b].req   = correct_q_req[b];
    assign correct_q_issue[b] = correct_q[b].issue;
    assign pf_q[b].valid      = pf_q_valid[b];
    assign pf_q[b].req        = pf_q_req[b];
    assign pf_q_issue[b]      = pf_q[b].issue;

    assign bank_req_valid[b]  = bank_req[b].valid;
    assign bank_req_src[b]    = bank_req[b].src;
    assign bank_req_req[b]    = bank_req[b].req;
    assign bank_req[b].ready  = bank_req_ready[b];

    assign bank_rsp[b].valid  = bank_rsp_valid[b];
    assign bank_rsp[b].rsp    = bank_rsp_rsp[b];
    assign bank_rsp_ready[b]  = bank_rsp[b].ready;

    assign xmon[b].valid      = xmon_valid[b];
    assign xmon[b].write      = xmon_write[b];
    assign xmon[b].excl       = xmon_excl[b];
    assign xmon[b].port       = xmon_port[b];
    assign xmon[b].axi_id     = xmon_axi_id[b];
    assign xmon[b].line       = xmon_line[b];
    assign xmon[b].commit     = xmon_commit[b];
    assign xmon[b].hold       = xmon_hold[b];
    assign xmon[b].c_port     = xmon_c_port[b];
    assign xmon[b].c_axi_id   = xmon_c_axi_id[b];
    assign xmon[b].c_line     = xmon_c_line[b];
    assign xmon_hit[b]        = xmon[b].hit;
  end

  assign eb_rsp.valid = eb_rsp_valid;
  assign eb_rsp.rsp   = eb_rsp_rsp;
  assign eb_rsp_ready = eb_rsp.ready;
  assign evt_part_err = evt.err;

  sbk_frontend_shared #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_shared (
      .clk                (clk),
      .rst_n              (rst_n),
      .engine_q           (engine_q),
      .fill_q             (fill_q),
      .correct_q          (correct_q),
      .pf_q               (pf_q),
      .bank_req           (bank_req),
      .bank_rsp           (bank_rsp),
      .eb_rsp             (eb_rsp),
      .xmon               (xmon),
      .evt                (evt),
      .queue_valid        (queue_valid),
      .queue_req          (queue_req),
      .queue_issue        (queue_issue),
      .weight             (cfg_weight),
      .port_rsp_valid     (port_rsp_valid),
      .port_rsp           (port_rsp),
      .err_valid          (err_valid),
      .err_line           (err_line),
      .err_ready          (err_ready),
      .bank_init_done     (init_flag_bank),
      .directory_init_done(init_flag_directory),
      .init_done          (init_all)
  );

endmodule
