module sbk_sram_2p_sva #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr,
    input logic              read_en,
    input logic [ADDR_W-1:0] read_addr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); known_write :
  assert property (!$isunknown(write_en) && (!write_en || !$isunknown(write_addr)))
  else $error("sbk_sram_2p: unknown write request");

  known_read :
  assert property (!$isunknown(read_en) && (!read_en || !$isunknown(read_addr)))
  else $error("sbk_sram_2p: unknown read request");

  write_address_in_range :
  assert property (write_en |-> 32'(write_addr) < DEPTH)
  else $error("sbk_sram_2p: write address %0d past depth %0d", write_addr, DEPTH);

  read_address_in_range :
  assert property (read_en |-> 32'(read_addr) < DEPTH)
  else $error("sbk_sram_2p: read address %0d past depth %0d", read_addr, DEPTH);

endmodule
