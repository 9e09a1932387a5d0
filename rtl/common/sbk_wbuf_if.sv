// bank read of a port write buffer slot, answered in the same cycle
interface sbk_wbuf_if;
  import sbk_pkg::*;

  logic [PORT_W-1:0] rd_port;
  logic [WSLOT_W-1:0] rd_slot;
  logic [LINE_W-1:0] rd_data;
  logic [LINE_BYTES-1:0] rd_strb;

  modport bank(output rd_port, rd_slot, input rd_data, rd_strb);
  modport port(input rd_port, rd_slot, output rd_data, rd_strb);

endinterface
