// fill reads of one bank through the downstream master
interface sbk_fill_if;
  import sbk_pkg::*;

  // read address
  logic                   ar_valid;
  logic                   ar_ready;
  logic [LINE_ADDR_W-1:0] ar_line;
  logic [     MSHR_W-1:0] ar_mshr;

  // read data, always accepted
  logic                   r_valid;
  logic [     MSHR_W-1:0] r_mshr;
  logic [ AXI_DATA_W-1:0] r_data;
  logic                   r_last;
  logic                   r_err;
  logic [            1:0] r_poison;

  modport bank(
      output ar_valid, ar_line, ar_mshr,
      input ar_ready,
      input r_valid, r_mshr, r_data, r_last, r_err, r_poison
  );
  modport dnm(
      input ar_valid, ar_line, ar_mshr,
      output ar_ready,
      output r_valid, r_mshr, r_data, r_last, r_err, r_poison
  );

endinterface
