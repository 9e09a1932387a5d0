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

`ifdef SBK_MACRO_DPI
  // fault injection for the C++ testbench: each instance registers its scope at time 0, and the
  // harness then calls the exported functions inside that scope
  import "DPI-C" context function void sbk_macro_register(
    input int rows,
    input int width
  );

  export "DPI-C" function sbk_macro_flip;
  export "DPI-C" function sbk_macro_force;
  export "DPI-C" function sbk_macro_read32;

  function automatic void sbk_macro_flip(input int row, input int bit_index);
    memory[row][bit_index] = ~memory[row][bit_index];
  endfunction

  function automatic void sbk_macro_force(input int row, input int bit_index, input int value);
    memory[row][bit_index] = value[0];
  endfunction

  function automatic int sbk_macro_read32(input int row, input int lsb);
    logic [WIDTH+31:0] padded;
    padded = {32'b0, memory[row]};
    return int'(padded[lsb+:32]);
  endfunction

  initial sbk_macro_register(ROWS, WIDTH);
`endif

  // macro pins tied as the datasheet requires
  tie_check :
  assert property (@(posedge clk) delay_select && !bist_enable)
  else $error("sram macro model: DLY must be 1 and BIST_EN 0");

endmodule
