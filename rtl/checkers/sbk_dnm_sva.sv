module sbk_dnm_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // fill requests
    input logic [  NUM_BANKS-1:0] ar_request,
    input logic [  NUM_BANKS-1:0] ar_ready,
    input logic [LINE_ADDR_W-1:0] ar_line   [NUM_BANKS],

    // write-back requests
    input logic                   wb_req_ready,
    input logic                   wb_req_valid,
    input logic [LINE_ADDR_W-1:0] wb_req_line,
    input logic                   wb_line_valid,

    // poison table
    input logic [POISON_ENTRIES-1:0] poison_valid_q,
    input logic [   LINE_ADDR_W-1:0] poison_line_q [POISON_ENTRIES],
    input logic [WORDS_PER_LINE-1:0] poison_mask_q [POISON_ENTRIES],

    // master
    input logic                  awvalid,
    input logic                  awready,
    input logic [    M_ID_W-1:0] awid,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [    M_ID_W-1:0] bid,
    input logic                  arvalid,
    input logic                  arready,
    input logic [    M_ID_W-1:0] arid,
    input logic [    ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  rvalid,
    input logic                  rready,
    input logic [    M_ID_W-1:0] rid,
    input logic                  rlast,

    input logic      err_valid,
    input err_type_e err_type
);

  localparam int unsigned IDS = 2 ** M_ID_W;
  localparam logic [7:0] BURST_LEN = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_STRB_W));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // checker's own record of outstanding bursts
  logic [IDS-1:0] write_open_q;
  logic [LINE_ADDR_W-1:0] write_line_q[IDS];
  logic [IDS-1:0] read_open_q;
  logic [LINE_ADDR_W-1:0] read_line_q[IDS];
  logic [7:0] aw_count_q;
  logic [7:0] w_count_q;
  logic [BEAT_W-1:0] w_beat_q;
  logic [BEAT_W-1:0] r_beat_q[IDS];
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open_q <= '0;
      read_open_q  <= '0;
      aw_count_q   <= '0;
      w_count_q    <= '0;
      w_beat_q     <= '0;
      for (int i = 0; i < IDS; i++) r_beat_q[i] <= '0;
    end else begin
      if (b_fire) write_open_q[bid] <= 1'b0;
      if (aw_fire) begin
        write_open_q[awid] <= 1'b1;
        write_line_q[awid] <= awaddr[ADDR_W-1:OFFSET_W];
        aw_count_q         <= aw_count_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (wlast) w_count_q <= w_count_q + 1'b1;
      end
      if (r_fire) begin
        r_beat_q[rid] <= r_beat_q[rid] + 1'b1;
        if (rlast) read_open_q[rid] <= 1'b0;
      end
      if (ar_fire) begin
        read_open_q[arid] <= 1'b1;
        read_line_q[arid] <= araddr[ADDR_W-1:OFFSET_W];
      end
    end
  end

  // Lines in flight are compared here rather than in functions of the properties, because a
  // function body reads current values while a property samples its operands.
  logic aw_line_written;
  logic aw_line_read;
  logic ar_line_written;
  logic wb_line_written;

  always_comb begin
    aw_line_written = 1'b0;
    aw_line_read    = 1'b0;
    ar_line_written = 1'b0;
    wb_line_written = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (write_open_q[i] && write_line_q[i] == awaddr[ADDR_W-1:OFFSET_W]) aw_line_written = 1'b1;
      if (read_open_q[i] && read_line_q[i] == awaddr[ADDR_W-1:OFFSET_W]) aw_line_read = 1'b1;
      if (write_open_q[i] && write_line_q[i] == araddr[ADDR_W-1:OFFSET_W]) ar_line_written = 1'b1;
      if (write_open_q[i] && write_line_q[i] == wb_req_line) wb_line_written = 1'b1;
    end
  end

  // handshakes hold until taken
  aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable(awid) && $stable(awaddr))
  else $error("sbk_dnm: AW changed before it was taken");

  w_held :
  assert property (wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("sbk_dnm: W changed before it was taken");

  ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(arid) && $stable(araddr))
  else $error("sbk_dnm: AR changed before it was taken");

  // every burst is one aligned line
  aw_line_burst :
  assert property (awvalid |-> awlen == BURST_LEN && awsize == BURST_SIZE && awburst == 2'b01 &&
                   awaddr[OFFSET_W-1:0] == '0 && awid < M_ID_W'(EB_ENTRIES))
  else $error("sbk_dnm: AW is not one line");

  ar_line_burst :
  assert property (arvalid |-> arlen == BURST_LEN && arsize == BURST_SIZE && arburst == 2'b01 &&
                   araddr[OFFSET_W-1:0] == '0)
  else $error("sbk_dnm: AR is not one line");

  w_last_on_fourth :
  assert property (wvalid |-> wlast == (w_beat_q == BEAT_W'(BEATS_PER_LINE - 1)))
  else $error("sbk_dnm: WLAST not on the last beat");

  w_after_aw :
  assert property (wvalid |-> aw_count_q != w_count_q)
  else $error("sbk_dnm: W beat ahead of its AW");

  // IDs and lines
  aw_id_free :
  assert property (aw_fire |-> !write_open_q[awid])
  else $error("sbk_dnm: AWID %0d reused while outstanding", awid);

  aw_line_single :
  assert property (aw_fire |-> !aw_line_written)
  else $error("sbk_dnm: second write of line %h outstanding", awaddr[ADDR_W-1:OFFSET_W]);

  ar_id_free :
  assert property (ar_fire |-> !read_open_q[arid])
  else $error("sbk_dnm: ARID %0d reused while outstanding", arid);

  // The fill of a line never overtakes a write of it, because AXI orders nothing between AR and AW.
  ar_after_write :
  assert property (ar_fire |-> !ar_line_written)
  else
    $error(
        "sbk_dnm: fill of line %h while a write of it is outstanding", araddr[ADDR_W-1:OFFSET_W]
    );

  aw_after_read :
  assert property (aw_fire |-> !aw_line_read)
  else
    $error(
        "sbk_dnm: write of line %h while a fill of it is outstanding", awaddr[ADDR_W-1:OFFSET_W]
    );

  b_known :
  assert property (b_fire |-> write_open_q[bid])
  else $error("sbk_dnm: B for ID %0d with no write outstanding", bid);

  r_known :
  assert property (r_fire |-> read_open_q[rid] &&
                   rlast == (r_beat_q[rid] == BEAT_W'(BEATS_PER_LINE - 1)))
  else $error("sbk_dnm: R beat for ID %0d out of its burst", rid);

  always_ready :
  assert property (rready == init_done && bready == init_done)
  else $error("sbk_dnm: R or B not always accepted");

  // request side
  fill_ready_single :
  assert property ($onehot0(ar_ready) && (ar_ready & ~ar_request) == '0)
  else $error("sbk_dnm: fill ready to more than one bank or to an idle bank");

  wb_push_ready :
  assert property (wb_req_valid |-> wb_req_ready)
  else $error("sbk_dnm: write-back pushed without room");

  wb_line_follows :
  assert property (wb_line_valid == ($past(wb_req_valid) && $past(rst_n)))
  else $error("sbk_dnm: write-back data not one cycle after its request");

  wb_no_write_pending :
  assert property (wb_req_valid |-> !wb_line_written)
  else $error("sbk_dnm: write-back of line %h while a write of it is outstanding", wb_req_line);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill
    logic [LINE_ADDR_W-1:0] line_q;
    always_ff @(posedge clk) line_q <= ar_line[b];

    fill_request_held :
    assert property (ar_request[b] && !ar_ready[b] |=> ar_request[b] && ar_line[b] == line_q)
    else $error("sbk_dnm: bank %0d fill request changed before it was taken", b);
  end

  // poison table
  for (genvar i = 0; i < POISON_ENTRIES; i++) begin : g_poison
    poison_mask_set :
    assert property (poison_valid_q[i] |-> poison_mask_q[i] != '0)
    else $error("sbk_dnm: poison entry %0d valid with an empty mask", i);

    for (genvar j = i + 1; j < POISON_ENTRIES; j++) begin : g_pair
      poison_line_single :
      assert property (!(poison_valid_q[i] && poison_valid_q[j] &&
                         poison_line_q[i] == poison_line_q[j]))
      else $error("sbk_dnm: poison entries %0d and %0d hold one line", i, j);
    end
  end

  error_types :
  assert property (err_valid |-> err_type inside {ERR_DN_WRITEBACK, ERR_POISON_FULL})
  else $error("sbk_dnm: unexpected error event type %0d", err_type);

endmodule
