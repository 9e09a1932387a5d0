module sbk_evict_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_done,
    output logic clean_busy,

    // eviction buffer, one view per bank
    output logic          [NUM_BANKS-1:0]                     eb_grant_valid,
    output logic          [NUM_BANKS-1:0][          EB_W-1:0] eb_grant_idx,
    output logic          [NUM_BANKS-1:0]                     eb_grant_ready,
    input  logic          [NUM_BANKS-1:0]                     eb_want,
    input  logic          [NUM_BANKS-1:0]                     eb_done,
    input  logic          [NUM_BANKS-1:0]                     eb_alloc,
    input  sbk_eb_alloc_t [NUM_BANKS-1:0]                     eb_alloc_rec,
    input  logic          [NUM_BANKS-1:0][   LINE_ADDR_W-1:0] eb_lookup_line,
    output logic          [NUM_BANKS-1:0]                     eb_lookup_hit,
    output logic          [NUM_BANKS-1:0][          EB_W-1:0] eb_lookup_idx,
    output logic          [NUM_BANKS-1:0]                     eb_lookup_full,
    input  logic          [NUM_BANKS-1:0]                     eb_claim,
    input  logic          [NUM_BANKS-1:0][          EB_W-1:0] eb_claim_idx,
    input  logic          [NUM_BANKS-1:0][        MSHR_W-1:0] eb_claim_mshr,
    output logic          [NUM_BANKS-1:0]                     eb_fwd_valid,
    output logic          [NUM_BANKS-1:0][        MSHR_W-1:0] eb_fwd_mshr,
    output logic          [NUM_BANKS-1:0][        LINE_W-1:0] eb_fwd_data,
    output logic          [NUM_BANKS-1:0][WORDS_PER_LINE-1:0] eb_fwd_poison,
    input  logic          [NUM_BANKS-1:0]                     eb_data_valid,
    input  sbk_eb_data_t  [NUM_BANKS-1:0]                     eb_data,
    output logic          [NUM_BANKS-1:0]                     eb_data_ready,
    output logic          [NUM_BANKS-1:0][    EB_ENTRIES-1:0] eb_busy,

    // write completions toward the ports
    output logic     wdone_valid,
    output sbk_rsp_t wdone_rsp,
    input  logic     wdone_ready,

    // fill reads, by bank
    input  logic [NUM_BANKS-1:0]                  fill_ar_valid,
    input  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] fill_ar_line,
    input  logic [NUM_BANKS-1:0][     MSHR_W-1:0] fill_ar_mshr,
    output logic [NUM_BANKS-1:0]                  fill_ar_ready,
    output logic [NUM_BANKS-1:0]                  fill_r_valid,
    output logic [NUM_BANKS-1:0][     MSHR_W-1:0] fill_r_mshr,
    output logic [NUM_BANKS-1:0][ AXI_DATA_W-1:0] fill_r_data,
    output logic [NUM_BANKS-1:0]                  fill_r_last,
    output logic [NUM_BANKS-1:0]                  fill_r_err,
    output logic [NUM_BANKS-1:0][            1:0] fill_r_poison,

    // master
    output logic                  m_awvalid,
    output logic [    M_ID_W-1:0] m_awid,
    output logic [    ADDR_W-1:0] m_awaddr,
    output logic [           7:0] m_awlen,
    output logic [           2:0] m_awsize,
    output logic [           1:0] m_awburst,
    output logic                  m_awlock,
    output logic [           3:0] m_awcache,
    output logic [           2:0] m_awprot,
    output logic [           3:0] m_awqos,
    input  logic                  m_awready,
    output logic                  m_wvalid,
    output logic [AXI_DATA_W-1:0] m_wdata,
    output logic [AXI_STRB_W-1:0] m_wstrb,
    output logic                  m_wlast,
    input  logic                  m_wready,
    input  logic                  m_bvalid,
    input  logic [    M_ID_W-1:0] m_bid,
    input  logic [           1:0] m_bresp,
    output logic                  m_bready,
    output logic                  m_arvalid,
    output logic [    M_ID_W-1:0] m_arid,
    output logic [    ADDR_W-1:0] m_araddr,
    output logic [           7:0] m_arlen,
    output logic [           2:0] m_arsize,
    output logic [           1:0] m_arburst,
    output logic                  m_arlock,
    output logic [           3:0] m_arcache,
    output logic [           2:0] m_arprot,
    output logic [           3:0] m_arqos,
    input  logic                  m_arready,
    input  logic                  m_rvalid,
    input  logic [    M_ID_W-1:0] m_rid,
    input  logic [AXI_DATA_W-1:0] m_rdata,
    input  logic [           1:0] m_rresp,
    input  logic                  m_rlast,
    output logic                  m_rready,

    // events
    output sbk_perf_evt_t evt_perf,
    output sbk_err_evt_t  evt_err
);

  sbk_wb_if wb ();
  sbk_eb_if eb[NUM_BANKS] ();
  sbk_rsp_if wdone ();
  sbk_fill_if fill[NUM_BANKS] ();
  sbk_axi_if #(
      .ID_W  (M_ID_W),
      .USER_W(1)
  ) m_axi ();
  sbk_evt_if evt ();

  for (genvar i = 0; i < NUM_BANKS; i++) begin : g_eb_view
    assign eb_grant_valid[i] = eb[i].grant_valid;
    assign eb_grant_idx[i]   = eb[i].grant_idx;
    assign eb_grant_ready[i] = eb[i].grant_ready;
    assign eb[i].want        = eb_want[i];
    assign eb[i].done        = eb_done[i];
    assign eb[i].alloc       = eb_alloc[i];
    assign eb[i].alloc_rec   = eb_alloc_rec[i];
    assign eb[i].lookup_line = eb_lookup_line[i];
    assign eb_lookup_hit[i]  = eb[i].lookup_hit;
    assign eb_lookup_idx[i]  = eb[i].lookup_idx;
    assign eb_lookup_full[i] = eb[i].lookup_full;
    assign eb[i].claim       = eb_claim[i];
    assign eb[i].claim_idx   = eb_claim_idx[i];
    assign eb[i].claim_mshr  = eb_claim_mshr[i];
    assign eb_fwd_valid[i]   = eb[i].fwd_valid;
    assign eb_fwd_mshr[i]    = eb[i].fwd_mshr;
    assign eb_fwd_data[i]    = eb[i].fwd_data;
    assign eb_fwd_poison[i]  = eb[i].fwd_poison;
    assign eb[i].data_valid  = eb_data_valid[i];
    assign eb[i].data        = eb_data[i];
    assign eb_data_ready[i]  = eb[i].data_ready;
    assign eb_busy[i]        = eb[i].busy;
  end

  assign wdone_valid = wdone.valid;
  assign wdone_rsp   = wdone.rsp;
  assign wdone.ready = wdone_ready;

  for (genvar i = 0; i < NUM_BANKS; i++) begin : g_fill_view
    assign fill[i].ar_valid = fill_ar_valid[i];
    assign fill[i].ar_line  = fill_ar_line[i];
    assign fill[i].ar_mshr  = fill_ar_mshr[i];
    assign fill_ar_ready[i] = fill[i].ar_ready;
    assign fill_r_valid[i]  = fill[i].r_valid;
    assign fill_r_mshr[i]   = fill[i].r_mshr;
    assign fill_r_data[i]   = fill[i].r_data;
    assign fill_r_last[i]   = fill[i].r_last;
    assign fill_r_err[i]    = fill[i].r_err;
    assign fill_r_poison[i] = fill[i].r_poison;
  end

  assign m_awvalid     = m_axi.awvalid;
  assign m_awid        = m_axi.awid;
  assign m_awaddr      = m_axi.awaddr;
  assign m_awlen       = m_axi.awlen;
  assign m_awsize      = m_axi.awsize;
  assign m_awburst     = m_axi.awburst;
  assign m_awlock      = m_axi.awlock;
  assign m_awcache     = m_axi.awcache;
  assign m_awprot      = m_axi.awprot;
  assign m_awqos       = m_axi.awqos;
  assign m_axi.awready = m_awready;
  assign m_wvalid      = m_axi.wvalid;
  assign m_wdata       = m_axi.wdata;
  assign m_wstrb       = m_axi.wstrb;
  assign m_wlast       = m_axi.wlast;
  assign m_axi.wready  = m_wready;
  assign m_axi.bvalid  = m_bvalid;
  assign m_axi.bid     = m_bid;
  assign m_axi.bresp   = m_bresp;
  assign m_bready      = m_axi.bready;
  assign m_arvalid     = m_axi.arvalid;
  assign m_arid        = m_axi.arid;
  assign m_araddr      = m_axi.araddr;
  assign m_arlen       = m_axi.arlen;
  assign m_arsize      = m_axi.arsize;
  assign m_arburst     = m_axi.arburst;
  assign m_arlock      = m_axi.arlock;
  assign m_arcache     = m_axi.arcache;
  assign m_arprot      = m_axi.arprot;
  assign m_arqos       = m_axi.arqos;
  assign m_axi.arready = m_arready;
  assign m_axi.rvalid  = m_rvalid;
  assign m_axi.rid     = m_rid;
  assign m_axi.rdata   = m_rdata;
  assign m_axi.rresp   = m_rresp;
  assign m_axi.rlast   = m_rlast;
  assign m_rready      = m_axi.rready;

  assign evt_perf      = evt.perf;
  assign evt_err       = evt.err;

  sbk_evict #(
      .NUM_BANKS(NUM_BANKS)
  ) u_evict (
      .clk       (clk),
      .rst_n     (rst_n),
      .eb        (eb),
      .wdone     (wdone),
      .wb        (wb),
      .clean_busy(clean_busy)
  );

  sbk_dnm #(
      .NUM_BANKS(NUM_BANKS)
  ) u_dnm (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .fill     (fill),
      .wb       (wb),
      .axi      (m_axi),
      .evt      (evt)
  );

endmodule
