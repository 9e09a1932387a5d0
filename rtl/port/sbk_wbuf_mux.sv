module sbk_wbuf_mux
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    // write buffers of every port
    input logic [NUM_PORTS-1:0][WBUF_SLOTS-1:0][    LINE_W-1:0] slot_data,
    input logic [NUM_PORTS-1:0][WBUF_SLOTS-1:0][LINE_BYTES-1:0] slot_strb,

    sbk_wbuf_if.port wbuf[NUM_BANKS]
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_comb begin
      wbuf[bank].rd_data = '0;
      wbuf[bank].rd_strb = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (wbuf[bank].rd_port == PORT_W'(port)) begin
          wbuf[bank].rd_data = slot_data[port][wbuf[bank].rd_slot];
          wbuf[bank].rd_strb = slot_strb[port][wbuf[bank].rd_slot];
        end
      end
    end
  end

endmodule
