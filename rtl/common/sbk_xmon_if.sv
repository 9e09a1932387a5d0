// exclusive monitor check and update at bank stage D
interface sbk_xmon_if;
  import sbk_pkg::*;

  logic                   valid;
  logic                   write;
  logic                   excl;
  logic [     PORT_W-1:0] port;
  logic [     S_ID_W-1:0] axi_id;
  logic [LINE_ADDR_W-1:0] line;
  logic                   hit;
  logic                   commit;

  modport bank(output valid, write, excl, port, axi_id, line, commit, input hit);
  modport xmon(input valid, write, excl, port, axi_id, line, commit, output hit);

endinterface
