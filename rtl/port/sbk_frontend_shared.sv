module sbk_frontend_shared
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // bank arbiters, router and exclusive monitor
    sbk_queue_if.arb    engine_q [NUM_BANKS],
    sbk_queue_if.arb    fill_q   [NUM_BANKS],
    sbk_queue_if.arb    correct_q[NUM_BANKS],
    sbk_queue_if.arb    pf_q     [NUM_BANKS],
    sbk_bank_req_if.arb bank_req [NUM_BANKS],
    sbk_rsp_if.sink     bank_rsp [NUM_BANKS],
    sbk_rsp_if.sink     eb_rsp,
    sbk_xmon_if.xmon    xmon     [NUM_BANKS],
    sbk_evt_if.source   evt,

    // port queues, by bank
    input  logic     [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_valid,
    input  sbk_req_t [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_req,
    output logic     [NUM_BANKS-1:0][NUM_PORTS-1:0] queue_issue,
    input  logic     [  NUM_PORTS:0][ WEIGHT_W-1:0] weight,

    // responses toward the ports
    output logic     [NUM_PORTS-1:0] port_rsp_valid,
    output sbk_rsp_t [NUM_PORTS-1:0] port_rsp,

    // partition errors of the ports
    input  logic [NUM_PORTS-1:0]                  err_valid,
    input  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] err_line,
    output logic [NUM_PORTS-1:0]                  err_ready,

    // initialization flags of the banks and the directory slices
    input  logic [NUM_BANKS-1:0] bank_init_done,
    input  logic [NUM_BANKS-1:0] directory_init_done,
    output logic                 init_done
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  // bank arbiters
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_arb
    sbk_bank_arb u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_valid(queue_valid[bank]),
        .port_req  (queue_req[bank]),
        .port_issue(queue_issue[bank]),
        .engine_q  (engine_q[bank]),
        .fill_q    (fill_q[bank]),
        .correct_q (correct_q[bank]),
        .pf_q      (pf_q[bank]),
        .weight    (weight),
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
      .port_valid(port_rsp_valid),
      .port_rsp  (port_rsp)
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

  // Every unit that reads init_done takes it in the same cycle, so the AND stays without a
  // register.
  assign init_done = &{bank_init_done, directory_init_done};

endmodule
