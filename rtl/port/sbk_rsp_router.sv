module sbk_rsp_router
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    sbk_rsp_if.sink bank_rsp[NUM_BANKS],
    sbk_rsp_if.sink eb_rsp,

    // one response per port and cycle
    output logic     [NUM_PORTS-1:0] port_valid,
    output sbk_rsp_t [NUM_PORTS-1:0] port_rsp
);

  localparam int unsigned SOURCES = NUM_BANKS + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam logic [SOURCE_W-1:0] LAST_SOURCE = SOURCE_W'(SOURCES - 1);
  localparam int unsigned SOURCE_SPAN = 2 ** SOURCE_W;

  logic     [    SOURCES-1:0]              source_valid;
  sbk_rsp_t [    SOURCES-1:0]              source_rsp;
  sbk_rsp_t [SOURCE_SPAN-1:0]              source_rsp_span;
  logic     [    SOURCES-1:0]              source_ready;
  logic     [  NUM_PORTS-1:0][SOURCES-1:0] grant;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign source_valid[bank] = bank_rsp[bank].valid;
    assign source_rsp[bank] = bank_rsp[bank].rsp;
    assign bank_rsp[bank].ready = source_ready[bank];
  end
  assign source_valid[NUM_BANKS] = eb_rsp.valid;
  assign source_rsp[NUM_BANKS] = eb_rsp.rsp;
  assign eb_rsp.ready = source_ready[NUM_BANKS];

  // padded to every value of a source index, so a read past the last source gives zero
  assign source_rsp_span = $bits(source_rsp_span)'(source_rsp);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [ SOURCES-1:0] request;
    logic [SOURCE_W-1:0] start;
    logic [SOURCE_W-1:0] index;

    always_comb begin
      for (int source = 0; source < SOURCES; source++) begin
        request[source] = source_valid[source] && source_rsp[source].port == PORT_W'(port);
        grant[port][source] = port_valid[port] && index == SOURCE_W'(source);
      end
    end

    sbk_port_pick #(
        .WIDTH(SOURCES)
    ) u_pick (
        .request(request),
        .start  (start),
        .found  (port_valid[port]),
        .index  (index)
    );

    assign port_rsp[port] = source_rsp_span[index];

    // round robin over the sources
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start <= '0;
      end else if (port_valid[port]) begin
        start <= (index == LAST_SOURCE) ? '0 : index + 1'b1;
      end
    end
  end

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_ready[source] = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        source_ready[source] = source_ready[source] || grant[port][source];
      end
    end
  end

endmodule
