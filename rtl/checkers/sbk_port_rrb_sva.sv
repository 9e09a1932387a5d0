module sbk_port_rrb_sva #(
    parameter int unsigned SLOTS  = 24,
    parameter int unsigned SLOT_W = 5,
    parameter int unsigned ID_W   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc,
    input logic              alloc_avail,
    input logic [SLOT_W-1:0] alloc_index,
    input logic              fill,
    input logic [SLOT_W-1:0] fill_index,
    input logic              pop,
    input logic [SLOT_W-1:0] pop_index,
    input logic [  ID_W-1:0] pop_id,
    input logic [  ID_W-1:0] pop_desc_id,
    input logic              free,
    input logic [SLOT_W-1:0] free_index,
    input logic              read,
    input logic [SLOT_W-1:0] read_index,
    input logic [ SLOTS-1:0] free_mask,
    input logic [ SLOTS-1:0] filled,
    input logic [ SLOTS-1:0] head_flag
);

  logic [SLOT_W:0] taken;
  logic [SLOT_W:0] counted;

  // slots in use, counted by the checker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted <= '0;
    end else begin
      counted <= counted + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(free);
    end
  end

  always_comb begin
    taken = '0;
    for (int slot = 0; slot < SLOTS; slot++) taken = taken + (SLOT_W + 1)'(!free_mask[slot]);
  end

  indexes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!alloc || 32'(alloc_index) < SLOTS) && (!fill || 32'(fill_index) < SLOTS)
      && (!pop || 32'(pop_index) < SLOTS) && (!free || 32'(free_index) < SLOTS)
      && (!read || 32'(read_index) < SLOTS))
  else $error("slot index past the last slot");

  accounting :
  assert property (@(posedge clk) disable iff (!rst_n) taken == counted)
  else $error("return buffer slots in use disagree with allocations less frees");

  alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_avail && free_mask[alloc_index])
  else $error("allocation of a slot in use");

  fill_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> !free_mask[fill_index] && !filled[fill_index])
  else $error("line for a slot that is free or already filled");

  free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !free_mask[free_index])
  else $error("free of a slot not in use");

  pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_flag[pop_index])
  else $error("slot leaves its ID list out of order");

  pop_own_id :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_id == pop_desc_id)
  else $error("slot leaves the list of another ID");

  read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> filled[read_index])
  else $error("read of a slot without its line");

  no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && fill && read_index == fill_index))
  else $error("read and write of one row in a cycle");

endmodule
