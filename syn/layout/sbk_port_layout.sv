module sbk_port_layout
  import sbk_pkg::*;
#(
    parameter int unsigned PORT_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI slave
    input  logic                  s_awvalid,
    input  logic [    S_ID_W-1:0] s_awid,
    input  logic [    ADDR_W-1:0] s_awaddr,
    input  logic [           7:0] s_awlen,
    input  logic [           2:0] s_awsize,
    input  logic [           1:0] s_awburst,
    input  logic                  s_awlock,
    input  logic [           3:0] s_awcache,
    input  logic [           2:0] s_awprot,
    input  logic [           3:0] s_awqos,
    input  logic [    USER_W-1:0] s_awuser,
    output logic                  s_awready,
    input  logic                  s_wvalid,
    input  logic [AXI_DATA_W-1:0] s_wdata,
    input  logic [AXI_STRB_W-1:0] s_wstrb,
    input  logic                  s_wlast,
    output logic                  s_wready,
    output logic                  s_bvalid,
    output logic [    S_ID_W-1:0] s_bid,
    output logic [           1:0] s_bresp,
    input  logic                  s_bready,
    input  logic                  s_arvalid,
    input  logic [    S_ID_W-1:0] s_arid,
    input  logic [    ADDR_W-1:0] s_araddr,
    input  logic [           7:0] s_arlen,
    input  logic [           2:0] s_arsize,
    input  logic [           1:0] s_arburst,
    input  logic                  s_arlock,
    input  logic [           3:0] s_arcache,
    input  logic [           2:0] s_arprot,
    input  logic [           3:0] s_arqos,
    input  logic [    USER_W-1:0] s_aruser,
    output logic                  s_arready,
    output logic                  s_rvalid,
    output logic [    S_ID_W-1:0] s_rid,
    output logic [AXI_DATA_W-1:0] s_rdata,
    output logic [           1:0] s_rresp,
    output logic                  s_rlast,
    input  logic                  s_rready,

    // request queues, one per bank
    output logic      [NUM_BANKS-1:0] queue_valid,
    output sbk_req_t  [NUM_BANKS-1:0] queue_req,
    input  logic      [NUM_BANKS-1:0] queue_issue,
    input  sbk_dres_t [NUM_BANKS-1:0] dres,
    input  sbk_wake_t [NUM_BANKS-1:0] wake,

    // responses from the router
    input logic     port_rsp_valid,
    input sbk_rsp_t port_rsp,

    // write buffer for the bank read mux
    output logic [WBUF_SLOTS-1:0][    LINE_W-1:0] wbuf_data,
    output logic [WBUF_SLOTS-1:0][LINE_BYTES-1:0] wbuf_strb,

    // partition errors
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line,
    input  logic                   err_ready,

    // prefetcher training
    output sbk_pf_train_t train
);

  sbk_axi_if #(
      .ID_W  (S_ID_W),
      .USER_W(USER_W)
  ) axi ();

  assign axi.awvalid = s_awvalid;
  assign axi.awid    = s_awid;
  assign axi.awaddr  = s_awaddr;
  assign axi.awlen   = s_awlen;
  assign axi.awsize  = s_awsize;
  assign axi.awburst = s_awburst;
  assign axi.awlock  = s_awlock;
  assign axi.awcache = s_awcache;
  assign axi.awprot  = s_awprot;
  assign axi.awqos   = s_awqos;
  assign axi.awuser  = s_awuser;
  assign s_awready   = axi.awready;
  assign axi.wvalid  = s_wvalid;
  assign axi.wdata   = s_wdata;
  assign axi.wstrb   = s_wstrb;
  assign axi.wlast   = s_wlast;
  assign s_wready    = axi.wready;
  assign s_bvalid    = axi.bvalid;
  assign s_bid       = axi.bid;
  assign s_bresp     = axi.bresp;
  assign axi.bready  = s_bready;
  assign axi.arvalid = s_arvalid;
  assign axi.arid    = s_arid;
  assign axi.araddr  = s_araddr;
  assign axi.arlen   = s_arlen;
  assign axi.arsize  = s_arsize;
  assign axi.arburst = s_arburst;
  assign axi.arlock  = s_arlock;
  assign axi.arcache = s_arcache;
  assign axi.arprot  = s_arprot;
  assign axi.arqos   = s_arqos;
  assign axi.aruser  = s_aruser;
  assign s_arready   = axi.arready;
  assign s_rvalid    = axi.rvalid;
  assign s_rid       = axi.rid;
  assign s_rdata     = axi.rdata;
  assign s_rresp     = axi.rresp;
  assign s_rlast     = axi.rlast;
  assign axi.rready  = s_rready;

  sbk_port #(
      .PORT_INDEX    (PORT_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .axi        (axi),
      .queue_valid(queue_valid),
      .queue_req  (queue_req),
      .queue_issue(queue_issue),
      .dres       (dres),
      .wake       (wake),
      .rsp_valid  (port_rsp_valid),
      .rsp        (port_rsp),
      .wbuf_data  (wbuf_data),
      .wbuf_strb  (wbuf_strb),
      .err_valid  (err_valid),
      .err_line   (err_line),
      .err_ready  (err_ready),
      .train      (train)
  );

endmodule
