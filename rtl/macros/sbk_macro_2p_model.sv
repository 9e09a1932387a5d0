module sbk_macro_2p_model #(
    parameter  int unsigned ROWS   = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input  logic              a_clk,
    input  logic              a_enable,
    input  logic              a_write,
    input  logic              a_read,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [ WIDTH-1:0] a_write_data,
    input  logic [ WIDTH-1:0] a_write_mask,
    input  logic              a_delay_select,
    input  logic              a_bist_enable,
    output logic [ WIDTH-1:0] a_read_data,
    input  logic              b_clk,
    input  logic              b_enable,
    input  logic              b_write,
    input  logic              b_read,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [ WIDTH-1:0] b_write_data,
    input  logic [ WIDTH-1:0] b_write_mask,
    input  logic              b_delay_select,
    input  logic              b_bist_enable,
    output logic [ WIDTH-1:0] b_read_data
);

  logic [WIDTH-1:0] memory    [ROWS];
  logic             a_writes;
  logic             b_writes;
  logic             a_reads;
  logic             b_reads;
  logic             collision;
  logic [WIDTH-1:0] a_merged;
  logic [WIDTH-1:0] b_merged;

  assign a_writes  = a_enable && a_write;
  assign b_writes  = b_enable && b_write;
  assign a_reads   = a_enable && a_read;
  assign b_reads   = b_enable && b_read;
  assign collision = a_enable && b_enable && (a_write || b_write) && a_addr == b_addr;
  assign a_merged  = (memory[a_addr] & ~a_write_mask) | (a_write_data & a_write_mask);
  assign b_merged  = (memory[b_addr] & ~b_write_mask) | (b_write_data & b_write_mask);

  // Both ports are taken on A_CLK, because every instance runs them on one clock. The macro has no
  // conflict handling, so a write meeting the other port on its row leaves that row and both
  // outputs unknown.
  always_ff @(posedge a_clk) begin
    if (collision) begin
      if (a_writes || b_writes) begin
        memory[a_addr] <= 'x;
      end
      if (a_reads) begin
        a_read_data <= 'x;
      end
      if (b_reads) begin
        b_read_data <= 'x;
      end
    end else begin
      if (a_writes) begin
        memory[a_addr] <= a_merged;
      end
      if (b_writes) begin
        memory[b_addr] <= b_merged;
      end
      if (a_reads) begin
        a_read_data <= a_writes ? a_merged : memory[a_addr];
      end
      if (b_reads) begin
        b_read_data <= b_writes ? b_merged : memory[b_addr];
      end
    end
  end

  // macro pins tied as the datasheet requires
  a_tie_check :
  assert property (@(posedge a_clk) a_delay_select && !a_bist_enable)
  else $error("sram macro model: A_DLY must be 1 and A_BIST_EN 0");

  b_tie_check :
  assert property (@(posedge a_clk) b_delay_select && !b_bist_enable)
  else $error("sram macro model: B_DLY must be 1 and B_BIST_EN 0");

endmodule
