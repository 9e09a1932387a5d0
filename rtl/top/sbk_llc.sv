module sbk_llc
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS         = 4,
    parameter int unsigned NUM_WAYS          = 16,
    parameter int unsigned SETS_PER_BANK     = 256,
    parameter int unsigned MSHRS_PER_BANK    = 16,
    parameter int unsigned UMON_SAMPLED_SETS = 32,
    parameter int unsigned NUM_PARTITIONS    = 16,
    parameter int unsigned PF_STREAMS        = 8
) (
    input logic clk,
    input logic rst_n,

    // slave write address
    input  logic [       NUM_PORTS-1:0] s_awvalid,
    output logic [       NUM_PORTS-1:0] s_awready,
    input  logic [NUM_PORTS*S_ID_W-1:0] s_awid,
    input  logic [NUM_PORTS*ADDR_W-1:0] s_awaddr,
    input  logic [     NUM_PORTS*8-1:0] s_awlen,
    input  logic [     NUM_PORTS*3-1:0] s_awsize,
    input  logic [     NUM_PORTS*2-1:0] s_awburst,
    input  logic [       NUM_PORTS-1:0] s_awlock,
    input  logic [     NUM_PORTS*4-1:0] s_awcache,
    input  logic [     NUM_PORTS*3-1:0] s_awprot,
    input  logic [     NUM_PORTS*4-1:0] s_awqos,
    input  logic [NUM_PORTS*USER_W-1:0] s_awuser,

    // slave write data
    input  logic [           NUM_PORTS-1:0] s_wvalid,
    output logic [           NUM_PORTS-1:0] s_wready,
    input  logic [NUM_PORTS*AXI_DATA_W-1:0] s_wdata,
    input  logic [NUM_PORTS*AXI_STRB_W-1:0] s_wstrb,
    input  logic [           NUM_PORTS-1:0] s_wlast,

    // slave write response
    output logic [       NUM_PORTS-1:0] s_bvalid,
    input  logic [       NUM_PORTS-1:0] s_bready,
    output logic [NUM_PORTS*S_ID_W-1:0] s_bid,
    output logic [     NUM_PORTS*2-1:0] s_bresp,

    // slave read address
    input  logic [       NUM_PORTS-1:0] s_arvalid,
    output logic [       NUM_PORTS-1:0] s_arready,
    input  logic [NUM_PORTS*S_ID_W-1:0] s_arid,
    input  logic [NUM_PORTS*ADDR_W-1:0] s_araddr,
    input  logic [     NUM_PORTS*8-1:0] s_arlen,
    input  logic [     NUM_PORTS*3-1:0] s_arsize,
    input  logic [     NUM_PORTS*2-1:0] s_arburst,
    input  logic [       NUM_PORTS-1:0] s_arlock,
    input  logic [     NUM_PORTS*4-1:0] s_arcache,
    input  logic [     NUM_PORTS*3-1:0] s_arprot,
    input  logic [     NUM_PORTS*4-1:0] s_arqos,
    input  logic [NUM_PORTS*USER_W-1:0] s_aruser,

    // slave read data
    output logic [           NUM_PORTS-1:0] s_rvalid,
    input  logic [           NUM_PORTS-1:0] s_rready,
    output logic [    NUM_PORTS*S_ID_W-1:0] s_rid,
    output logic [NUM_PORTS*AXI_DATA_W-1:0] s_rdata,
    output logic [         NUM_PORTS*2-1:0] s_rresp,
    output logic [           NUM_PORTS-1:0] s_rlast,

    // master write address
    output logic              m_awvalid,
    input  logic              m_awready,
    output logic [M_ID_W-1:0] m_awid,
    output logic [ADDR_W-1:0] m_awaddr,
    output logic [       7:0] m_awlen,
    output logic [       2:0] m_awsize,
    output logic [       1:0] m_awburst,
    output logic              m_awlock,
    output logic [       3:0] m_awcache,
    output logic [       2:0] m_awprot,
    output logic [       3:0] m_awqos,

    // master write data
    output logic                  m_wvalid,
    input  logic                  m_wready,
    output logic [AXI_DATA_W-1:0] m_wdata,
    output logic [AXI_STRB_W-1:0] m_wstrb,
    output logic                  m_wlast,

    // master write response
    input  logic              m_bvalid,
    output logic              m_bready,
    input  logic [M_ID_W-1:0] m_bid,
    input  logic [       1:0] m_bresp,

    // master read address
    output logic              m_arvalid,
    input  logic              m_arready,
    output logic [M_ID_W-1:0] m_arid,
    output logic [ADDR_W-1:0] m_araddr,
    output logic [       7:0] m_arlen,
    output logic [       2:0] m_arsize,
    output logic [       1:0] m_arburst,
    output logic              m_arlock,
    output logic [       3:0] m_arcache,
    output logic [       2:0] m_arprot,
    output logic [       3:0] m_arqos,

    // master read data
    input  logic                  m_rvalid,
    output logic                  m_rready,
    input  logic [    M_ID_W-1:0] m_rid,
    input  logic [AXI_DATA_W-1:0] m_rdata,
    input  logic [           1:0] m_rresp,
    input  logic                  m_rlast,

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

    // interrupts
    output logic irq_err,
    output logic irq_epoch,
    output logic irq_done
);

  localparam int unsigned NUM_EVT_SOURCES = NUM_BANKS + 2;
  localparam int unsigned EVT_DNM = NUM_BANKS;
  localparam int unsigned EVT_FRONTEND = NUM_BANKS + 1;
  localparam int unsigned ENGINE_QUEUE_DEPTH = 4;

  // build parameter ranges
  if (!(NUM_BANKS inside {1, 2, 4})) begin : g_bad_banks
    $error("NUM_BANKS must be 1, 2 or 4");
  end
  if (NUM_WAYS < 4 || NUM_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("NUM_WAYS must be 4 to 16");
  end
  if (SETS_PER_BANK < MIN_SETS || SETS_PER_BANK > MAX_SETS ||
      (SETS_PER_BANK & (SETS_PER_BANK - 1)) != 0) begin : g_bad_sets
    $error("SETS_PER_BANK must be a power of two from 4 to 256");
  end
  if (MSHRS_PER_BANK < 4 || MSHRS_PER_BANK > MAX_MSHRS) begin : g_bad_mshrs
    $error("MSHRS_PER_BANK must be 4 to 16");
  end
  if (!(UMON_SAMPLED_SETS inside {16, 32, 64})) begin : g_bad_sampled
    $error("UMON_SAMPLED_SETS must be 16, 32 or 64");
  end
  if (NUM_PARTITIONS < 8 || NUM_PARTITIONS > MAX_PARTS) begin : g_bad_parts
    $error("NUM_PARTITIONS must be 8 to 16");
  end
  if (PF_STREAMS < 4 || PF_STREAMS > PF_MAX_STREAMS) begin : g_bad_streams
    $error("PF_STREAMS must be 4 to 8");
  end

  // flat ports to interfaces
  sbk_axi_if #(
      .ID_W  (S_ID_W),
      .USER_W(USER_W)
  ) s_axi[NUM_PORTS] ();

  sbk_axi_if #(
      .ID_W  (M_ID_W),
      .USER_W(1)
  ) m_axi ();

  sbk_apb_if apb ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slave
    assign s_axi[p].awvalid = s_awvalid[p];
    assign s_awready[p] = s_axi[p].awready;
    assign s_axi[p].awid = s_awid[p*S_ID_W+:S_ID_W];
    assign s_axi[p].awaddr = s_awaddr[p*ADDR_W+:ADDR_W];
    assign s_axi[p].awlen = s_awlen[p*8+:8];
    assign s_axi[p].awsize = s_awsize[p*3+:3];
    assign s_axi[p].awburst = s_awburst[p*2+:2];
    assign s_axi[p].awlock = s_awlock[p];
    assign s_axi[p].awcache = s_awcache[p*4+:4];
    assign s_axi[p].awprot = s_awprot[p*3+:3];
    assign s_axi[p].awqos = s_awqos[p*4+:4];
    assign s_axi[p].awuser = s_awuser[p*USER_W+:USER_W];

    assign s_axi[p].wvalid = s_wvalid[p];
    assign s_wready[p] = s_axi[p].wready;
    assign s_axi[p].wdata = s_wdata[p*AXI_DATA_W+:AXI_DATA_W];
    assign s_axi[p].wstrb = s_wstrb[p*AXI_STRB_W+:AXI_STRB_W];
    assign s_axi[p].wlast = s_wlast[p];

    assign s_bvalid[p] = s_axi[p].bvalid;
    assign s_axi[p].bready = s_bready[p];
    assign s_bid[p*S_ID_W+:S_ID_W] = s_axi[p].bid;
    assign s_bresp[p*2+:2] = s_axi[p].bresp;

    assign s_axi[p].arvalid = s_arvalid[p];
    assign s_arready[p] = s_axi[p].arready;
    assign s_axi[p].arid = s_arid[p*S_ID_W+:S_ID_W];
    assign s_axi[p].araddr = s_araddr[p*ADDR_W+:ADDR_W];
    assign s_axi[p].arlen = s_arlen[p*8+:8];
    assign s_axi[p].arsize = s_arsize[p*3+:3];
    assign s_axi[p].arburst = s_arburst[p*2+:2];
    assign s_axi[p].arlock = s_arlock[p];
    assign s_axi[p].arcache = s_arcache[p*4+:4];
    assign s_axi[p].arprot = s_arprot[p*3+:3];
    assign s_axi[p].arqos = s_arqos[p*4+:4];
    assign s_axi[p].aruser = s_aruser[p*USER_W+:USER_W];

    assign s_rvalid[p] = s_axi[p].rvalid;
    assign s_axi[p].rready = s_rready[p];
    assign s_rid[p*S_ID_W+:S_ID_W] = s_axi[p].rid;
    assign s_rdata[p*AXI_DATA_W+:AXI_DATA_W] = s_axi[p].rdata;
    assign s_rresp[p*2+:2] = s_axi[p].rresp;
    assign s_rlast[p] = s_axi[p].rlast;
  end

  assign m_awvalid = m_axi.awvalid;
  assign m_axi.awready = m_awready;
  assign m_awid = m_axi.awid;
  assign m_awaddr = m_axi.awaddr;
  assign m_awlen = m_axi.awlen;
  assign m_awsize = m_axi.awsize;
  assign m_awburst = m_axi.awburst;
  assign m_awlock = m_axi.awlock;
  assign m_awcache = m_axi.awcache;
  assign m_awprot = m_axi.awprot;
  assign m_awqos = m_axi.awqos;

  assign m_wvalid = m_axi.wvalid;
  assign m_axi.wready = m_wready;
  assign m_wdata = m_axi.wdata;
  assign m_wstrb = m_axi.wstrb;
  assign m_wlast = m_axi.wlast;

  assign m_axi.bvalid = m_bvalid;
  assign m_bready = m_axi.bready;
  assign m_axi.bid = m_bid;
  assign m_axi.bresp = m_bresp;

  assign m_arvalid = m_axi.arvalid;
  assign m_axi.arready = m_arready;
  assign m_arid = m_axi.arid;
  assign m_araddr = m_axi.araddr;
  assign m_arlen = m_axi.arlen;
  assign m_arsize = m_axi.arsize;
  assign m_arburst = m_axi.arburst;
  assign m_arlock = m_axi.arlock;
  assign m_arcache = m_axi.arcache;
  assign m_arprot = m_axi.arprot;
  assign m_arqos = m_axi.arqos;

  assign m_axi.rvalid = m_rvalid;
  assign m_rready = m_axi.rready;
  assign m_axi.rid = m_rid;
  assign m_axi.rdata = m_rdata;
  assign m_axi.rresp = m_rresp;
  assign m_axi.rlast = m_rlast;

  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign pready = apb.pready;
  assign prdata = apb.prdata;
  assign pslverr = apb.pslverr;

  // unit interconnect
  sbk_cfg_if cfg ();
  sbk_mask_if mask_bus ();
  sbk_umon_if umon_bus ();
  sbk_engctl_if engctl ();
  sbk_pfctl_if pfctl ();
  sbk_evt_if evt_bus[NUM_EVT_SOURCES] ();

  sbk_bank_req_if bank_req[NUM_BANKS] ();
  sbk_bank_stat_if bank_stat[NUM_BANKS] ();
  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_queue_if fill_q[NUM_BANKS] ();
  sbk_queue_if correct_q[NUM_BANKS] ();
  sbk_queue_if pf_q[NUM_BANKS] ();
  sbk_wbuf_if wbuf[NUM_BANKS] ();
  sbk_xmon_if xmon[NUM_BANKS] ();
  sbk_rsp_if bank_rsp[NUM_BANKS] ();
  sbk_rsp_if eb_rsp ();
  sbk_fill_if fill_bus[NUM_BANKS] ();
  sbk_eb_if eb_bus[NUM_BANKS] ();
  sbk_wb_if wb_bus ();

  logic          [NUM_BANKS-1:0] directory_init_done;
  logic                          init_done;
  sbk_umon_evt_t [NUM_BANKS-1:0] umon_evt;
  logic                          clean_busy;
  sbk_pf_train_t [NUM_PORTS-1:0] pf_train;

  sbk_frontend #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_frontend (
      .clk                (clk),
      .rst_n              (rst_n),
      .axi                (s_axi),
      .cfg                (cfg),
      .bank_req           (bank_req),
      .stat               (bank_stat),
      .engine_q           (engine_q),
      .fill_q             (fill_q),
      .correct_q          (correct_q),
      .pf_q               (pf_q),
      .wbuf               (wbuf),
      .xmon               (xmon),
      .bank_rsp           (bank_rsp),
      .eb_rsp             (eb_rsp),
      .evt                (evt_bus[EVT_FRONTEND]),
      .train              (pf_train),
      .directory_init_done(directory_init_done),
      .init_done          (init_done)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    sbk_bank #(
        .BANK_INDEX    (b),
        .NUM_BANKS     (NUM_BANKS),
        .SETS_PER_BANK (SETS_PER_BANK),
        .NUM_WAYS      (NUM_WAYS),
        .MSHRS_PER_BANK(MSHRS_PER_BANK),
        .NUM_PARTITIONS(NUM_PARTITIONS)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (bank_req[b]),
        .stat     (bank_stat[b]),
        .fill_q   (fill_q[b]),
        .correct_q(correct_q[b]),
        .wbuf     (wbuf[b]),
        .xmon     (xmon[b]),
        .rsp      (bank_rsp[b]),
        .fill     (fill_bus[b]),
        .eb       (eb_bus[b]),
        .cfg      (cfg),
        .evt      (evt_bus[b])
    );
  end

  sbk_evict #(
      .NUM_BANKS(NUM_BANKS)
  ) u_evict (
      .clk       (clk),
      .rst_n     (rst_n),
      .eb        (eb_bus),
      .wdone     (eb_rsp),
      .wb        (wb_bus),
      .clean_busy(clean_busy)
  );

  sbk_dnm #(
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_dnm (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .fill     (fill_bus),
      .wb       (wb_bus),
      .axi      (m_axi),
      .evt      (evt_bus[EVT_DNM])
  );

  // utility monitors: a directory slice beside each bank and one counter block
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_umon
    sbk_umon_atd #(
        .BANK_INDEX       (b),
        .NUM_BANKS        (NUM_BANKS),
        .SETS_PER_BANK    (SETS_PER_BANK),
        .UMON_SAMPLED_SETS(UMON_SAMPLED_SETS),
        .NUM_PARTITIONS   (NUM_PARTITIONS)
    ) u_umon_atd (
        .clk        (clk),
        .rst_n      (rst_n),
        .perf       (evt_bus[b].perf),
        .bind_enable(umon_bus.bind_enable),
        .bind_part  (umon_bus.bind_part),
        .evt        (umon_evt[b]),
        .init_done  (directory_init_done[b])
    );
  end

  sbk_umon_ctr #(
      .NUM_BANKS(NUM_BANKS)
  ) u_umon_ctr (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .evt      (umon_evt),
      .umon     (umon_bus)
  );

  // prefetcher, trained by the ports and fed the prefetch events of every bank
  sbk_perf_evt_t [NUM_BANKS-1:0] bank_perf;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_perf
    assign bank_perf[b] = evt_bus[b].perf;
  end

  sbk_pf #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .PF_STREAMS    (PF_STREAMS)
  ) u_pf (
      .clk      (clk),
      .rst_n    (rst_n),
      .train    (pf_train),
      .perf     (bank_perf),
      .epoch_end(umon_bus.epoch_end),
      .ctl      (pfctl),
      .pf_q     (pf_q)
  );

  sbk_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .umon (umon_bus),
      .mask (mask_bus)
  );

  // lock, maintenance and scrub engines share one engine input per bank
  sbk_eng_if lock_req[NUM_BANKS] ();
  sbk_eng_if maint_req[NUM_BANKS] ();
  sbk_eng_if scrub_req[NUM_BANKS] ();

  sbk_eng_rsp_t [NUM_BANKS-1:0] eng_rsp;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_engine
    assign eng_rsp[b] = bank_stat[b].eng;

    sbk_eng_queue #(
        .DEPTH(ENGINE_QUEUE_DEPTH)
    ) u_eng_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .lock    (lock_req[b]),
        .maint   (maint_req[b]),
        .scrub   (scrub_req[b]),
        .engine_q(engine_q[b]),
        .stat    (bank_stat[b])
    );
  end

  sbk_lock #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_lock (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (engctl),
      .req      (lock_req),
      .rsp      (eng_rsp)
  );

  sbk_maint #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_maint (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .ctl       (engctl),
      .req       (maint_req),
      .rsp       (eng_rsp),
      .clean_busy(clean_busy)
  );

  sbk_scrub #(
      .NUM_BANKS(NUM_BANKS),
      .SETS_PER_BANK(SETS_PER_BANK),
      .NUM_WAYS(NUM_WAYS)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (engctl),
      .req      (scrub_req),
      .rsp      (eng_rsp)
  );

  sbk_regs #(
      .NUM_BANKS        (NUM_BANKS),
      .SETS_PER_BANK    (SETS_PER_BANK),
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
      .mask     (mask_bus),
      .umon     (umon_bus),
      .ctl      (engctl),
      .pfctl    (pfctl),
      .evt      (evt_bus),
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
      .regs (mask_bus),
      .cfg  (cfg)
  );

endmodule
