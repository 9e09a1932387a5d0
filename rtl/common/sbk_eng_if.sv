// one engine's requests into the engine input of one bank
interface sbk_eng_if;
  import sbk_pkg::*;

  logic     valid;
  sbk_req_t req;
  logic     ready;

  modport engine(output valid, req, input ready);
  modport queue(input valid, req, output ready);

endinterface
