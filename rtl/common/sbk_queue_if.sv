// one request queue into a bank arbiter: a port queue, the engine input,
// or the bank's own fill and correction requesters
interface sbk_queue_if;
  import sbk_pkg::*;

  logic     valid;
  sbk_req_t req;
  logic     issue;

  modport source(output valid, req, input issue);
  modport arb(input valid, req, output issue);

endinterface
