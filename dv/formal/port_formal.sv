module port_formal
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 2,
    parameter int unsigned NUM_PARTITIONS = 8,
    // a bank that answers within ANSWER_LIMIT cycles and bursts of one beat, with the bound below
    parameter bit          PROGRESS       = 1'b0,
    parameter int unsigned ANSWER_LIMIT   = 2,
    parameter int unsigned PROGRESS_BASE  = 6
) (
    input logic clk,

    // AXI master, free within the protocol
    input logic                  awvalid,
    input logic [    S_ID_W-1:0] awid,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [    USER_W-1:0] awuser,
    input logic                  wvalid,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bready,
    input logic                  arvalid,
    input logic [    S_ID_W-1:0] arid,
    input logic [    ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arlock,
    input logic [    USER_W-1:0] aruser,
    input logic                  rready,
    input logic                  err_ready,

    // bank choices
    input logic      [NUM_BANKS-1:0] issue,
    input logic      [NUM_BANKS-1:0] result_own,
    input logic      [NUM_BANKS-1:0] result_other,
    input logic      [NUM_BANKS-1:0] result_accept,
    input sbk_dres_t [NUM_BANKS-1:0] result_noise,
    input sbk_wake_t [NUM_BANKS-1:0] wake,
    input logic                      answer,
    input logic                      answer_write,
    input logic      [ RTAG_W-1:0]   answer_tag,
    input logic                      answer_fail,

    // symbolic burst: the ordinal-th burst with this ID, and one failing line
    input logic [     S_ID_W-1:0] sym_id,
    input logic [            3:0] sym_ordinal,
    input logic [LINE_ADDR_W-1:0] sym_line
);

  localparam int unsigned PORT_INDEX = 0;
  localparam int unsigned INFLIGHT = 3;
  // read slots and write tags both fit in 32
  localparam int unsigned TAGS = 32;
  localparam int unsigned COUNT_W = 4;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // the symbolic values hold from the first cycle
  logic [S_ID_W+COUNT_W+LINE_ADDR_W-1:0] sym_first;

  always_ff @(posedge clk) sym_first <= {sym_id, sym_ordinal, sym_line};

  always_comb begin
    if (started) assume ({sym_id, sym_ordinal, sym_line} == sym_first);
  end

  // unit under proof
  sbk_axi_if #(
      .ID_W  (S_ID_W),
      .USER_W(USER_W)
  ) axi ();

  logic      [ NUM_BANKS-1:0] queue_valid;
  sbk_req_t  [ NUM_BANKS-1:0] queue_req;
  sbk_dres_t [ NUM_BANKS-1:0] dres;
  logic                       rsp_valid;
  sbk_rsp_t                   rsp;
  logic      [WBUF_SLOTS-1:0][    LINE_W-1:0] wbuf_data;
  logic      [WBUF_SLOTS-1:0][LINE_BYTES-1:0] wbuf_strb;
  logic                       err_valid;
  logic      [LINE_ADDR_W-1:0] err_line;
  sbk_pf_train_t              train;

  assign axi.awvalid = awvalid;
  assign axi.awid    = awid;
  assign axi.awaddr  = awaddr;
  assign axi.awlen   = awlen;
  assign axi.awsize  = awsize;
  assign axi.awburst = awburst;
  assign axi.awlock  = awlock;
  assign axi.awcache = '0;
  assign axi.awprot  = '0;
  assign axi.awqos   = '0;
  assign axi.awuser  = awuser;
  assign axi.wvalid  = wvalid;
  assign axi.wdata   = wdata;
  assign axi.wstrb   = wstrb;
  assign axi.wlast   = wlast;
  assign axi.bready  = bready;
  assign axi.arvalid = arvalid;
  assign axi.arid    = arid;
  assign axi.araddr  = araddr;
  assign axi.arlen   = arlen;
  assign axi.arsize  = arsize;
  assign axi.arburst = arburst;
  assign axi.arlock  = arlock;
  assign axi.arcache = '0;
  assign axi.arprot  = '0;
  assign axi.arqos   = '0;
  assign axi.aruser  = aruser;
  assign axi.rready  = rready;

  sbk_port #(
      .PORT_INDEX    (PORT_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (1'b1),
      .axi        (axi),
      .queue_valid(queue_valid),
      .queue_req  (queue_req),
      .queue_issue(issue),
      .dres       (dres),
      .wake       (wake),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp),
      .wbuf_data  (wbuf_data),
      .wbuf_strb  (wbuf_strb),
      .err_valid  (err_valid),
      .err_line   (err_line),
      .err_ready  (err_ready),
      .train      (train)
  );

  // AXI rules of the slave ports
  function automatic logic legal_burst(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
    logic [ADDR_W:0] last_byte;
    logic            legal;
    legal = size <= 3'd4 && burst != 2'b11;
    if (burst == BURST_WRAP) begin
      legal = legal && len inside {8'd1, 8'd3, 8'd7, 8'd15}
          && (addr & ((ADDR_W'(1) << size) - 1'b1)) == '0;
    end
    if (burst == BURST_INCR) begin
      last_byte = (ADDR_W + 1)'(addr >> size << size) + ((ADDR_W + 1)'(len) + 1'b1 << size) - 1'b1;
      legal = legal && last_byte[ADDR_W:12] == (ADDR_W - 11)'(addr[ADDR_W-1:12]);
    end
    return legal;
  endfunction

  logic aw_wait;
  logic w_wait;
  logic ar_wait;
  logic [ADDR_W+15:0] aw_held;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held;
  logic [ADDR_W+15:0] ar_held;

  always_ff @(posedge clk) begin
    aw_wait <= started && awvalid && !axi.awready;
    w_wait  <= started && wvalid && !axi.wready;
    ar_wait <= started && arvalid && !axi.arready;
    aw_held <= {awid, awaddr, awlen, awsize, awburst, awlock, awuser};
    w_held  <= {wdata, wstrb, wlast};
    ar_held <= {arid, araddr, arlen, arsize, arburst, arlock, aruser};
  end

  always_comb begin
    if (!started) begin
      assume (!awvalid && !wvalid && !arvalid);
    end
    if (aw_wait) assume (awvalid && aw_held == {awid, awaddr, awlen, awsize, awburst, awlock, awuser});
    if (w_wait) assume (wvalid && w_held == {wdata, wstrb, wlast});
    if (ar_wait) assume (arvalid && ar_held == {arid, araddr, arlen, arsize, arburst, arlock, aruser});
    if (awvalid) assume (legal_burst(awaddr, awlen, awsize, awburst));
    if (arvalid) assume (legal_burst(araddr, arlen, arsize, arburst));
  end

  // bank model: the requests of this port in stages T to D, in order
  logic [NUM_BANKS-1:0][INFLIGHT-1:0][RTAG_W:0] stage_key;
  logic [NUM_BANKS-1:0][INFLIGHT-1:0][LINE_ADDR_W-1:0] stage_line;
  logic [NUM_BANKS-1:0][1:0] stage_count;

  // Read responses are owed by tag, one per line request. Every line request of a write burst
  // carries the burst's tag, so writes are owed as counts, apart for the failing line.
  localparam int unsigned OWED_W = 8;

  logic [TAGS-1:0]                   owed_read;
  logic [TAGS-1:0]                   owed_read_fail;
  logic [TAGS-1:0][OWED_W-1:0]       owed_write;
  logic [TAGS-1:0][OWED_W-1:0]       owed_fail;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      dres[bank] = result_noise[bank];
      if (result_own[bank]) begin
        dres[bank].valid  = 1'b1;
        dres[bank].src    = SRC_W'(PORT_INDEX);
        dres[bank].accept = result_accept[bank];
        if (!result_accept[bank]) assume (result_noise[bank].reason != RSN_NONE);
      end else if (result_other[bank]) begin
        assume (result_noise[bank].src != SRC_W'(PORT_INDEX));
        dres[bank].valid = 1'b1;
      end else begin
        dres[bank].valid = 1'b0;
      end
      if (result_own[bank]) assume (stage_count[bank] != '0);
      // a request enters A only behind room in the stages
      if (issue[bank]) begin
        assume (queue_valid[bank]);
        assume (32'(stage_count[bank]) - 32'(result_own[bank]) < INFLIGHT);
      end
    end
  end

  // The answer names an owed response. The symbolic line fails, so its responses mark their bursts.
  logic answer_ok;
  logic answer_fails;

  always_comb begin
    if (answer_write) begin
      answer_ok = answer_fail ? owed_fail[answer_tag] != '0
          : owed_write[answer_tag] != owed_fail[answer_tag];
      answer_fails = answer_fail;
    end else begin
      answer_ok = owed_read[answer_tag];
      answer_fails = owed_read_fail[answer_tag];
    end
    assume (!answer || (32'(answer_tag) < TAGS && answer_ok));
    rsp_valid    = answer;
    rsp          = '0;
    rsp.is_write = answer_write;
    rsp.port     = PORT_W'(PORT_INDEX);
    rsp.rtag     = answer_tag;
    rsp.resp     = answer_fails ? RESP_SLVERR : RESP_OKAY;
    rsp.beat_err = (answer_fails && !answer_write) ? '1 : '0;
  end

  logic [NUM_BANKS-1:0] accepted;
  logic [NUM_BANKS-1:0][RTAG_W:0] head_key;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      accepted[bank] = result_own[bank] && result_accept[bank];
      head_key[bank] = stage_key[bank][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      stage_count <= '0;
      owed_read   <= '0;
      owed_write  <= '0;
      owed_fail   <= '0;
    end else begin
      if (answer && !answer_write) owed_read[answer_tag] <= 1'b0;
      for (int tag = 0; tag < TAGS; tag++) begin
        logic [OWED_W-1:0] add;
        logic [OWED_W-1:0] add_fail;
        add      = '0;
        add_fail = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (accepted[bank] && head_key[bank] == {1'b1, RTAG_W'(tag)}) begin
            add = add + 1'b1;
            if (stage_line[bank][0] == sym_line) add_fail = add_fail + 1'b1;
          end
        end
        owed_write[tag] <= owed_write[tag] + add
            - OWED_W'(answer && answer_write && answer_tag == RTAG_W'(tag));
        owed_fail[tag] <= owed_fail[tag] + add_fail
            - OWED_W'(answer && answer_write && answer_fail && answer_tag == RTAG_W'(tag));
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (result_own[bank] && !result_accept[bank]) begin
          // a reject kills the younger requests of the source, and the one entering A
          stage_count[bank] <= '0;
        end else begin
          if (accepted[bank]) begin
            if (!head_key[bank][RTAG_W]) begin
              owed_read[head_key[bank][RTAG_W-1:0]] <= 1'b1;
              owed_read_fail[head_key[bank][RTAG_W-1:0]] <= stage_line[bank][0] == sym_line;
            end
            for (int entry = 0; entry < INFLIGHT - 1; entry++) begin
              stage_key[bank][entry]  <= stage_key[bank][entry+1];
              stage_line[bank][entry] <= stage_line[bank][entry+1];
            end
          end
          if (issue[bank]) begin
            stage_key[bank][32'(stage_count[bank])-32'(accepted[bank])] <=
                {queue_req[bank].op == OP_WRITE, queue_req[bank].rtag};
            stage_line[bank][32'(stage_count[bank])-32'(accepted[bank])] <= queue_req[bank].line;
          end
          stage_count[bank] <= stage_count[bank] - 2'(accepted[bank]) + 2'(issue[bank]);
        end
      end
    end
  end

  // read tags stay unique while owed, and write counts stay in range
  always_comb begin
    if (started && !PROGRESS) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (accepted[bank]) assert (32'(head_key[bank][RTAG_W-1:0]) < TAGS);
        if (accepted[bank] && !head_key[bank][RTAG_W]) begin
          assert (!owed_read[head_key[bank][RTAG_W-1:0]]);
        end
        if (accepted[bank] && head_key[bank][RTAG_W]) begin
          assert (owed_write[head_key[bank][RTAG_W-1:0]] != '1);
        end
        if (issue[bank]) assert (queue_req[bank].port == PORT_W'(PORT_INDEX));
        if (issue[bank]) assert (queue_req[bank].op inside {OP_READ, OP_WRITE});
        if (issue[bank]) assert (32'(queue_req[bank].part) < NUM_PARTITIONS);
      end
    end
  end

  // reads of the symbolic ID
  logic                   ar_take;
  logic                   r_take;
  logic [    COUNT_W-1:0] ar_count;
  logic [    COUNT_W-1:0] r_count;
  logic [            7:0] r_beat;
  logic                   read_known;
  logic [            7:0] read_len;
  logic [LINE_ADDR_W-1:0] read_line;
  logic                   read_part_err;

  assign ar_take = started && arvalid && axi.arready && arid == sym_id;
  assign r_take  = started && axi.rvalid && rready && axi.rid == sym_id;

  always_ff @(posedge clk) begin
    if (!started) begin
      ar_count   <= '0;
      r_count    <= '0;
      r_beat     <= '0;
      read_known <= 1'b0;
    end else begin
      if (ar_take && ar_count != '1) ar_count <= ar_count + 1'b1;
      if (ar_take && ar_count == sym_ordinal) begin
        read_known    <= 1'b1;
        read_len      <= arlen;
        read_line     <= araddr[ADDR_W-1:OFFSET_W];
        read_part_err <= 32'(aruser) >= NUM_PARTITIONS;
      end
      if (r_take) begin
        r_beat <= axi.rlast ? '0 : r_beat + 1'b1;
        if (axi.rlast) r_count <= r_count + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && ar_count != '1 && !PROGRESS) begin
      // no read response without its request
      assert (r_count <= ar_count);
      if (axi.rvalid && axi.rid == sym_id) assert (r_count < ar_count);

      // the burst of the symbolic ordinal returns in its place, whole
      if (axi.rvalid && axi.rid == sym_id && r_count == sym_ordinal) begin
        assert (read_known);
        assert (axi.rlast == (r_beat == read_len));
        if (r_beat == '0) assert ((axi.rresp == RESP_SLVERR) == (read_part_err || read_line == sym_line));
      end
    end
  end

  // writes of the symbolic ID
  function automatic logic covers_line(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst,
                                       input logic [LINE_ADDR_W-1:0] line);
    logic [ADDR_W:0] first_byte;
    logic [ADDR_W:0] last_byte;
    logic [ADDR_W:0] total;
    total = (ADDR_W + 1)'(len) + 1'b1 << size;
    if (burst == BURST_FIXED) begin
      first_byte = (ADDR_W + 1)'(addr);
      last_byte  = first_byte;
    end else if (burst == BURST_WRAP) begin
      first_byte = (ADDR_W + 1)'(addr) & ~(total - 1'b1);
      last_byte  = first_byte + total - 1'b1;
    end else begin
      first_byte = (ADDR_W + 1)'(addr);
      last_byte  = (ADDR_W + 1)'(addr >> size << size) + total - 1'b1;
    end
    return (LINE_ADDR_W + 1)'(line) >= first_byte[ADDR_W:OFFSET_W]
        && (LINE_ADDR_W + 1)'(line) <= last_byte[ADDR_W:OFFSET_W];
  endfunction

  logic               aw_take;
  logic               b_take;
  logic [COUNT_W-1:0] aw_count;
  logic [COUNT_W-1:0] b_count;
  logic               write_known;
  logic               write_fails;

  assign aw_take = started && awvalid && axi.awready && awid == sym_id;
  assign b_take  = started && axi.bvalid && bready && axi.bid == sym_id;

  always_ff @(posedge clk) begin
    if (!started) begin
      aw_count    <= '0;
      b_count     <= '0;
      write_known <= 1'b0;
    end else begin
      if (aw_take && aw_count != '1) aw_count <= aw_count + 1'b1;
      if (aw_take && aw_count == sym_ordinal) begin
        write_known <= 1'b1;
        write_fails <= 32'(awuser) >= NUM_PARTITIONS
            || covers_line(awaddr, awlen, awsize, awburst, sym_line);
      end
      if (b_take) b_count <= b_count + 1'b1;
    end
  end

  always_comb begin
    if (started && aw_count != '1 && !PROGRESS) begin
      // no write response without its request
      assert (b_count <= aw_count);
      if (axi.bvalid && axi.bid == sym_id) assert (b_count < aw_count);

      // the response of the symbolic ordinal is the one of its own lines
      if (axi.bvalid && axi.bid == sym_id && b_count == sym_ordinal) begin
        assert (write_known);
        assert ((axi.bresp == RESP_SLVERR) == write_fails);
      end
    end
  end

  // The bank model of the progress task takes and answers every request in time. The checks above
  // are left to port.ci, which proves them with a free bank model.
  if (PROGRESS) begin : g_progress
    localparam int unsigned ORDER_DEPTH = 16;
    localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
    localparam int unsigned AGE_W = 5;

    // owed responses in the order the bank accepted them
    logic [ORDER_DEPTH-1:0][RTAG_W:0] order_key;
    logic [ORDER_DEPTH-1:0]           order_fail;
    logic [    ORDER_W-1:0]           order_head;
    logic [    ORDER_W-1:0]           order_tail;
    logic [      ORDER_W:0]           order_count;
    logic [      AGE_W-1:0]           order_wait;
    logic [NUM_BANKS-1:0][ORDER_W-1:0] push_slot;
    logic [      ORDER_W:0]           pushed;

    always_comb begin
      pushed = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        push_slot[bank] = order_tail + ORDER_W'(pushed);
        pushed = pushed + (ORDER_W + 1)'(accepted[bank]);
      end
    end

    always_ff @(posedge clk) begin
      if (!started) begin
        order_head  <= '0;
        order_tail  <= '0;
        order_count <= '0;
        order_wait  <= '0;
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (accepted[bank]) begin
            order_key[push_slot[bank]]  <= head_key[bank];
            order_fail[push_slot[bank]] <= stage_line[bank][0] == sym_line;
          end
        end
        order_tail  <= order_tail + ORDER_W'(pushed);
        order_head  <= order_head + ORDER_W'(answer);
        order_count <= order_count + pushed - (ORDER_W + 1)'(answer);
        order_wait  <= (answer || order_count == '0) ? '0 : order_wait + 1'b1;
      end
    end

    always_comb begin
      assume (rready && bready && err_ready);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        assume (issue[bank] == (queue_valid[bank] && stage_count[bank] != 2'(INFLIGHT)));
        assume (result_own[bank] == (stage_count[bank] != '0));
        assume (result_accept[bank] && !result_other[bank]);
      end
      assume (32'(order_count) < ORDER_DEPTH - NUM_BANKS);
      if (answer) begin
        assume (order_count != '0);
        assume ({answer_write, answer_tag} == order_key[order_head]);
        assume (answer_fail == order_fail[order_head]);
      end
      if (order_count != '0 && 32'(order_wait) + 1 >= ANSWER_LIMIT) assume (answer);

      // bursts of one beat, and W with or after its AW
      if (arvalid) assume (arlen == '0);
      if (awvalid) assume (awlen == '0);
      if (wvalid) assume (wlast);
    end

    // W beats owed by accepted AWs, which the master sends at once
    logic [4:0] w_owed;

    always_ff @(posedge clk) begin
      if (!started) w_owed <= '0;
      else w_owed <= w_owed + 5'(awvalid && axi.awready) - 5'(wvalid && axi.wready);
    end

    always_comb begin
      if (started) assume (wvalid == (w_owed != '0 || (awvalid && axi.awready)));
    end

    // every other burst open at the port while the tracked one is open
    logic [4:0] open_bursts;
    logic [4:0] read_ahead;
    logic [4:0] write_ahead;
    logic [AGE_W-1:0] read_age;
    logic [AGE_W-1:0] write_age;
    logic read_open;
    logic write_open;

    always_ff @(posedge clk) begin
      if (!started) begin
        open_bursts <= '0;
        read_age    <= '0;
        write_age   <= '0;
      end else begin
        open_bursts <= open_bursts + 5'(arvalid && axi.arready) + 5'(awvalid && axi.awready)
            - 5'(axi.rvalid && rready && axi.rlast) - 5'(axi.bvalid && bready);
        if (ar_take && ar_count == sym_ordinal) begin
          read_ahead <= open_bursts + 5'(awvalid && axi.awready);
          read_age   <= '0;
        end else if (read_open && read_age != '1) begin
          read_ahead <= read_ahead + 5'(arvalid && axi.arready) + 5'(awvalid && axi.awready);
          read_age   <= read_age + 1'b1;
        end
        if (aw_take && aw_count == sym_ordinal) begin
          write_ahead <= open_bursts + 5'(arvalid && axi.arready);
          write_age   <= '0;
        end else if (write_open && write_age != '1) begin
          write_ahead <= write_ahead + 5'(arvalid && axi.arready) + 5'(awvalid && axi.awready);
          write_age   <= write_age + 1'b1;
        end
      end
    end

    assign read_open  = read_known && r_count <= sym_ordinal && ar_count != '1;
    assign write_open = write_known && b_count <= sym_ordinal && aw_count != '1;

    // the tracked burst of each direction is answered within its bound
    always_comb begin
      if (started && read_open) begin
        assert (32'(read_age) <= PROGRESS_BASE + ANSWER_LIMIT * (32'(read_ahead) + 1));
      end
      if (started && write_open) begin
        assert (32'(write_age) <= PROGRESS_BASE + ANSWER_LIMIT * (32'(write_ahead) + 1));
      end
    end
  end

endmodule
