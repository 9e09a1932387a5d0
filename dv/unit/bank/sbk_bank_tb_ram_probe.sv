// bound into every single-port RAM wrapper. It names the wrapper to the bench and reaches the
// stored bits of its macro models by hierarchical reference, for fault injection.
module sbk_bank_tb_ram_probe
  import sbk_bank_tb_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned FLOP_MAX_BITS = 4096
) (
    input logic clk
);

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam int unsigned MACRO_ROWS =
      (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned TILE_ROWS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  int id;

  // pending stored-bit changes, applied on the falling edge by the macro they fall in
  int op_tile[$];
  int op_column[$];
  int op_row[$];
  int op_bit[$];
  int op_value[$];
  // stuck bits, set again after every write
  int stuck_tile[$];
  int stuck_column[$];
  int stuck_row[$];
  int stuck_bit[$];
  int stuck_value[$];

  int read_row;
  bit read_pending;
  logic [MACRO_WIDTH-1:0] window[TILE_ROWS][TILE_COLUMNS];

  initial begin
    id = ram_path.size();
    ram_path.push_back($sformatf("%m"));
    ram_depth.push_back(DEPTH);
    ram_width.push_back(USE_FLOPS ? 0 : WIDTH);
    read_row = 0;
    read_pending = 0;
  end

  // requests for this wrapper, taken on the rising edge
  always @(posedge clk) begin
    op_tile.delete();
    op_column.delete();
    op_row.delete();
    op_bit.delete();
    op_value.delete();
    for (int i = ram_q.size() - 1; i >= 0; i--) begin
      if (ram_q[i].ram == id) begin
        int row, bit_index;
        row = ram_q[i].row;
        bit_index = ram_q[i].bit_index;
        case (ram_q[i].op)
          RAM_FLIP, RAM_STICK: begin
            op_tile.push_back(row / MACRO_ROWS);
            op_column.push_back(bit_index / MACRO_WIDTH);
            op_row.push_back(row % MACRO_ROWS);
            op_bit.push_back(bit_index % MACRO_WIDTH);
            op_value.push_back(ram_q[i].op == RAM_FLIP ? -1 : ram_q[i].value);
            if (ram_q[i].op == RAM_STICK) begin
              stuck_tile.push_back(row / MACRO_ROWS);
              stuck_column.push_back(bit_index / MACRO_WIDTH);
              stuck_row.push_back(row % MACRO_ROWS);
              stuck_bit.push_back(bit_index % MACRO_WIDTH);
              stuck_value.push_back(ram_q[i].value);
            end
          end
          RAM_UNSTICK: begin
            stuck_tile.delete();
            stuck_column.delete();
            stuck_row.delete();
            stuck_bit.delete();
            stuck_value.delete();
          end
          default: begin
            read_row = row;
            read_pending = 1;
          end
        endcase
        ram_q.delete(i);
      end
    end
  end

  // the row asked for, gathered on the falling edge
  always @(negedge clk) begin
    if (read_pending) begin
      ram_row = '0;
      for (int c = 0; c < TILE_COLUMNS; c++) ram_row[c*MACRO_WIDTH+:MACRO_WIDTH] = window[read_row/MACRO_ROWS][c];
      ram_row_valid = 1;
      read_pending = 0;
    end
  end

  if (!USE_FLOPS) begin : g_reach
    for (genvar t = 0; t < TILE_ROWS; t++) begin : g_tile
      for (genvar c = 0; c < TILE_COLUMNS; c++) begin : g_column
        if (MACRO_ROWS == 256) begin : g_256
          assign window[t][c] = g_macros.g_tile[t].g_column[c].g_256.u_macro.u_model.memory[read_row%MACRO_ROWS];
          always @(negedge clk) begin
            foreach (op_tile[i]) begin
              if (op_tile[i] == t && op_column[i] == c) begin
                if (op_value[i] < 0)
                  g_macros.g_tile[t].g_column[c].g_256.u_macro.u_model.memory[op_row[i]][op_bit[i]] =
                      !g_macros.g_tile[t].g_column[c].g_256.u_macro.u_model.memory[op_row[i]][op_bit[i]];
              end
            end
            foreach (stuck_tile[i]) begin
              if (stuck_tile[i] == t && stuck_column[i] == c)
                g_macros.g_tile[t].g_column[c].g_256.u_macro.u_model.memory[stuck_row[i]][stuck_bit[i]] =
                    stuck_value[i][0];
            end
          end
        end else if (MACRO_ROWS == 1024) begin : g_1024
          assign window[t][c] = g_macros.g_tile[t].g_column[c].g_1024.u_macro.u_model.memory[read_row%MACRO_ROWS];
          always @(negedge clk) begin
            foreach (op_tile[i]) begin
              if (op_tile[i] == t && op_column[i] == c) begin
                if (op_value[i] < 0)
                  g_macros.g_tile[t].g_column[c].g_1024.u_macro.u_model.memory[op_row[i]][op_bit[i]] =
                      !g_macros.g_tile[t].g_column[c].g_1024.u_macro.u_model.memory[op_row[i]][op_bit[i]];
              end
            end
            foreach (stuck_tile[i]) begin
              if (stuck_tile[i] == t && stuck_column[i] == c)
                g_macros.g_tile[t].g_column[c].g_1024.u_macro.u_model.memory[stuck_row[i]][stuck_bit[i]] =
                    stuck_value[i][0];
            end
          end
        end else begin : g_other
          assign window[t][c] = '0;
        end
      end
    end
  end else begin : g_flops
    for (genvar t = 0; t < TILE_ROWS; t++) begin : g_tile
      for (genvar c = 0; c < TILE_COLUMNS; c++) begin : g_column
        assign window[t][c] = '0;
      end
    end
  end

endmodule

bind sbk_sram_1p sbk_bank_tb_ram_probe #(
    .DEPTH        (DEPTH),
    .WIDTH        (WIDTH),
    .FLOP_MAX_BITS(FLOP_MAX_BITS)
) u_tb_ram_probe (
    .clk(clk)
);
