module sbk_sram_2p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    // arrays of at most this many bits are built from flops
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  // A read of the row written in the same cycle returns undefined data, so callers forward.
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory [DEPTH];
    logic [WIDTH-1:0] read_q;

    always_ff @(posedge clk) begin
      if (write_en) begin
        memory[write_addr] <= write_data;
      end
      if (read_en) begin
        read_q <= memory[read_addr];
      end
    end

    assign read_data = read_q;

  end else begin : g_macros
    // macro geometry
    localparam int unsigned MACRO_ROWS = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : 512;
    localparam int unsigned MACRO_WIDTH = 32;
    localparam int unsigned ROW_W = $clog2(MACRO_ROWS);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
    localparam int unsigned TILE_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = ROW_W + TILE_W;

    logic [FULL_ADDR_W-1:0] write_full_addr;
    logic [FULL_ADDR_W-1:0] read_full_addr;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row;
    logic [     TILE_W-1:0] write_tile;
    logic [     TILE_W-1:0] read_tile;
    logic [     TILE_W-1:0] read_tile_held;
    logic [   PADDED_W-1:0] padded_write_data;
    logic [   PADDED_W-1:0] tile_read_data    [2**TILE_W];

    assign write_full_addr = FULL_ADDR_W'(write_addr);
    assign read_full_addr = FULL_ADDR_W'(read_addr);
    assign write_row = write_full_addr[ROW_W-1:0];
    assign read_row = read_full_addr[ROW_W-1:0];
    assign write_tile = write_full_addr[FULL_ADDR_W-1:ROW_W];
    assign read_tile = read_full_addr[FULL_ADDR_W-1:ROW_W];
    assign padded_write_data = PADDED_W'(write_data);

    // The macro output holds its last read, so the tile select only moves on a read.
    if (TILE_ROWS > 1) begin : g_tiles
      logic [TILE_W-1:0] read_tile_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_tile_q <= '0;
        end else if (read_en) begin
          read_tile_q <= read_tile;
        end
      end

      assign read_tile_held = read_tile_q;
    end else begin : g_one_tile
      assign read_tile_held = '0;
    end

    assign read_data = tile_read_data[read_tile_held][WIDTH-1:0];

    for (genvar tile_index = TILE_ROWS; tile_index < 2 ** TILE_W; tile_index++) begin : g_no_tile
      assign tile_read_data[tile_index] = '0;
    end

    // port A writes, port B reads
    for (genvar tile_index = 0; tile_index < TILE_ROWS; tile_index++) begin : g_tile
      logic write_selected;
      logic read_selected;

      assign write_selected = write_en && write_tile == TILE_W'(tile_index);
      assign read_selected  = read_en && read_tile == TILE_W'(tile_index);

      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] column_write_data;
        logic [MACRO_WIDTH-1:0] column_read_data;
        logic [MACRO_WIDTH-1:0] unread_data;

        assign column_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_read_data[tile_index][column*MACRO_WIDTH+:MACRO_WIDTH] = column_read_data;

        if (MACRO_ROWS == 64) begin : g_64
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk),
              .A_MEN (write_selected),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(write_row),
              .A_DIN (column_write_data),
              .A_DLY (1'b1),
              .A_DOUT(unread_data),
              .B_CLK (clk),
              .B_MEN (read_selected),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(read_row),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(column_read_data)
          );
        end else if (MACRO_ROWS == 256) begin : g_256
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (write_selected),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (write_row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (unread_data),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_selected),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (read_row),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (column_read_data),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_512
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (write_selected),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (write_row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (unread_data),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_selected),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (read_row),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (column_read_data),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end
  end

endmodule
