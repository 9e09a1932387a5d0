module sbk_macro_1p_model #(
    parameter  int unsigned ROWS   = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic              read,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic              delay_select,
    input  logic              bist_enable,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory [ROWS];
  logic [WIDTH-1:0] merged;

  assign merged = (memory[addr] & ~write_mask) | (write_data & write_mask);

  // A read together with a write returns the merged word, and the output holds between reads.
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= merged;
      end
      if (read) begin
        read_data <= write ? merged : memory[addr];
      end
    end
  end

  // macro pins tied as the datasheet requires
  tie_check :
  assert property (@(posedge clk) delay_select && !bist_enable)
  else $error("sram macro model: DLY must be 1 and BIST_EN 0");

endmodule
