module sbk_sram_1p_sva #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req,
    input logic              write,
    input logic [ADDR_W-1:0] addr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); known_request :
  assert property (!$isunknown(req) && (!req || !$isunknown({write, addr})))
  else $error("sbk_sram_1p: unknown request");

  address_in_range :
  assert property (req |-> 32'(addr) < DEPTH)
  else $error("sbk_sram_1p: address %0d past depth %0d", addr, DEPTH);

endmodule
