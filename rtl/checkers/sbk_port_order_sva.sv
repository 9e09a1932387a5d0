module sbk_port_order_sva
  import sbk_pkg::*;
#(
    // read bursts of one ID tracked at once, more than a port can hold
    parameter int unsigned DEPTH = 32,
    // A port frees a write tag when its B enters the output register, so AWs accepted and not
    // yet answered can exceed the 32 write tags by the B responses held there.
    parameter int unsigned WRITE_LIMIT = 64
) (
    input logic clk,
    input logic rst_n,

    input logic              ar_take,
    input logic [S_ID_W-1:0] ar_id,
    input logic [       7:0] ar_len,
    input logic              r_take,
    input logic [S_ID_W-1:0] r_id,
    input logic              r_last,
    input logic              r_valid,
    input logic              aw_take,
    input logic [S_ID_W-1:0] aw_id,
    input logic              b_take,
    input logic [S_ID_W-1:0] b_id,
    input logic              b_valid
);

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_LIMIT) + 1;

  // burst lengths of each ID in AR order
  logic [NUM_IDS-1:0][  DEPTH-1:0][7:0] read_len;
  logic [NUM_IDS-1:0][INDEX_W-1:0]      read_head;
  logic [NUM_IDS-1:0][INDEX_W-1:0]      read_tail;
  logic [NUM_IDS-1:0][COUNT_W-1:0]      read_open;
  logic [        7:0]                   r_beat;
  logic [NUM_IDS-1:0][WRITE_COUNT_W-1:0] write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head  <= '0;
      read_tail  <= '0;
      read_open  <= '0;
      r_beat     <= '0;
      write_open <= '0;
    end else begin
      if (ar_take) begin
        read_len[ar_id][read_tail[ar_id]] <= ar_len;
        read_tail[ar_id] <= read_tail[ar_id] + 1'b1;
      end
      if (r_take) r_beat <= r_last ? '0 : r_beat + 1'b1;
      if (r_take && r_last) read_head[r_id] <= read_head[r_id] + 1'b1;
      for (int id = 0; id < NUM_IDS; id++) begin
        read_open[id] <= read_open[id] + COUNT_W'(ar_take && ar_id == S_ID_W'(id))
            - COUNT_W'(r_take && r_last && r_id == S_ID_W'(id));
        write_open[id] <= write_open[id] + WRITE_COUNT_W'(aw_take && aw_id == S_ID_W'(id))
            - WRITE_COUNT_W'(b_take && b_id == S_ID_W'(id));
      end
    end
  end

  // nothing lost track of
  read_tracking_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> 32'(read_open[ar_id]) < DEPTH);

  write_tracking_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> 32'(write_open[aw_id]) < WRITE_LIMIT);

  // one response per burst, in AR and AW order within an ID
  read_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> read_open[r_id] != '0)
  else $error("sbk_port: R beat with ID %0d and no open burst", r_id);

  read_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_take |-> r_last == (r_beat == read_len[r_id][read_head[r_id]]))
  else $error("sbk_port: R burst of ID %0d does not match the oldest open AR of that ID", r_id);

  write_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> write_open[b_id] != '0)
  else $error("sbk_port: B with ID %0d and no open burst", b_id);

endmodule
