module sbk_port
  import sbk_pkg::*;
  import sbk_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX     = 0,
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    sbk_axi_if.slave axi,

    // one request queue per bank
    output logic      [NUM_BANKS-1:0] queue_valid,
    output sbk_req_t  [NUM_BANKS-1:0] queue_req,
    input  logic      [NUM_BANKS-1:0] queue_issue,
    input  sbk_dres_t [NUM_BANKS-1:0] dres,
    input  sbk_wake_t [NUM_BANKS-1:0] wake,

    // one response per cycle from the router, already steered by its port field
    input logic     rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // write buffer for the bank read mux
    output logic [WBUF_SLOTS-1:0][    LINE_W-1:0] wbuf_data,
    output logic [WBUF_SLOTS-1:0][LINE_BYTES-1:0] wbuf_strb,

    // partition errors
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line,
    input  logic                   err_ready,

    // copy of the line request pushed in the cycle before, for the prefetcher
    output sbk_pf_train_t train
);

  localparam int unsigned W_BEAT_W = AXI_DATA_W + AXI_STRB_W;

  // No transfer is taken while the port or the banks behind it are in reset.
  logic accept_enable;
  assign accept_enable = rst_n && init_done;

  // address and data registers
  axi_addr_t                aw_in;
  axi_addr_t                aw;
  logic                     aw_valid;
  logic                     aw_pop;
  logic                     aw_skid_ready;
  axi_addr_t                ar_in;
  axi_addr_t                ar;
  logic                     ar_in_excl;
  logic                     ar_excl;
  logic                     ar_valid;
  logic                     ar_pop;
  logic                     ar_skid_ready;
  logic                     w_valid;
  logic                     w_pop;
  logic                     w_skid_ready;
  logic      [W_BEAT_W-1:0] w_beat;

  assign aw_in = '{
          id: axi.awid,
          addr: axi.awaddr,
          len: axi.awlen,
          size: axi.awsize,
          burst: axi.awburst,
          lock: axi.awlock,
          user: axi.awuser
      };
  assign ar_in = '{
          id: axi.arid,
          addr: axi.araddr,
          len: axi.arlen,
          size: axi.arsize,
          burst: axi.arburst,
          lock: ar_in_excl,
          user: axi.aruser
      };
  // Whether an exclusive read is judged within one line is worked out before the AR register,
  // because its line request goes on to the bank in the next cycle. The AR register holds that
  // judgement in its lock field.
  assign ar_in_excl = axi.arlock && within_one_line(
      axi.araddr[OFFSET_W-1:0], axi.arlen, axi.arsize, axi.arburst
  );
  assign axi.awready = aw_skid_ready && accept_enable;
  assign axi.wready = w_skid_ready && accept_enable;
  assign axi.arready = ar_skid_ready && accept_enable;

  sbk_port_skid #(
      .WIDTH($bits(axi_addr_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.awvalid && accept_enable),
      .in_ready (aw_skid_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw)
  );

  sbk_port_skid #(
      .WIDTH(W_BEAT_W)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.wvalid && accept_enable),
      .in_ready (w_skid_ready),
      .in_data  ({axi.wdata, axi.wstrb}),
      .out_valid(w_valid),
      .out_ready(w_pop),
      .out_data (w_beat)
  );

  sbk_port_skid #(
      .WIDTH($bits(axi_addr_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.arvalid && accept_enable),
      .in_ready (ar_skid_ready),
      .in_data  (ar_in),
      .out_valid(ar_valid),
      .out_ready(ar_pop),
      .out_data (ar)
  );

  assign ar_excl = ar.lock;

  // read burst splitter and return buffer
  logic                                             slot_avail;
  logic       [     SLOT_W-1:0]                     slot_index;
  logic                                             slot_alloc;
  read_desc_t                                       slot_desc;
  logic                                             slot_first_ends;
  logic       [     PAGE_W-1:0]                     slot_second_addr;
  logic                                             slot_second_ends;
  logic                                             slot_second_back;
  logic                                             slot_revisit;
  logic                                             rd_want;
  logic       [ BANK_SEL_W-1:0]                     rd_bank;
  line_req_t                                        rd_req;
  logic                                             rd_trains;
  logic                                             rd_grant;
  logic                                             ar_err_valid;
  logic       [LINE_ADDR_W-1:0]                     ar_err_line;
  logic                                             ar_err_q;

  logic                                             hold_valid;
  logic       [     SLOT_W-1:0]                     hold_slot;
  logic                                             fill;
  logic                                             pop;
  logic       [     SLOT_W-1:0]                     pop_index;
  logic       [     S_ID_W-1:0]                     pop_id;
  logic                                             free;
  logic       [     SLOT_W-1:0]                     free_index;
  logic                                             read;
  logic       [     SLOT_W-1:0]                     read_index;
  logic       [     LINE_W-1:0]                     read_data;
  logic       [  RRB_LINES-1:0]                     filled;
  logic       [  RRB_LINES-1:0]                     head_flag;
  logic       [  RRB_LINES-1:0]                     link_valid;
  logic       [  RRB_LINES-1:0][        SLOT_W-1:0] link;
  read_desc_t [  RRB_LINES-1:0]                     desc;
  logic       [  RRB_LINES-1:0]                     first_ends;
  logic       [  RRB_LINES-1:0][        PAGE_W-1:0] second_addr;
  logic       [  RRB_LINES-1:0]                     second_ends;
  logic       [  RRB_LINES-1:0]                     second_back;
  logic       [  RRB_LINES-1:0]                     revisit;
  logic       [  RRB_LINES-1:0][BEATS_PER_LINE-1:0] beat_err;
  resp_e      [  RRB_LINES-1:0]                     line_resp;
  logic       [    NUM_IDS-1:0]                     id_nonempty;
  logic       [    NUM_IDS-1:0][        SLOT_W-1:0] id_head;
  logic                                             r_beat_valid;
  logic                                             r_beat_ready;
  r_beat_t                                          r_beat;
  r_beat_t                                          r_out;
  logic                                             r_out_valid;

  sbk_port_ar #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_valid        (ar_valid),
      .ar              (ar),
      .ar_excl         (ar_excl),
      .ar_pop          (ar_pop),
      .slot_avail      (slot_avail),
      .slot_index      (slot_index),
      .slot_alloc      (slot_alloc),
      .slot_desc       (slot_desc),
      .slot_first_ends (slot_first_ends),
      .slot_second_addr(slot_second_addr),
      .slot_second_ends(slot_second_ends),
      .slot_second_back(slot_second_back),
      .slot_revisit    (slot_revisit),
      .push_want       (rd_want),
      .push_bank       (rd_bank),
      .push_req        (rd_req),
      .push_trains     (rd_trains),
      .push_grant      (rd_grant),
      .hold_valid      (hold_valid),
      .hold_slot       (hold_slot),
      .err_free        (!ar_err_q),
      .err_valid       (ar_err_valid),
      .err_line        (ar_err_line)
  );

  assign fill = rsp_valid && !rsp.is_write;

  sbk_port_rrb u_rrb (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_avail      (slot_avail),
      .alloc_index      (slot_index),
      .alloc            (slot_alloc),
      .alloc_desc       (slot_desc),
      .alloc_first_ends (slot_first_ends),
      .alloc_second_addr(slot_second_addr),
      .alloc_second_ends(slot_second_ends),
      .alloc_second_back(slot_second_back),
      .alloc_revisit    (slot_revisit),
      .fill             (fill),
      .fill_index       (rsp.rtag[SLOT_W-1:0]),
      .fill_data        (rsp.data),
      .fill_beat_err    (rsp.beat_err),
      .fill_resp        (rsp.resp),
      .pop              (pop),
      .pop_index        (pop_index),
      .pop_id           (pop_id),
      .free             (free),
      .free_index       (free_index),
      .read             (read),
      .read_index       (read_index),
      .read_data        (read_data),
      .filled           (filled),
      .head_flag        (head_flag),
      .link_valid       (link_valid),
      .link             (link),
      .desc             (desc),
      .first_ends       (first_ends),
      .second_addr      (second_addr),
      .second_ends      (second_ends),
      .second_back      (second_back),
      .revisit          (revisit),
      .beat_err         (beat_err),
      .resp             (line_resp),
      .id_nonempty      (id_nonempty),
      .id_head          (id_head)
  );

  sbk_port_r u_r (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill         (fill),
      .fill_index   (rsp.rtag[SLOT_W-1:0]),
      .fill_data    (rsp.data),
      .fill_beat_err(rsp.beat_err),
      .fill_resp    (rsp.resp),
      .hold_valid   (hold_valid),
      .hold_slot    (hold_slot),
      .filled       (filled),
      .head_flag    (head_flag),
      .link_valid   (link_valid),
      .link         (link),
      .desc         (desc),
      .first_ends   (first_ends),
      .second_addr  (second_addr),
      .second_ends  (second_ends),
      .second_back  (second_back),
      .revisit      (revisit),
      .beat_err     (beat_err),
      .resp         (line_resp),
      .id_nonempty  (id_nonempty),
      .id_head      (id_head),
      .pop          (pop),
      .pop_index    (pop_index),
      .pop_id       (pop_id),
      .free         (free),
      .free_index   (free_index),
      .read         (read),
      .read_index   (read_index),
      .read_data    (read_data),
      .beat_valid   (r_beat_valid),
      .beat_ready   (r_beat_ready),
      .beat         (r_beat)
  );

  // R output register
  sbk_port_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_beat_valid),
      .in_ready (r_beat_ready),
      .in_data  (r_beat),
      .out_valid(r_out_valid),
      .out_ready(axi.rready),
      .out_data (r_out)
  );

  assign axi.rvalid = r_out_valid && rst_n;
  assign axi.rid = r_out.id;
  assign axi.rdata = r_out.data;
  assign axi.rresp = r_out.resp;
  assign axi.rlast = r_out.last;

  // write collector and response tracker
  logic                                     tag_avail;
  logic      [     WTAG_W-1:0]              tag_index;
  logic                                     beat_done;
  logic                                     beat_first;
  logic                                     beat_line;
  logic                                     beat_last;
  logic      [     WTAG_W-1:0]              beat_tag;
  logic                                     burst_excl;
  logic                                     burst_err;
  logic                                     wr_want;
  logic      [ BANK_SEL_W-1:0]              wr_bank;
  line_req_t                                wr_req;
  logic                                     wr_trains;
  logic                                     wr_grant;
  logic      [  NUM_BANKS-1:0]              wslot_free;
  logic      [  NUM_BANKS-1:0][WSLOT_W-1:0] wslot_free_index;
  logic                                     aw_err_valid;
  logic      [LINE_ADDR_W-1:0]              aw_err_line;
  logic                                     aw_err_q;
  logic                                     b_beat_valid;
  logic                                     b_beat_ready;
  b_beat_t                                  b_beat;
  b_beat_t                                  b_out;
  logic                                     b_out_valid;

  sbk_port_wcol #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_wcol (
      .clk            (clk),
      .rst_n          (rst_n),
      .aw_valid       (aw_valid),
      .aw             (aw),
      .aw_pop         (aw_pop),
      .w_valid        (w_valid),
      .w_data         (w_beat[W_BEAT_W-1:AXI_STRB_W]),
      .w_strb         (w_beat[AXI_STRB_W-1:0]),
      .w_pop          (w_pop),
      .tag_avail      (tag_avail),
      .tag_index      (tag_index),
      .beat_done      (beat_done),
      .beat_first     (beat_first),
      .beat_line      (beat_line),
      .beat_last      (beat_last),
      .beat_tag       (beat_tag),
      .burst_excl     (burst_excl),
      .burst_err      (burst_err),
      .push_want      (wr_want),
      .push_bank      (wr_bank),
      .push_req       (wr_req),
      .push_trains    (wr_trains),
      .push_grant     (wr_grant),
      .slot_free      (wslot_free),
      .slot_free_index(wslot_free_index),
      .slot_data      (wbuf_data),
      .slot_strb      (wbuf_strb),
      .err_free       (!aw_err_q),
      .err_valid      (aw_err_valid),
      .err_line       (aw_err_line)
  );

  sbk_port_b u_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .tag_avail (tag_avail),
      .tag_index (tag_index),
      .beat_done (beat_done),
      .beat_first(beat_first),
      .beat_line (beat_line),
      .beat_last (beat_last),
      .beat_tag  (beat_tag),
      .burst_id  (aw.id),
      .burst_excl(burst_excl),
      .burst_err (burst_err),
      .done_valid(rsp_valid && rsp.is_write),
      .done_tag  (rsp.rtag[WTAG_W-1:0]),
      .done_resp (rsp.resp),
      .b_valid   (b_beat_valid),
      .b_ready   (b_beat_ready),
      .b         (b_beat)
  );

  // B output register
  sbk_port_skid #(
      .WIDTH($bits(b_beat_t))
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_beat_valid),
      .in_ready (b_beat_ready),
      .in_data  (b_beat),
      .out_valid(b_out_valid),
      .out_ready(axi.bready),
      .out_data (b_out)
  );

  assign axi.bvalid = b_out_valid && rst_n;
  assign axi.bid = b_out.id;
  assign axi.bresp = b_out.resp;

  // Reads and writes meet at the bank queues. On a clash for one queue the read goes first, and
  // a write that lost a clash wins the next cycle on its bank. The read grant therefore depends
  // on registers of the write side only, which keeps the write collector off the path into
  // stage A.
  logic                  write_turn_q;
  logic [BANK_SEL_W-1:0] write_turn_bank_q;
  logic                  read_yields;
  logic                  clash;
  logic [ NUM_BANKS-1:0] space;
  logic [ MAX_BANKS-1:0] space_all;

  assign space_all = MAX_BANKS'(space);
  assign read_yields = write_turn_q && rd_bank == write_turn_bank_q;
  assign rd_grant = rd_want && space_all[rd_bank] && !read_yields;
  assign clash = rd_grant && wr_want && rd_bank == wr_bank;
  assign wr_grant = wr_want && space_all[wr_bank] && !clash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_turn_q <= 1'b0;
    end else begin
      write_turn_q <= clash;
    end
  end

  always_ff @(posedge clk) begin
    write_turn_bank_q <= wr_bank;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    logic      push;
    line_req_t push_req;

    logic      read_push;
    logic      write_push;

    assign read_push = rd_grant && rd_bank == BANK_SEL_W'(bank);
    assign write_push = wr_grant && wr_bank == BANK_SEL_W'(bank);
    assign push = read_push || write_push;
    assign push_req = read_push ? rd_req : wr_req;

    sbk_port_queue #(
        .PORT_INDEX(PORT_INDEX)
    ) u_queue (
        .clk             (clk),
        .rst_n           (rst_n),
        .push            (push),
        .push_req        (push_req),
        .space           (space[bank]),
        .bypass          (read_push),
        .bypass_req      (rd_req),
        .valid           (queue_valid[bank]),
        .req             (queue_req[bank]),
        .issue           (queue_issue[bank]),
        .dres            (dres[bank]),
        .wake            (wake[bank]),
        .wslot_free      (wslot_free[bank]),
        .wslot_free_index(wslot_free_index[bank])
    );
  end

  // prefetcher training, the read when both are pushed
  logic                   train_valid_q;
  logic [LINE_ADDR_W-1:0] train_line_q;
  logic [     PART_W-1:0] train_part_q;
  logic                   train_next;

  assign train_next = rd_grant ? rd_trains : wr_grant && wr_trains;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= train_next;
    end
  end

  always_ff @(posedge clk) begin
    if (train_next) begin
      train_line_q <= rd_grant ? rd_req.line : wr_req.line;
      train_part_q <= rd_grant ? rd_req.part : wr_req.part;
    end
  end

  assign train = '{valid: train_valid_q, line: train_line_q, part: train_part_q};

  // partition error events, one held per channel until taken
  // When every AxUSER value names a built partition, no partition error can occur and nothing is
  // held.
  if (NUM_PARTITIONS < 2 ** USER_W) begin : g_part_err
    logic [LINE_ADDR_W-1:0] ar_err_line_q;
    logic [LINE_ADDR_W-1:0] aw_err_line_q;

    // The older event is offered first, so an event that arrives on the other channel while one
    // waits for err_ready does not change the offered line.
    logic aw_err_first_q;
    logic err_show_aw;

    assign err_show_aw = aw_err_q && (!ar_err_q || aw_err_first_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ar_err_q       <= 1'b0;
        aw_err_q       <= 1'b0;
        aw_err_first_q <= 1'b0;
      end else begin
        if (ar_err_valid) begin
          ar_err_q <= 1'b1;
        end else if (err_ready && ar_err_q && !err_show_aw) begin
          ar_err_q <= 1'b0;
        end
        if (aw_err_valid) begin
          aw_err_q <= 1'b1;
        end else if (err_ready && err_show_aw) begin
          aw_err_q <= 1'b0;
        end
        if (aw_err_valid) begin
          aw_err_first_q <= 1'b0;
        end else if (ar_err_valid) begin
          aw_err_first_q <= aw_err_q;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ar_err_valid) begin
        ar_err_line_q <= ar_err_line;
      end
      if (aw_err_valid) begin
        aw_err_line_q <= aw_err_line;
      end
    end

    assign err_valid = ar_err_q || aw_err_q;
    assign err_line  = err_show_aw ? aw_err_line_q : ar_err_line_q;
  end else begin : g_no_part_err
    logic unused_err;

    assign ar_err_q   = 1'b0;
    assign aw_err_q   = 1'b0;
    assign err_valid  = 1'b0;
    assign err_line   = '0;
    assign unused_err = ^{ar_err_valid, ar_err_line, aw_err_valid, aw_err_line, err_ready};
  end

endmodule
