module sbk_frontend
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    sbk_axi_if.slave          axi      [NUM_PORTS],
    sbk_cfg_if.unit           cfg,
    sbk_bank_req_if.arb       bank_req [NUM_BANKS],
    sbk_bank_stat_if.observer stat     [NUM_BANKS],
    sbk_queue_if.arb          engine_q [NUM_BANKS],
    sbk_queue_if.arb          fill_q   [NUM_BANKS],
    sbk_queue_if.arb          correct_q[NUM_BANKS],
    sbk_queue_if.arb          pf_q     [NUM_BANKS],
    sbk_wbuf_if.port          wbuf     [NUM_BANKS],
    sbk_xmon_if.xmon          xmon     [NUM_BANKS],
    sbk_rsp_if.sink           bank_rsp [NUM_BANKS],
    sbk_rsp_if.sink           eb_rsp,
    sbk_evt_if.source         evt,

    // line requests that train the prefetcher, one per port
    output sbk_pf_train_t [NUM_PORTS-1:0] train,

    // directory slices' flags in, and the AND of every slice's and bank's flag out
    input  logic [NUM_BANKS-1:0] directory_init_done,
    output logic                 init_done
);

  sbk_dres_t [NUM_BANKS-1:0]                                  dres;
  sbk_wake_t [NUM_BANKS-1:0]                                  wake;
  logic      [NUM_PORTS-1:0][  NUM_BANKS-1:0]                 queue_valid;
  sbk_req_t  [NUM_PORTS-1:0][  NUM_BANKS-1:0]                 queue_req;
  logic      [NUM_PORTS-1:0][  NUM_BANKS-1:0]                 queue_issue;
  logic      [NUM_BANKS-1:0][  NUM_PORTS-1:0]                 arb_valid;
  sbk_req_t  [NUM_BANKS-1:0][  NUM_PORTS-1:0]                 arb_req;
  logic      [NUM_BANKS-1:0][  NUM_PORTS-1:0]                 arb_issue;
  logic      [NUM_PORTS-1:0]                                  rsp_valid;
  sbk_rsp_t  [NUM_PORTS-1:0]                                  rsp;
  logic      [NUM_PORTS-1:0][ WBUF_SLOTS-1:0][    LINE_W-1:0] wbuf_data;
  logic      [NUM_PORTS-1:0][ WBUF_SLOTS-1:0][LINE_BYTES-1:0] wbuf_strb;
  logic      [NUM_PORTS-1:0]                                  err_valid;
  logic      [NUM_PORTS-1:0][LINE_ADDR_W-1:0]                 err_line;
  logic      [NUM_PORTS-1:0]                                  err_ready;
  logic      [NUM_BANKS-1:0]                                  bank_init_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stat
    assign dres[bank] = stat[bank].dres;
    assign wake[bank] = stat[bank].wake;
    assign bank_init_done[bank] = stat[bank].init_done;
  end

  // ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    sbk_port #(
        .PORT_INDEX    (port),
        .NUM_BANKS     (NUM_BANKS),
        .NUM_PARTITIONS(NUM_PARTITIONS)
    ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_done  (init_done),
        .axi        (axi[port]),
        .queue_valid(queue_valid[port]),
        .queue_req  (queue_req[port]),
        .queue_issue(queue_issue[port]),
        .dres       (dres),
        .wake       (wake),
        .rsp_valid  (rsp_valid[port]),
        .rsp        (rsp[port]),
        .wbuf_data  (wbuf_data[port]),
        .wbuf_strb  (wbuf_strb[port]),
        .err_valid  (err_valid[port]),
        .err_line   (err_line[port]),
        .err_ready  (err_ready[port]),
        .train      (train[port])
    );

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_cross
      assign arb_valid[bank][port] = queue_valid[port][bank];
      assign arb_req[bank][port] = queue_req[port][bank];
      assign queue_issue[port][bank] = arb_issue[bank][port];
    end
  end

  // arbiters, router, exclusive monitor, partition error pick and the init AND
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
      .queue_valid        (arb_valid),
      .queue_req          (arb_req),
      .queue_issue        (arb_issue),
      .weight             (cfg.weight),
      .port_rsp_valid     (rsp_valid),
      .port_rsp           (rsp),
      .err_valid          (err_valid),
      .err_line           (err_line),
      .err_ready          (err_ready),
      .bank_init_done     (bank_init_done),
      .directory_init_done(directory_init_done),
      .init_done          (init_done)
  );

  sbk_wbuf_mux #(
      .NUM_BANKS(NUM_BANKS)
  ) u_wbuf_mux (
      .slot_data(wbuf_data),
      .slot_strb(wbuf_strb),
      .wbuf     (wbuf)
  );

endmodule
