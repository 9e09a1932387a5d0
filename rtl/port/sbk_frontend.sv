module sbk_frontend
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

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
    output sbk_pf_train_t [NUM_PORTS-1:0] train
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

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

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stat
    assign dres[bank] = stat[bank].dres;
    assign wake[bank] = stat[bank].wake;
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

  // bank arbiters
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_arb
    sbk_bank_arb u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_valid(arb_valid[bank]),
        .port_req  (arb_req[bank]),
        .port_issue(arb_issue[bank]),
        .engine_q  (engine_q[bank]),
        .fill_q    (fill_q[bank]),
        .correct_q (correct_q[bank]),
        .pf_q      (pf_q[bank]),
        .weight    (cfg.weight),
        .bank_req  (bank_req[bank])
    );
  end

  sbk_rsp_router #(
      .NUM_BANKS(NUM_BANKS)
  ) u_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .bank_rsp  (bank_rsp),
      .eb_rsp    (eb_rsp),
      .port_valid(rsp_valid),
      .port_rsp  (rsp)
  );

  sbk_wbuf_mux #(
      .NUM_BANKS(NUM_BANKS)
  ) u_wbuf_mux (
      .slot_data(wbuf_data),
      .slot_strb(wbuf_strb),
      .wbuf     (wbuf)
  );

  sbk_xmon #(
      .NUM_BANKS(NUM_BANKS)
  ) u_xmon (
      .clk  (clk),
      .rst_n(rst_n),
      .xmon (xmon)
  );

  // partition error events, round robin over the ports
  localparam int unsigned PORT_SPAN = 2 ** PORT_SEL_W;

  logic                                    err_found;
  logic [ PORT_SEL_W-1:0]                  err_port;
  logic [ PORT_SEL_W-1:0]                  err_start;
  logic [  PORT_SPAN-1:0][LINE_ADDR_W-1:0] err_line_span;
  logic [LINE_ADDR_W-1:0]                  err_port_line;

  sbk_port_pick #(
      .WIDTH(NUM_PORTS)
  ) u_err_pick (
      .request(err_valid),
      .start  (err_start),
      .found  (err_found),
      .index  (err_port)
  );

  // the ports raise no partition error when every AxUSER value names a built partition
  if (NUM_PARTITIONS < 2 ** USER_W) begin : g_err_start
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err_start <= '0;
      end else if (err_found) begin
        err_start <= (err_port == PORT_SEL_W'(NUM_PORTS - 1)) ? '0 : err_port + 1'b1;
      end
    end
  end else begin : g_no_err_start
    assign err_start = '0;
  end

  // padded to every value of a port index, so a read past the last port gives zero
  assign err_line_span = $bits(err_line_span)'(err_line);
  assign err_port_line = err_line_span[err_port];

  assign err_ready = err_found ? (NUM_PORTS'(1) << err_port) : '0;
  assign evt.perf = '0;
  always_comb begin
    evt.err       = '0;
    evt.err.valid = err_found;
    evt.err.etype = ERR_PARTITION;
    evt.err.line  = err_port_line;
    evt.err.bank  = line_bank(err_port_line, BANK_BITS);
    evt.err.set   = line_set(err_port_line, BANK_BITS, SET_BITS);
  end

endmodule
