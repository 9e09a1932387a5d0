// whole-line response toward the ports
interface sbk_rsp_if;
  import sbk_pkg::*;

  logic     valid;
  logic     ready;
  sbk_rsp_t rsp;

  modport source(output valid, rsp, input ready);
  modport sink(input valid, rsp, output ready);

endinterface
