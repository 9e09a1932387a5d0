interface sbk_apb_if;
  import sbk_pkg::*;

  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  modport slave(
      input paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      output pready, prdata, pslverr
  );

  modport master(
      output paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      input pready, prdata, pslverr
  );

endinterface
