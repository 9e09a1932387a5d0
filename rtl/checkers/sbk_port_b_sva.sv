module sbk_port_b_sva #(
    parameter int unsigned TAGS    = 32,
    parameter int unsigned TAG_W   = 5,
    parameter int unsigned ID_W    = 4,
    parameter int unsigned COUNT_W = 9
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc,
    input logic [TAG_W-1:0]              tag_index,
    input logic                          send,
    input logic [TAG_W-1:0]              pick_index,
    input logic                          done_valid,
    input logic [TAG_W-1:0]              done_tag,
    input logic [ TAGS-1:0]              valid,
    input logic [ TAGS-1:0][   ID_W-1:0] id,
    input logic [ TAGS-1:0][COUNT_W-1:0] count
);

  localparam int unsigned STAMP_W = 32;

  logic [TAGS-1:0][STAMP_W-1:0] stamp;
  logic [STAMP_W-1:0] serial;

  // allocation order of the bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial <= '0;
    end else if (alloc) begin
      serial <= serial + 1'b1;
      stamp[tag_index] <= serial;
    end
  end

  alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid[tag_index])
  else $error("write burst tag allocated twice");

  done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> valid[done_tag] && count[done_tag] != '0)
  else $error("write completion for a burst with no line outstanding");

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_order
    oldest_of_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        send && valid[tag] && TAG_W'(tag) != pick_index && id[tag] == id[pick_index]
        |-> stamp[tag] > stamp[pick_index])
    else $error("B leaves ahead of an older burst of its ID");
  end

endmodule
