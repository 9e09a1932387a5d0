// arbiter winner into bank stage A
interface sbk_bank_req_if;
  import sbk_pkg::*;

  logic                 valid;
  logic     [SRC_W-1:0] src;
  sbk_req_t             req;
  logic                 ready;

  modport arb(output valid, src, req, input ready);
  modport bank(input valid, src, req, output ready);

endinterface
