module sbk_cover_port (
    input logic clk,
    input logic rst_n,

    input logic slot_avail,
    input logic rvalid,
    input logic rready,
    input logic err_valid,
    input logic err_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  cp_rrb_full :
  cover property (!slot_avail && rvalid && !rready);
  cp_partition_error :
  cover property (err_valid && err_ready);
  cp_partition_error_waits :
  cover property (err_valid && !err_ready);

endmodule
