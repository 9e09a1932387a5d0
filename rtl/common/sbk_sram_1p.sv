module sbk_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    // arrays of at most this many bits are built from flops
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask,
    output logic [ WIDTH-1:0] read_data
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory [DEPTH];
    logic [WIDTH-1:0] read_q;

    always_ff @(posedge clk) begin
      if (req) begin
        if (write) begin
          memory[addr] <= (memory[addr] & ~write_mask) | (write_data & write_mask);
        end else begin
          read_q <= memory[addr];
        end
      end
    end

    assign read_data = read_q;

`ifdef SBK_MACRO_DPI
    // The testbench reaches a flop array through the same calls as a macro model, so that error
    // injection also runs in builds whose arrays are small enough for flops.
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

    initial sbk_macro_register(DEPTH, WIDTH);
`endif

  end else begin : g_macros
    // macro geometry
    localparam int unsigned MACRO_ROWS =
        (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned ROW_W = $clog2(MACRO_ROWS);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
    localparam int unsigned TILE_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = ROW_W + TILE_W;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [      ROW_W-1:0] row;
    logic [     TILE_W-1:0] tile;
    logic [     TILE_W-1:0] read_tile_held;
    logic [   PADDED_W-1:0] padded_write_data;
    logic [   PADDED_W-1:0] padded_write_mask;
    logic [   PADDED_W-1:0] tile_read_data    [2**TILE_W];

    assign full_addr = FULL_ADDR_W'(addr);
    assign row = full_addr[ROW_W-1:0];
    assign tile = full_addr[FULL_ADDR_W-1:ROW_W];
    assign padded_write_data = PADDED_W'(write_data);
    assign padded_write_mask = PADDED_W'(write_mask);

    // The macro output holds its last read, so the tile select only moves on a read.
    if (TILE_ROWS > 1) begin : g_tiles
      logic [TILE_W-1:0] read_tile_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_tile_q <= '0;
        end else if (req && !write) begin
          read_tile_q <= tile;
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

    for (genvar tile_index = 0; tile_index < TILE_ROWS; tile_index++) begin : g_tile
      logic selected;

      assign selected = req && tile == TILE_W'(tile_index);

      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] column_write_data;
        logic [MACRO_WIDTH-1:0] column_write_mask;
        logic [MACRO_WIDTH-1:0] column_read_data;

        assign column_write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign column_write_mask = padded_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_read_data[tile_index][column*MACRO_WIDTH+:MACRO_WIDTH] = column_read_data;

        if (MACRO_ROWS == 64) begin : g_64
          RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (selected),
              .A_WEN      (write),
              .A_REN      (!write),
              .A_ADDR     (row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (column_read_data),
              .A_BM       (column_write_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_ROWS == 256) begin : g_256
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (selected),
              .A_WEN      (write),
              .A_REN      (!write),
              .A_ADDR     (row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (column_read_data),
              .A_BM       (column_write_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_ROWS == 512) begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (selected),
              .A_WEN      (write),
              .A_REN      (!write),
              .A_ADDR     (row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (column_read_data),
              .A_BM       (column_write_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_1024
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (selected),
              .A_WEN      (write),
              .A_REN      (!write),
              .A_ADDR     (row),
              .A_DIN      (column_write_data),
              .A_DLY      (1'b1),
              .A_DOUT     (column_read_data),
              .A_BM       (column_write_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end
  end

endmodule
