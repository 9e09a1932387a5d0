module sbk_wbuf_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    // The multiplexer holds no register. The clock only gives the constraints their clock.
    input logic clk,

    // write buffer slots of every port
    input logic [NUM_PORTS-1:0][WBUF_SLOTS-1:0][    LINE_W-1:0] wbuf_data,
    input logic [NUM_PORTS-1:0][WBUF_SLOTS-1:0][LINE_BYTES-1:0] wbuf_strb,

    // slot reads, by bank
    input  logic [NUM_BANKS-1:0][    PORT_W-1:0] wbuf_rd_port,
    input  logic [NUM_BANKS-1:0][   WSLOT_W-1:0] wbuf_rd_slot,
    output logic [NUM_BANKS-1:0][    LINE_W-1:0] wbuf_rd_data,
    output logic [NUM_BANKS-1:0][LINE_BYTES-1:0] wbuf_rd_strb
);

  sbk_wbuf_if wbuf[NUM_BANKS] ();

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign wbuf[b].rd_port = wbuf_rd_port[b];
    assign wbuf[b].rd_slot = wbuf_rd_slot[b];
    assign wbuf_rd_data[b] = wbuf[b].rd_data;
    assign wbuf_rd_strb[b] = wbuf[b].rd_strb;
  end

  sbk_wbuf_mux #(
      .NUM_BANKS(NUM_BANKS)
  ) u_wbuf_mux (
      .slot_data(wbuf_data),
      .slot_strb(wbuf_strb),
      .wbuf     (wbuf)
  );

endmodule
