module RM_IHPSG13_2P_64x32_c2 (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [5:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT
);

  sbk_macro_2p_model #(
      .ROWS (64),
      .WIDTH(32)
  ) u_model (
      .a_clk(A_CLK),
      .a_enable(A_MEN),
      .a_write(A_WEN),
      .a_read(A_REN),
      .a_addr(A_ADDR),
      .a_write_data(A_DIN),
      .a_write_mask('1),
      .a_delay_select(A_DLY),
      .a_bist_enable(1'b0),
      .a_read_data(A_DOUT),
      .b_clk(B_CLK),
      .b_enable(B_MEN),
      .b_write(B_WEN),
      .b_read(B_REN),
      .b_addr(B_ADDR),
      .b_write_data(B_DIN),
      .b_write_mask('1),
      .b_delay_select(B_DLY),
      .b_bist_enable(1'b0),
      .b_read_data(B_DOUT)
  );

endmodule
