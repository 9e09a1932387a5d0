interface sbk_axi_if #(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned USER_W = 4
);
  import sbk_pkg::*;

  // write address
  logic                  awvalid;
  logic                  awready;
  logic [      ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic [    USER_W-1:0] awuser;

  // write data
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;

  // write response
  logic                  bvalid;
  logic                  bready;
  logic [      ID_W-1:0] bid;
  logic [           1:0] bresp;

  // read address
  logic                  arvalid;
  logic                  arready;
  logic [      ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic [    USER_W-1:0] aruser;

  // read data
  logic                  rvalid;
  logic                  rready;
  logic [      ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  modport slave(
      input awvalid, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser,
      output awready,
      input wvalid, wdata, wstrb, wlast,
      output wready,
      output bvalid, bid, bresp,
      input bready,
      input arvalid, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser,
      output arready,
      output rvalid, rid, rdata, rresp, rlast,
      input rready
  );

  modport master(
      output awvalid, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser,
      input awready,
      output wvalid, wdata, wstrb, wlast,
      input wready,
      input bvalid, bid, bresp,
      output bready,
      output arvalid, arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser,
      input arready,
      input rvalid, rid, rdata, rresp, rlast,
      output rready
  );

endinterface
