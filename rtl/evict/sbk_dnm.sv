module sbk_dnm
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    sbk_fill_if.dnm   fill[NUM_BANKS],
    sbk_wb_if.dnm     wb,
    sbk_axi_if.master axi,
    sbk_evt_if.source evt
);

  localparam int unsigned SEL_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned BANK_SPAN = 2 ** SEL_W;
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned FILL_INDEX_W = BANK_BITS + MSHR_W;
  localparam int unsigned FILL_IDS = NUM_BANKS * MAX_MSHRS;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned POISON_W = $clog2(POISON_ENTRIES);

  // burst attributes
  localparam logic [7:0] BURST_LEN = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] LINE_CACHE = 4'b0011;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  typedef logic [WORDS_PER_LINE-1:0] word_mask_t;

  function automatic logic [LINE_BYTES-1:0] word_to_byte(input word_mask_t words);
    logic [LINE_BYTES-1:0] bytes;
    for (int i = 0; i < LINE_BYTES; i++) begin
      bytes[i] = words[i/WORD_BYTES];
    end
    return bytes;
  endfunction

  function automatic logic [SEL_W-1:0] next_bank(input logic [NUM_BANKS-1:0] vec,
                                                 input logic [SEL_W-1:0] start);
    logic [SEL_W-1:0] index;
    logic [SEL_W-1:0] probe;
    logic             found;
    index = '0;
    found = 1'b0;
    for (int i = 0; i < NUM_BANKS; i++) begin
      probe = SEL_W'((int'(start) + i) & (NUM_BANKS - 1));
      if (!found && vec[probe]) begin
        index = probe;
        found = 1'b1;
      end
    end
    return index;
  endfunction

  function automatic logic [POISON_W-1:0] first_poison(input logic [POISON_ENTRIES-1:0] vec);
    logic [POISON_W-1:0] index;
    index = '0;
    for (int i = POISON_ENTRIES - 1; i >= 0; i--) begin
      if (vec[i]) index = POISON_W'(i);
    end
    return index;
  endfunction

  // fill requests, flattened
  logic [NUM_BANKS-1:0] ar_request;
  logic [NUM_BANKS-1:0] ar_ready;
  logic [LINE_ADDR_W-1:0] ar_line[NUM_BANKS];
  logic [MSHR_W-1:0] ar_mshr[NUM_BANKS];
  logic [LINE_ADDR_W-1:0] ar_line_span[BANK_SPAN];
  logic [MSHR_W-1:0] ar_mshr_span[BANK_SPAN];

  // read address register
  logic [SEL_W-1:0] ar_ptr_q;
  logic [SEL_W-1:0] ar_pick;
  logic ar_take;
  logic ar_valid_q;
  logic [M_ID_W-1:0] ar_id_q;
  logic [LINE_ADDR_W-1:0] ar_line_q;
  logic [M_ID_W-1:0] ar_new_id;

  // read data register
  logic r_valid_q;
  logic [M_ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;
  logic [WORDS_PER_BEAT-1:0] r_poison_q;
  logic r_take;
  logic [FILL_INDEX_W-1:0] r_index;
  word_mask_t fill_poison_q[FILL_IDS];

  // poison table
  logic [POISON_ENTRIES-1:0] poison_valid_q;
  logic [LINE_ADDR_W-1:0] poison_line_q[POISON_ENTRIES];
  word_mask_t poison_mask_q[POISON_ENTRIES];
  logic [POISON_ENTRIES-1:0] fill_match;
  word_mask_t fill_mask;
  logic [POISON_ENTRIES-1:0] wb_match;
  logic [POISON_W-1:0] wb_match_idx;
  logic [POISON_W-1:0] poison_free_idx;
  word_mask_t word_written;
  word_mask_t wb_mask;
  word_mask_t capture_marked;
  word_mask_t capture_touched;
  word_mask_t capture_partial;
  logic [EB_ENTRIES-1:0] write_poisoned_q;
  logic [LINE_ADDR_W-1:0] capture_line;
  logic poison_alarm_q;
  logic [LINE_ADDR_W-1:0] poison_alarm_line_q;

  // write-back slots
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_filled_q;
  logic [SLOTS-1:0] slot_addr_done_q;
  logic [EB_W-1:0] slot_idx_q[SLOTS];
  logic [LINE_ADDR_W-1:0] slot_line_q[SLOTS];
  logic [LINE_W-1:0] slot_data_q[SLOTS];
  logic [LINE_BYTES-1:0] slot_strb_q[SLOTS];
  logic alloc_ptr_q;
  logic addr_ptr_q;
  logic data_ptr_q;
  logic [BEAT_W-1:0] beat_q;
  logic capture_q;
  logic capture_slot_q;
  logic aw_fire;
  logic w_fire;

  // write response register
  logic b_valid_q;
  logic [EB_W-1:0] b_idx_q;
  logic b_err_q;
  logic b_poison_q;

  // error event, with its type, bank and set formed from the line at the output
  logic err_valid_q;
  logic err_poison_q;
  logic [LINE_ADDR_W-1:0] err_line_q;

  // AWID is zero above the entry index, and only RESP[1] marks an error
  logic unused_response_bits;
  assign unused_response_bits = ^{axi.bid[M_ID_W-1:EB_W], axi.bresp[0], axi.rresp[0]};

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_in
    assign ar_request[b] = fill[b].ar_valid;
    assign ar_line[b]    = fill[b].ar_line;
    assign ar_mshr[b]    = fill[b].ar_mshr;
  end

  // padded to every value of a bank index, so a one-bank build reads no entry past the end
  for (genvar b = 0; b < BANK_SPAN; b++) begin : g_bank_span
    assign ar_line_span[b] = (b < NUM_BANKS) ? ar_line[b%NUM_BANKS] : '0;
    assign ar_mshr_span[b] = (b < NUM_BANKS) ? ar_mshr[b%NUM_BANKS] : '0;
  end

  // fill reads, round-robin over banks
  assign ar_pick   = next_bank(ar_request, ar_ptr_q);
  assign ar_take   = init_done && !ar_valid_q && |ar_request;
  assign ar_new_id = M_ID_W'({BANK_W'(ar_pick), ar_mshr_span[ar_pick]});

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ar_ready
    assign ar_ready[b]      = ar_take && ar_pick == SEL_W'(b);
    assign fill[b].ar_ready = ar_ready[b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_ptr_q   <= '0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b1;
      ar_ptr_q   <= SEL_W'((int'(ar_pick) + 1) & (NUM_BANKS - 1));
    end else if (axi.arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_id_q   <= ar_new_id;
      ar_line_q <= ar_line_span[ar_pick];
    end
  end

  // Valid and ready outputs drop in the first cycle of reset, before the flops behind them clear.
  assign axi.arvalid = ar_valid_q && rst_n;
  assign axi.arid    = ar_id_q;
  assign axi.araddr  = {ar_line_q, OFFSET_W'(0)};
  assign axi.arlen   = BURST_LEN;
  assign axi.arsize  = BURST_SIZE;
  assign axi.arburst = BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = LINE_CACHE;
  assign axi.arprot  = '0;
  assign axi.arqos   = '0;
  assign axi.aruser  = '0;

  // poisoned words of a fill, looked up when its read is taken
  always_comb begin
    fill_mask = '0;
    for (int i = 0; i < POISON_ENTRIES; i++) begin
      fill_match[i] = poison_valid_q[i] && poison_line_q[i] == ar_line_span[ar_pick];
      if (fill_match[i]) fill_mask = fill_mask | poison_mask_q[i];
    end
  end

  // read data, registered and routed by ID
  assign axi.rready = init_done && rst_n;
  assign r_take = axi.rvalid && axi.rready;
  assign r_index = axi.rid[FILL_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_q <= axi.rid;
      r_data_q <= axi.rdata;
      r_err_q <= axi.rresp[1];
      r_last_q <= axi.rlast;
      r_poison_q <= fill_poison_q[r_index][WORDS_PER_BEAT-1:0];
      fill_poison_q[r_index] <= fill_poison_q[r_index] >> WORDS_PER_BEAT;
    end
    if (ar_take) begin
      fill_poison_q[ar_new_id[FILL_INDEX_W-1:0]] <= fill_mask;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_r_out
    assign fill[b].r_valid  = r_valid_q && r_id_q[MSHR_W+:BANK_W] == BANK_W'(b);
    assign fill[b].r_mshr   = r_id_q[MSHR_W-1:0];
    assign fill[b].r_data   = r_data_q;
    assign fill[b].r_last   = r_last_q;
    assign fill[b].r_err    = r_err_q;
    assign fill[b].r_poison = r_poison_q;
  end

  // write-back slots in order: request, address, data
  assign wb.req_ready = init_done && !slot_valid_q[alloc_ptr_q] && !capture_q && !poison_alarm_q;
  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign capture_line = slot_line_q[capture_slot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q     <= '0;
      slot_filled_q    <= '0;
      slot_addr_done_q <= '0;
      alloc_ptr_q      <= 1'b0;
      addr_ptr_q       <= 1'b0;
      data_ptr_q       <= 1'b0;
      beat_q           <= '0;
      capture_q        <= 1'b0;
      capture_slot_q   <= 1'b0;
    end else begin
      capture_q <= wb.req_valid;
      if (wb.req_valid) begin
        slot_valid_q[alloc_ptr_q] <= 1'b1;
        capture_slot_q            <= alloc_ptr_q;
        alloc_ptr_q               <= !alloc_ptr_q;
      end
      if (wb.line_valid) slot_filled_q[capture_slot_q] <= 1'b1;
      if (aw_fire) begin
        slot_addr_done_q[addr_ptr_q] <= 1'b1;
        addr_ptr_q                   <= !addr_ptr_q;
      end
      if (w_fire) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LAST_BEAT) begin
          slot_valid_q[data_ptr_q]     <= 1'b0;
          slot_filled_q[data_ptr_q]    <= 1'b0;
          slot_addr_done_q[data_ptr_q] <= 1'b0;
          data_ptr_q                   <= !data_ptr_q;
        end
      end
    end
  end

  // Poisoned words leave with their strobes cleared, so memory keeps its older copy and the table
  // marks it for later fills. A marked word that the write covers only in part is held back the
  // same way, because memory holds none of the word's good bytes.
  always_ff @(posedge clk) begin
    if (wb.req_valid) begin
      slot_idx_q[alloc_ptr_q]  <= wb.req_idx;
      slot_line_q[alloc_ptr_q] <= wb.req_line;
    end
    if (wb.line_valid) begin
      slot_data_q[capture_slot_q] <= wb.line_data;
      slot_strb_q[capture_slot_q] <= wb.line_strb & ~word_to_byte(wb.line_poison | capture_partial);
    end
  end

  assign axi.awvalid = slot_valid_q[addr_ptr_q] && !slot_addr_done_q[addr_ptr_q] && rst_n;
  assign axi.awid = M_ID_W'(slot_idx_q[addr_ptr_q]);
  assign axi.awaddr = {slot_line_q[addr_ptr_q], OFFSET_W'(0)};
  assign axi.awlen = BURST_LEN;
  assign axi.awsize = BURST_SIZE;
  assign axi.awburst = BURST_INCR;
  assign axi.awlock = 1'b0;
  assign axi.awcache = LINE_CACHE;
  assign axi.awprot = '0;
  assign axi.awqos = '0;
  assign axi.awuser = '0;

  assign axi.wvalid = slot_valid_q[data_ptr_q] && slot_addr_done_q[data_ptr_q] &&
      slot_filled_q[data_ptr_q] && rst_n;
  assign axi.wdata = slot_data_q[data_ptr_q][beat_q*AXI_DATA_W+:AXI_DATA_W];
  assign axi.wstrb = slot_strb_q[data_ptr_q][beat_q*AXI_STRB_W+:AXI_STRB_W];
  assign axi.wlast = beat_q == LAST_BEAT;

  // poison table update when a write-back is captured
  always_comb begin
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      word_written[w] = &wb.line_strb[w*WORD_BYTES+:WORD_BYTES] && !wb.line_poison[w];
      capture_touched[w] = |wb.line_strb[w*WORD_BYTES+:WORD_BYTES] && !wb.line_poison[w];
    end
    for (int i = 0; i < POISON_ENTRIES; i++) begin
      wb_match[i] = poison_valid_q[i] && poison_line_q[i] == capture_line;
    end
    wb_match_idx    = first_poison(wb_match);
    poison_free_idx = first_poison(~poison_valid_q);
    wb_mask         = (poison_mask_q[wb_match_idx] & ~word_written) | wb.line_poison;
    capture_marked  = (|wb_match) ? poison_mask_q[wb_match_idx] : '0;
    capture_partial = capture_marked & capture_touched & ~word_written;
  end

  // a write that left a marked word poisoned is answered SLVERR with its B, and logs nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_poisoned_q <= '0;
    end else if (wb.line_valid) begin
      write_poisoned_q[slot_idx_q[capture_slot_q]] <= |capture_partial;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_q <= '0;
      poison_alarm_q <= 1'b0;
    end else begin
      if (wb.line_valid) begin
        if (|wb_match) begin
          if (wb_mask == '0) poison_valid_q[wb_match_idx] <= 1'b0;
        end else if (wb.line_poison != '0 && !(&poison_valid_q)) begin
          poison_valid_q[poison_free_idx] <= 1'b1;
        end
      end

      // table full, reported once the event slot is free
      if (wb.line_valid && !(|wb_match) && wb.line_poison != '0 && (&poison_valid_q)) begin
        poison_alarm_q <= 1'b1;
      end else if (poison_alarm_q && !(b_valid_q && b_err_q)) begin
        poison_alarm_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb.line_valid) begin
      if (|wb_match) begin
        poison_mask_q[wb_match_idx] <= wb_mask;
      end else if (!(&poison_valid_q)) begin
        poison_line_q[poison_free_idx] <= capture_line;
        poison_mask_q[poison_free_idx] <= wb.line_poison;
      end else begin
        poison_alarm_line_q <= capture_line;
      end
    end
  end

  // write responses, registered and returned to the buffer
  assign axi.bready = init_done && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi.bvalid && axi.bready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.bvalid && axi.bready) begin
      b_idx_q    <= axi.bid[EB_W-1:0];
      b_err_q    <= axi.bresp[1];
      b_poison_q <= write_poisoned_q[axi.bid[EB_W-1:0]];
    end
  end

  assign wb.b_valid  = b_valid_q;
  assign wb.b_idx    = b_idx_q;
  assign wb.b_err    = b_err_q;
  assign wb.b_poison = b_poison_q;

  // A write-back error takes the event slot first. A waiting poison alarm holds off new write-backs
  // until it is reported, so no event is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      err_poison_q <= 1'b0;
      err_line_q   <= '0;
    end else begin
      err_valid_q  <= 1'b0;
      err_poison_q <= 1'b0;
      err_line_q   <= '0;
      if (b_valid_q && b_err_q) begin
        err_valid_q <= 1'b1;
        err_line_q  <= wb.b_line;
      end else if (poison_alarm_q) begin
        err_valid_q  <= 1'b1;
        err_poison_q <= 1'b1;
        err_line_q   <= poison_alarm_line_q;
      end
    end
  end

  always_comb begin
    evt.err       = '0;
    evt.err.valid = err_valid_q;
    if (err_valid_q) begin
      evt.err.etype = err_poison_q ? ERR_POISON_FULL : ERR_DN_WRITEBACK;
    end
    evt.err.line = err_line_q;
    evt.err.bank = line_bank(err_line_q, BANK_BITS);
    evt.err.set  = line_set(err_line_q, BANK_BITS, SET_BITS);
  end

  assign evt.perf = '0;

endmodule
