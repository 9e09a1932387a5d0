module sbk_rsp_router_sva
  import sbk_pkg::*;
#(
    parameter int unsigned SOURCES = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic     [  SOURCES-1:0]              source_valid,
    input logic     [  SOURCES-1:0]              source_ready,
    input sbk_rsp_t [  SOURCES-1:0]              source_rsp,
    input logic     [NUM_PORTS-1:0]              port_valid,
    input sbk_rsp_t [NUM_PORTS-1:0]              port_rsp,
    input logic     [NUM_PORTS-1:0][SOURCES-1:0] grant
);

  ready_of_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (source_ready & ~source_valid) == '0)
  else $error("router takes a response that is not valid");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    one_per_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[port]))
    else $error("two responses to one port in a cycle");

    right_port :
    assert property (@(posedge clk) disable iff (!rst_n) port_valid[port] |-> port_rsp[port].port == PORT_W'(port))
    else $error("response steered to the wrong port");
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    sbk_handshake_sva #(
        .WIDTH($bits(sbk_rsp_t))
    ) u_hold (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (source_valid[source]),
        .ready  (source_ready[source]),
        .payload(source_rsp[source])
    );
  end

endmodule
