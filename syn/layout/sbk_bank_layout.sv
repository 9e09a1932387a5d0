module sbk_bank_layout
  import sbk_pkg::*;
#(
    parameter int unsigned BANK_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned MSHRS_PER_BANK = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // settings
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,
    input logic [MAX_PARTS-1:0][    MSHR_W:0] cfg_quota,
    input logic [  NUM_PORTS:0][WEIGHT_W-1:0] cfg_weight,
    input logic [     MSHR_W:0]               cfg_pf_reserve,
    input logic [MAX_PARTS-1:0][    MSHR_W:0] cfg_pf_mshr_max,

    // arbiter winner into stage A
    input  logic                 req_valid,
    input  logic     [SRC_W-1:0] req_src,
    input  sbk_req_t             req_req,
    output logic                 req_ready,

    // stage D outcome and engine results
    output sbk_dres_t    stat_dres,
    output sbk_wake_t    stat_wake,
    output sbk_eng_rsp_t stat_eng,
    output logic         stat_init_done,

    // fill requester
    output logic     fill_q_valid,
    output sbk_req_t fill_q_req,
    input  logic     fill_q_issue,

    // correction requester
    output logic     correct_q_valid,
    output sbk_req_t correct_q_req,
    input  logic     correct_q_issue,

    // write buffer read
    output logic [    PORT_W-1:0] wbuf_rd_port,
    output logic [   WSLOT_W-1:0] wbuf_rd_slot,
    input  logic [    LINE_W-1:0] wbuf_rd_data,
    input  logic [LINE_BYTES-1:0] wbuf_rd_strb,

    // exclusive monitor
    output logic                   xmon_valid,
    output logic                   xmon_write,
    output logic                   xmon_excl,
    output logic [     PORT_W-1:0] xmon_port,
    output logic [     S_ID_W-1:0] xmon_axi_id,
    output logic [LINE_ADDR_W-1:0] xmon_line,
    output logic                   xmon_commit,
    output logic                   xmon_hold,
    output logic [     PORT_W-1:0] xmon_c_port,
    output logic [     S_ID_W-1:0] xmon_c_axi_id,
    output logic [LINE_ADDR_W-1:0] xmon_c_line,
    input  logic                   xmon_hit,

    // responses toward the ports
    output logic     rsp_valid,
    output sbk_rsp_t rsp_rsp,
    input  logic     rsp_ready,

    // fill reads through the master
    output logic                   fill_ar_valid,
    output logic [LINE_ADDR_W-1:0] fill_ar_line,
    output logic [     MSHR_W-1:0] fill_ar_mshr,
    input  logic                   fill_ar_ready,
    input  logic                   fill_r_valid,
    input  logic [     MSHR_W-1:0] fill_r_mshr,
    input  logic [ AXI_DATA_W-1:0] fill_r_data,
    input  logic                   fill_r_last,
    input  logic                   fill_r_err,
    input  logic [            1:0] fill_r_poison,

    // eviction buffer
    input  logic                               eb_grant_ready,
    input  logic          [          EB_W-1:0] eb_grant_idx,
    output logic                               eb_want,
    output logic                               eb_done,
    output logic                               eb_alloc,
    output sbk_eb_alloc_t                      eb_alloc_rec,
    output logic          [   LINE_ADDR_W-1:0] eb_lookup_line,
    input  logic                               eb_lookup_hit,
    input  logic          [          EB_W-1:0] eb_lookup_idx,
    input  logic                               eb_lookup_full,
    output logic                               eb_claim,
    output logic          [          EB_W-1:0] eb_claim_idx,
    output logic          [        MSHR_W-1:0] eb_claim_mshr,
    input  logic                               eb_fwd_valid,
    input  logic          [        MSHR_W-1:0] eb_fwd_mshr,
    input  logic          [        LINE_W-1:0] eb_fwd_data,
    input  logic          [WORDS_PER_LINE-1:0] eb_fwd_poison,
    output logic                               eb_data_valid,
    output sbk_eb_data_t                       eb_data,
    input  logic                               eb_data_ready,
    input  logic          [    EB_ENTRIES-1:0] eb_busy,

    // events
    output sbk_perf_evt_t evt_perf,
    output sbk_err_evt_t  evt_err
);

  sbk_cfg_if cfg ();
  sbk_bank_req_if req ();
  sbk_bank_stat_if stat ();
  sbk_queue_if fill_q ();
  sbk_queue_if correct_q ();
  sbk_wbuf_if wbuf ();
  sbk_xmon_if xmon ();
  sbk_rsp_if rsp ();
  sbk_fill_if fill ();
  sbk_eb_if eb ();
  sbk_evt_if evt ();

  assign req.valid       = req_valid;
  assign req.src         = req_src;
  assign req.req         = req_req;
  assign req_ready       = req.ready;

  assign stat_dres       = stat.dres;
  assign stat_wake       = stat.wake;
  assign stat_eng        = stat.eng;
  assign stat_init_done  = stat.init_done;

  assign fill_q_valid    = fill_q.valid;
  assign fill_q_req      = fill_q.req;
  assign fill_q.issue    = fill_q_issue;

  assign correct_q_valid = correct_q.valid;
  assign correct_q_req   = correct_q.req;
  assign correct_q.issue = correct_q_issue;

  assign wbuf_rd_port    = wbuf.rd_port;
  assign wbuf_rd_slot    = wbuf.rd_slot;
  assign wbuf.rd_data    = wbuf_rd_data;
  assign wbuf.rd_strb    = wbuf_rd_strb;

  assign xmon_valid      = xmon.valid;
  assign xmon_write      = xmon.write;
  assign xmon_excl       = xmon.excl;
  assign xmon_port       = xmon.port;
  assign xmon_axi_id     = xmon.axi_id;
  assign xmon_line       = xmon.line;
  assign xmon_commit     = xmon.commit;
  assign xmon_hold       = xmon.hold;
  assign xmon_c_port     = xmon.c_port;
  assign xmon_c_axi_id   = xmon.c_axi_id;
  assign xmon_c_line     = xmon.c_line;
  assign xmon.hit        = xmon_hit;

  assign rsp_valid       = rsp.valid;
  assign rsp_rsp         = rsp.rsp;
  assign rsp.ready       = rsp_ready;

  assign fill_ar_valid   = fill.ar_valid;
  assign fill_ar_line    = fill.ar_line;
  assign fill_ar_mshr    = fill.ar_mshr;
  assign fill.ar_ready   = fill_ar_ready;
  assign fill.r_valid    = fill_r_valid;
  assign fill.r_mshr     = fill_r_mshr;
  assign fill.r_data     = fill_r_data;
  assign fill.r_last     = fill_r_last;
  assign fill.r_err      = fill_r_err;
  assign fill.r_poison   = fill_r_poison;

  // the bank decides on the promise alone
  assign eb.grant_valid  = eb_grant_ready;
  assign eb.grant_ready  = eb_grant_ready;
  assign eb.grant_idx    = eb_grant_idx;
  assign eb_want         = eb.want;
  assign eb_done         = eb.done;
  assign eb_alloc        = eb.alloc;
  assign eb_alloc_rec    = eb.alloc_rec;
  assign eb_lookup_line  = eb.lookup_line;
  assign eb.lookup_hit   = eb_lookup_hit;
  assign eb.lookup_idx   = eb_lookup_idx;
  assign eb.lookup_full  = eb_lookup_full;
  assign eb_claim        = eb.claim;
  assign eb_claim_idx    = eb.claim_idx;
  assign eb_claim_mshr   = eb.claim_mshr;
  assign eb.fwd_valid    = eb_fwd_valid;
  assign eb.fwd_mshr     = eb_fwd_mshr;
  assign eb.fwd_data     = eb_fwd_data;
  assign eb.fwd_poison   = eb_fwd_poison;
  assign eb_data_valid   = eb.data_valid;
  assign eb_data         = eb.data;
  assign eb.data_ready   = eb_data_ready;
  assign eb.busy         = eb_busy;

  assign evt_perf        = evt.perf;
  assign evt_err         = evt.err;

  assign cfg.mask        = cfg_mask;
  assign cfg.quota       = cfg_quota;
  assign cfg.weight      = cfg_weight;
  assign cfg.pf_reserve  = cfg_pf_reserve;
  assign cfg.pf_mshr_max = cfg_pf_mshr_max;

  sbk_bank #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .stat     (stat),
      .fill_q   (fill_q),
      .correct_q(correct_q),
      .wbuf     (wbuf),
      .xmon     (xmon),
      .rsp      (rsp),
      .fill     (fill),
      .eb       (eb),
      .cfg      (cfg),
      .evt      (evt)
  );

endmodule
