module sbk_port_sva
  import sbk_pkg::*;
#(
    // address, length, size, burst, lock and user of AW or AR
    parameter int unsigned AX_W = ADDR_W + 8 + 3 + 2 + 1 + USER_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                           awvalid,
    input logic                           awready,
    input logic [             S_ID_W-1:0] awid,
    input logic [               AX_W-1:0] aw_payload,
    input logic                           wvalid,
    input logic                           wready,
    input logic                           wlast,
    input logic [AXI_DATA_W+AXI_STRB_W:0] w_payload,
    input logic                           bvalid,
    input logic                           bready,
    input logic [             S_ID_W-1:0] bid,
    input logic [                    1:0] bresp,
    input logic                           arvalid,
    input logic                           arready,
    input logic [             S_ID_W-1:0] arid,
    input logic [               AX_W-1:0] ar_payload,
    input logic                           rvalid,
    input logic                           rready,
    input logic [             S_ID_W-1:0] rid,
    input logic [         AXI_DATA_W-1:0] rdata,
    input logic [                    1:0] rresp,
    input logic                           rlast,

    input logic                   err_valid,
    input logic                   err_ready,
    input logic [LINE_ADDR_W-1:0] err_line,

    // line requests pushed into the bank queues, and the training record
    input logic                            read_push,
    input logic          [LINE_ADDR_W-1:0] read_line,
    input logic          [     PART_W-1:0] read_part,
    input logic                            read_excl,
    input logic                            read_fixed,
    input logic                            write_push,
    input logic          [LINE_ADDR_W-1:0] write_line,
    input logic          [     PART_W-1:0] write_part,
    input logic                            write_excl,
    input logic                            write_fixed,
    input sbk_pf_train_t                   train
);

  localparam int unsigned IDS = 2 ** S_ID_W;
  localparam int unsigned COUNT_W = 16;

  // every channel
  sbk_handshake_sva #(
      .WIDTH(S_ID_W + AX_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, aw_payload})
  );

  sbk_handshake_sva #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload(w_payload)
  );

  sbk_handshake_sva #(
      .WIDTH(S_ID_W + 2)
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  sbk_handshake_sva #(
      .WIDTH(S_ID_W + AX_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, ar_payload})
  );

  sbk_handshake_sva #(
      .WIDTH(S_ID_W + AXI_DATA_W + 3)
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rvalid),
      .ready  (rready),
      .payload({rid, rdata, rresp, rlast})
  );

  sbk_handshake_sva #(
      .WIDTH(LINE_ADDR_W)
  ) u_err (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (err_valid),
      .ready  (err_ready),
      .payload(err_line)
  );

  // nothing is taken in reset or before the banks finish their sweep
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n || !init_done |-> !(awready || wready || arready))
  else $error("a ready is high in reset or before init_done");

  no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(rvalid || bvalid))
  else $error("a response is valid in reset");

  // bursts outstanding per ID, and W bursts finished
  logic [IDS-1:0][COUNT_W-1:0] reads_open;
  logic [IDS-1:0][COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] w_bursts;
  logic [COUNT_W-1:0] b_sent;
  logic r_in_burst;
  logic [S_ID_W-1:0] r_burst_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
      w_bursts    <= '0;
      b_sent      <= '0;
      r_in_burst  <= 1'b0;
      r_burst_id  <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        reads_open[id] <= reads_open[id]
            + COUNT_W'(arvalid && arready && arid == S_ID_W'(id))
            - COUNT_W'(rvalid && rready && rlast && rid == S_ID_W'(id));
        writes_open[id] <= writes_open[id]
            + COUNT_W'(awvalid && awready && awid == S_ID_W'(id))
            - COUNT_W'(bvalid && bready && bid == S_ID_W'(id));
      end
      w_bursts <= w_bursts + COUNT_W'(wvalid && wready && wlast);
      b_sent   <= b_sent + COUNT_W'(bvalid && bready);
      if (rvalid && rready) begin
        r_in_burst <= !rlast;
        r_burst_id <= rid;
      end
    end
  end

  r_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open[rid] != '0)
  else $error("R beat for an ID with no read burst open");

  b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open[bid] != '0)
  else $error("B for an ID with no write burst open");

  b_after_last_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> w_bursts != b_sent)
  else $error("B before the last W beat of its burst");

  r_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_in_burst |-> rid == r_burst_id)
  else $error("R bursts interleaved");

  // training record: the cycle after a push, the read when both are pushed, never exclusive or
  // from a FIXED burst
  logic read_trains;
  logic write_trains;

  assign read_trains  = read_push && !read_excl && !read_fixed;
  assign write_trains = !read_push && write_push && !write_excl && !write_fixed;

  train_after_push :
  assert property (@(posedge clk) disable iff (!rst_n) train.valid |-> $past(
      read_push || write_push
  ))
  else $error("training record without a push in the cycle before");

  train_not_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_push && read_excl || !read_push && write_push && write_excl |=> !train.valid)
  else $error("training record for an exclusive request");

  train_not_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_push && read_fixed || !read_push && write_push && write_fixed |=> !train.valid)
  else $error("training record for a FIXED burst");

  train_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) read_trains || write_trains |=> train.valid)
  else $error("a pushed read or write did not train");

  train_request :
  assert property (@(posedge clk) disable iff (!rst_n) train.valid |-> train.line == $past(
      read_push ? read_line : write_line
  ) && train.part == $past(
      read_push ? read_part : write_part
  ))
  else $error("training record with the wrong line or partition");

endmodule
