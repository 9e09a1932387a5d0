// exclusive monitor check and update at bank stage D
// The answer to the check at D comes from a register of the monitor, loaded one cycle ahead for
// the request at C, or for the one at D while D holds.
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
  logic                   hold;
  logic [     PORT_W-1:0] c_port;
  logic [     S_ID_W-1:0] c_axi_id;
  logic [LINE_ADDR_W-1:0] c_line;

  modport bank(
      output valid, write, excl, port, axi_id, line, commit, hold, c_port, c_axi_id, c_line,
      input hit
  );
  modport xmon(
      input valid, write, excl, port, axi_id, line, commit, hold, c_port, c_axi_id, c_line,
      output hit
  );

endinterface
