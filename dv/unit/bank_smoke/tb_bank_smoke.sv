module tb_bank_smoke;
  import sbk_pkg::*;

  parameter int unsigned NUM_BANKS = 4;
  parameter int unsigned BANK_INDEX = 0;
  parameter int unsigned NUM_WAYS = 16;
  parameter int unsigned MSHRS_PER_BANK = 16;
  parameter int unsigned MEMORY_LATENCY = 20;
  parameter int unsigned WRITE_LATENCY = 12;

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned TAG_W = LINE_ADDR_W - BANK_BITS - SET_W;
  localparam int unsigned TAG_CODE_W = TAG_W + 7 + 7;
  localparam int unsigned WATCHDOG = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  sbk_bank_req_if req ();
  sbk_bank_stat_if stat ();
  sbk_queue_if fill_q ();
  sbk_queue_if correct_q ();
  sbk_wbuf_if wbuf ();
  sbk_xmon_if xmon ();
  sbk_rsp_if rsp ();
  sbk_fill_if fill ();
  sbk_eb_if eb ();
  sbk_cfg_if cfg ();
  sbk_evt_if evt ();

  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask;

  assign cfg.mask   = cfg_mask;
  assign cfg.quota  = '{default: (MSHR_W + 1)'(MSHRS_PER_BANK)};
  assign cfg.weight = '{default: WEIGHT_W'(1)};

  sbk_bank #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .NUM_PARTITIONS(16)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .stat     (stat),
      .fill_q   (fill_q),
      .correct_q(correct_q),
      .wbuf     (wbuf),
      .xmon     (xmon),
      .rsp      (rsp),
      .fill     (fill),
      .eb       (eb),
      .cfg      (cfg),
      .evt      (evt)
  );

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "stopped at the tenth error");
  endtask

  // memory behind the bank and the value every read must return
  logic [LINE_W-1:0] memory[logic [LINE_ADDR_W-1:0]];
  logic [LINE_W-1:0] golden[logic [LINE_ADDR_W-1:0]];

  function automatic logic [LINE_W-1:0] pattern(input logic [LINE_ADDR_W-1:0] line);
    logic [LINE_W-1:0] value;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = 32'(line) * 32'h9E37_79B1 + 32'(word) * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] memory_line(input logic [LINE_ADDR_W-1:0] line);
    return memory.exists(line) ? memory[line] : pattern(line);
  endfunction

  function automatic logic [LINE_W-1:0] golden_line(input logic [LINE_ADDR_W-1:0] line);
    return golden.exists(line) ? golden[line] : memory_line(line);
  endfunction

  function automatic logic [LINE_W-1:0] merge(input logic [LINE_W-1:0] old_value,
                                              input logic [LINE_W-1:0] new_value,
                                              input logic [LINE_BYTES-1:0] strb);
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_BYTES; i++) begin
      value[i*8+:8] = strb[i] ? new_value[i*8+:8] : old_value[i*8+:8];
    end
    return value;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(input int tag, input int set);
    return (LINE_ADDR_W'(tag) << (BANK_BITS + SET_W)) | (LINE_ADDR_W'(set) << BANK_BITS)
        | LINE_ADDR_W'(BANK_INDEX);
  endfunction

  // port 0 queue with the rewind and blocking rules of a port queue
  sbk_req_t              queue                   [$];
  int                    issue_ptr = 0;
  int                    commit_ptr = 0;
  logic                  blocked = 1'b0;
  reason_e               block_reason = RSN_NONE;
  logic     [MSHR_W-1:0] block_mshr = '0;
  logic     [PART_W-1:0] block_part = '0;
  logic                  wake_level;
  logic                  port_valid;

  // requests in flight, by return tag
  typedef struct {
    logic              busy;
    logic              write;
    logic [LINE_W-1:0] expect_data;
    resp_e             expect_resp;
    int                issue_cycle;
    int                latency;
  } track_t;

  track_t                  track              [        64];
  logic   [    LINE_W-1:0] slot_data          [WBUF_SLOTS];
  logic   [LINE_BYTES-1:0] slot_strb          [WBUF_SLOTS];
  logic   [WBUF_SLOTS-1:0] slot_busy = '0;
  int                      outstanding = 0;
  int                      next_rtag = 0;
  int                      last_progress = 0;
  int                      bypass_pending = 0;

  always_comb begin
    case (block_reason)
      RSN_MSHR_FULL:    wake_level = stat.wake.mshr_free;
      RSN_QUOTA:        wake_level = stat.wake.quota_free[block_part];
      RSN_TARGETS_FULL: wake_level = !stat.wake.mshr_busy[block_mshr];
      RSN_LINE_BUSY:    wake_level = !stat.wake.mshr_busy[block_mshr];
      RSN_EB_FULL:      wake_level = stat.wake.eb_free;
      RSN_CORRECT_BUSY: wake_level = stat.wake.correct_free;
      default:          wake_level = 1'b1;
    endcase
  end

  assign port_valid = issue_ptr < queue.size() && (!blocked || wake_level);

  // arbiter: correction, fill, then the port
  always_comb begin
    req.valid = 1'b1;
    req.src   = '0;
    req.req   = '0;
    if (correct_q.valid) begin
      req.src = SRC_CORRECT;
      req.req = correct_q.req;
    end else if (fill_q.valid) begin
      req.src = SRC_FILL;
      req.req = fill_q.req;
    end else if (port_valid) begin
      req.src = '0;
      req.req = queue[issue_ptr];
    end else begin
      req.valid = 1'b0;
    end
  end

  assign correct_q.issue = req.valid && req.ready && correct_q.valid;
  assign fill_q.issue    = req.valid && req.ready && !correct_q.valid && fill_q.valid;

  always @(posedge clk) begin
    if (rst_n) begin
      if (stat.dres.valid && stat.dres.src == '0) begin
        last_progress <= cycle;
        if (stat.dres.accept) begin
          if (queue[commit_ptr].op == OP_WRITE) slot_busy[queue[commit_ptr].wslot] <= 1'b0;
          commit_ptr <= commit_ptr + 1;
        end else begin
          issue_ptr    <= commit_ptr;
          blocked      <= 1'b1;
          block_reason <= stat.dres.reason;
          block_mshr   <= stat.dres.mshr;
          block_part   <= queue[commit_ptr].part;
        end
      end
      if (req.valid && req.ready && req.src == '0
          && !(stat.dres.valid && stat.dres.src == '0 && !stat.dres.accept)) begin
        track[queue[issue_ptr].rtag].issue_cycle <= cycle;
        issue_ptr <= issue_ptr + 1;
        blocked <= 1'b0;
      end
    end
  end

  // write buffer of port 0
  assign wbuf.rd_data = slot_data[wbuf.rd_slot];
  assign wbuf.rd_strb = slot_strb[wbuf.rd_slot];

  // exclusive monitor: a test may say that every (port, ID) holds its reservation
  logic xmon_all_reserved = 1'b0;
  assign xmon.hit = xmon_all_reserved;

  // responses
  logic rsp_stall = 1'b0;
  assign rsp.ready = !rsp_stall;

  always @(posedge clk) begin
    if (rst_n && rsp.valid && rsp.ready) begin
      int tag;
      tag = int'(rsp.rsp.rtag);
      last_progress <= cycle;
      checks++;
      if (!track[tag].busy) begin
        fail($sformatf("response for idle rtag %0d", tag));
      end else if (rsp.rsp.is_write != track[tag].write) begin
        fail($sformatf("rtag %0d: wrong response kind", tag));
      end else if (rsp.rsp.resp != track[tag].expect_resp) begin
        fail($sformatf("rtag %0d: resp %0d, expected %0d", tag, rsp.rsp.resp, track[tag].expect_resp
             ));
      end else if (!track[tag].write && rsp.rsp.resp != RESP_SLVERR
                   && rsp.rsp.data != track[tag].expect_data) begin
        fail($sformatf("rtag %0d: read data differs", tag));
      end
      track[tag].busy    <= 1'b0;
      track[tag].latency <= cycle - track[tag].issue_cycle;
      outstanding--;
    end
  end

  task automatic push_request(input logic write, input logic [LINE_ADDR_W-1:0] line,
                              input logic [PART_W-1:0] part, input logic [LINE_W-1:0] data,
                              input logic [LINE_BYTES-1:0] strb, input resp_e expect_resp,
                              output int tag);
    sbk_req_t request;
    int       slot;
    while (track[next_rtag].busy) next_rtag = (next_rtag + 1) % 64;
    tag = next_rtag;
    next_rtag = (next_rtag + 1) % 64;
    request = '0;
    request.op = write ? OP_WRITE : OP_READ;
    request.line = line;
    request.part = part;
    request.rtag = RTAG_W'(tag);
    request.full_line = write && &strb;
    if (write) begin
      slot = -1;
      while (slot < 0) begin
        for (int i = 0; i < WBUF_SLOTS; i++) begin
          if (slot < 0 && !slot_busy[i]) slot = i;
        end
        if (slot < 0) @(negedge clk);
      end
      slot_busy[slot] = 1'b1;
      slot_data[slot] = data;
      slot_strb[slot] = strb;
      request.wslot = WSLOT_W'(slot);
      golden[line] = merge(golden_line(line), data, strb);
    end
    track[tag].busy = 1'b1;
    track[tag].write = write;
    track[tag].expect_data = golden_line(line);
    track[tag].expect_resp = expect_resp;
    outstanding++;
    queue.push_back(request);
  endtask

  task automatic write_exclusive(input logic [LINE_ADDR_W-1:0] line,
                                 input logic [LINE_W-1:0] data, input logic [LINE_BYTES-1:0] strb,
                                 input logic [PART_W-1:0] part);
    int tag;
    push_request(1'b1, line, part, data, strb, RESP_EXOKAY, tag);
    queue[$].excl = 1'b1;
  endtask

  task automatic read_line(input logic [LINE_ADDR_W-1:0] line, output int tag);
    push_request(1'b0, line, '0, '0, '0, RESP_OKAY, tag);
  endtask

  task automatic write_line(input logic [LINE_ADDR_W-1:0] line, input logic [LINE_W-1:0] data,
                            input logic [LINE_BYTES-1:0] strb, input logic [PART_W-1:0] part);
    int tag;
    push_request(1'b1, line, part, data, strb, RESP_OKAY, tag);
  endtask

  task automatic drain(input string step);
    int start;
    start = cycle;
    last_progress = cycle;
    while (outstanding != 0 || bypass_pending != 0) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        $fatal(1, "%s: watchdog, %0d requests still open", step, outstanding);
      end
    end
    $display("step %-28s done in %0d cycles", step, cycle - start);
  endtask

  // eviction buffer model
  typedef struct {
    logic                          busy;
    logic                          newest;
    logic [LINE_ADDR_W-1:0]        line;
    logic                          full;
    logic                          has_data;
    logic [LINE_W-1:0]             data;
    logic [LINE_BYTES-1:0]         strb;
    logic [WORDS_PER_LINE-1:0]     poison;
    int                            claims[$];
    int                            written_cycle;
    logic                          bypass;
    logic [MAX_TARGETS-1:0]        targets;
    sbk_target_t [MAX_TARGETS-1:0] target_list;
  } eb_entry_t;

  eb_entry_t eb_entry       [EB_ENTRIES];
  int        writebacks = 0;
  int        fills = 0;

  always_comb begin
    eb.grant_valid = 1'b0;
    eb.grant_idx   = '0;
    for (int i = EB_ENTRIES - 1; i >= 0; i--) begin
      if (!eb_entry[i].busy) begin
        eb.grant_valid = 1'b1;
        eb.grant_idx   = EB_W'(i);
      end
    end
    eb.grant_ready = eb.grant_valid;
    eb.lookup_hit  = 1'b0;
    eb.lookup_idx  = '0;
    eb.lookup_full = 1'b0;
    for (int i = 0; i < EB_ENTRIES; i++) begin
      if (eb_entry[i].busy && eb_entry[i].newest && eb_entry[i].line == eb.lookup_line) begin
        eb.lookup_hit  = 1'b1;
        eb.lookup_idx  = EB_W'(i);
        eb.lookup_full = eb_entry[i].full;
      end
    end
    for (int i = 0; i < EB_ENTRIES; i++) begin
      eb.busy[i] = eb_entry[i].busy;
    end
  end

  assign eb.data_ready = 1'b1;

  // Inputs are taken at the rising edge and the model state changes 1 ns later, so that no flop
  // of the bank sees the model's new grant or lookup at the edge that made it.
  always @(posedge clk) begin
    logic                       forwarded;
    logic                       alloc;
    sbk_eb_alloc_t              alloc_rec;
    logic          [  EB_W-1:0] grant_idx;
    logic                       claim;
    logic          [  EB_W-1:0] claim_idx;
    logic          [MSHR_W-1:0] claim_mshr;
    logic                       data_valid;
    sbk_eb_data_t               data_in;
    alloc      = eb.alloc;
    alloc_rec  = eb.alloc_rec;
    grant_idx  = eb.grant_idx;
    claim      = eb.claim;
    claim_idx  = eb.claim_idx;
    claim_mshr = eb.claim_mshr;
    data_valid = eb.data_valid;
    data_in    = eb.data;
    forwarded  = 1'b0;
    #1;
    eb.fwd_valid <= 1'b0;
    if (rst_n) begin
      if (alloc) begin
        for (int i = 0; i < EB_ENTRIES; i++) begin
          if (eb_entry[i].line == alloc_rec.line) eb_entry[i].newest = 1'b0;
        end
        eb_entry[grant_idx].busy = 1'b1;
        eb_entry[grant_idx].newest = 1'b1;
        eb_entry[grant_idx].line = alloc_rec.line;
        eb_entry[grant_idx].full = alloc_rec.full;
        eb_entry[grant_idx].has_data = 1'b0;
        eb_entry[grant_idx].bypass = alloc_rec.kind == EB_BYPASS;
        eb_entry[grant_idx].targets = alloc_rec.target_valid;
        eb_entry[grant_idx].target_list = alloc_rec.targets;
        eb_entry[grant_idx].claims.delete();
        if (alloc_rec.kind == EB_BYPASS) bypass_pending++;
      end
      if (claim) eb_entry[claim_idx].claims.push_back(int'(claim_mshr));
      if (data_valid) begin
        eb_entry[data_in.idx].has_data = 1'b1;
        eb_entry[data_in.idx].data = data_in.data;
        eb_entry[data_in.idx].strb = data_in.strb;
        eb_entry[data_in.idx].poison = data_in.poison;
        eb_entry[data_in.idx].written_cycle = cycle;
      end

      // one forward per cycle
      for (int i = 0; i < EB_ENTRIES; i++) begin
        if (!forwarded && eb_entry[i].busy && eb_entry[i].has_data
            && eb_entry[i].claims.size() != 0) begin
          forwarded = 1'b1;
          eb.fwd_valid  <= 1'b1;
          eb.fwd_mshr   <= MSHR_W'(eb_entry[i].claims.pop_front());
          eb.fwd_data   <= eb_entry[i].data;
          eb.fwd_poison <= eb_entry[i].poison;
        end
      end

      // write to memory after a delay, then B frees the entry
      for (int i = 0; i < EB_ENTRIES; i++) begin
        if (eb_entry[i].busy && eb_entry[i].has_data && eb_entry[i].claims.size() == 0
            && cycle - eb_entry[i].written_cycle >= WRITE_LATENCY) begin
          logic [LINE_BYTES-1:0] strb;
          strb = eb_entry[i].strb;
          for (int word = 0; word < WORDS_PER_LINE; word++) begin
            if (eb_entry[i].poison[word]) strb[word*8+:8] = '0;
          end
          memory[eb_entry[i].line] = merge(memory_line(eb_entry[i].line), eb_entry[i].data, strb);
          eb_entry[i].busy = 1'b0;
          writebacks++;
          if (eb_entry[i].bypass) begin
            for (int target = 0; target < MAX_TARGETS; target++) begin
              if (eb_entry[i].targets[target]) begin
                track[eb_entry[i].target_list[target].rtag].busy = 1'b0;
                outstanding--;
              end
            end
            bypass_pending--;
          end
        end
      end
    end
  end

  initial begin
    eb.fwd_valid = 1'b0;
    for (int i = 0; i < EB_ENTRIES; i++) eb_entry[i].busy = 1'b0;
  end

  // downstream reads
  typedef struct {
    logic [MSHR_W-1:0]      mshr;
    logic [LINE_ADDR_W-1:0] line;
    int                     due;
  } fill_t;

  fill_t                   fill_queue      [$];
  int                      beat = 0;
  logic  [LINE_ADDR_W-1:0] error_line = '1;

  assign fill.ar_ready = 1'b1;

  always @(posedge clk) begin
    fill.r_valid <= 1'b0;
    if (rst_n) begin
      if (fill.ar_valid) begin
        fill_queue.push_back('{fill.ar_mshr, fill.ar_line, cycle + MEMORY_LATENCY});
        fills++;
      end
      if (fill_queue.size() != 0 && fill_queue[0].due <= cycle) begin
        logic [LINE_W-1:0] value;
        value = memory_line(fill_queue[0].line);
        fill.r_valid  <= 1'b1;
        fill.r_mshr   <= fill_queue[0].mshr;
        fill.r_data   <= value[beat*AXI_DATA_W+:AXI_DATA_W];
        fill.r_last   <= beat == 3;
        fill.r_err    <= fill_queue[0].line == error_line;
        fill.r_poison <= '0;
        if (beat == 3) begin
          beat = 0;
          void'(fill_queue.pop_front());
        end else begin
          beat++;
        end
      end
    end
  end

  initial fill.r_valid = 1'b0;

  // error events
  int err_events[16];

  always @(posedge clk) begin
    if (rst_n && evt.err.valid) err_events[evt.err.etype]++;
  end

  // stored bits of the tag and data RAMs: way 0 of a set, low columns only
  task automatic flip_tag_bit(input int set, input int bit_index);
    dut.u_pipe.u_tag_ram.g_macros.g_tile[0].g_column[0].g_256.u_macro.u_model.memory[set][bit_index]
        ^= 1'b1;
  endtask

  task automatic flip_data_bit(input int set, input int bit_index);
    dut.u_data.u_data_ram.g_macros.g_tile[0].g_column[0].g_1024.u_macro.u_model
        .memory[set*(1 << $clog2(
        NUM_WAYS
    ))][bit_index] ^= 1'b1;
  endtask

  // line of the last dirty victim sent to the eviction buffer, and the last bypass record
  logic [LINE_ADDR_W-1:0] last_victim = '0;
  sbk_eb_alloc_t          last_bypass = '0;

  always @(posedge clk) begin
    if (rst_n && eb.alloc && eb.alloc_rec.kind == EB_VICTIM) last_victim <= eb.alloc_rec.line;
    if (rst_n && eb.alloc && eb.alloc_rec.kind == EB_BYPASS) last_bypass <= eb.alloc_rec;
  end

  // the tests
  int                     rtag;
  int                     start_cycle;
  int                     fills_before;
  logic [     LINE_W-1:0] test_data;
  logic [ LINE_BYTES-1:0] test_strb;
  logic [LINE_ADDR_W-1:0] line_a;

  initial begin
    for (int i = 0; i < 64; i++) track[i].busy = 1'b0;
    cfg_mask = '1;
    cfg_mask[1] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // reset sweep
    start_cycle = cycle;
    while (!stat.init_done) begin
      @(negedge clk);
      if (cycle - start_cycle > 600) $fatal(1, "reset sweep did not end");
    end
    $display("reset sweep took %0d cycles", cycle - start_cycle);

    // miss, then hit with its latency
    line_a = make_line(5, 3);
    read_line(line_a, rtag);
    drain("read miss");
    if (fills != 1) fail($sformatf("expected 1 fill, saw %0d", fills));
    read_line(line_a, rtag);
    drain("read hit");
    if (track[rtag].latency != 6)
      fail($sformatf("hit latency %0d, expected 6", track[rtag].latency));

    // partial write hit, then read back
    test_data = {16{32'hDEAD_BEEF}};
    test_strb = 64'h0000_0000_0000_0F03;
    write_line(line_a, test_data, test_strb, '0);
    test_strb = 64'hFF00_0000_0000_0000;
    write_line(line_a, ~test_data, test_strb, '0);
    read_line(line_a, rtag);
    drain("write hits and read");

    // two reads of one missing line back to back share one fill
    fills_before = fills;
    read_line(make_line(9, 7), rtag);
    read_line(make_line(9, 7), rtag);
    drain("two reads, one miss");
    if (fills != fills_before + 1) fail("two reads of one missing line made two fills");

    // full-line write miss needs no fill
    fills_before = fills;
    write_line(make_line(11, 7), {16{32'h1234_5678}}, '1, '0);
    read_line(make_line(11, 7), rtag);
    drain("full-line write miss");
    if (fills != fills_before) fail("full-line write miss fetched the line");

    // nine writes and reads into one missing line
    for (int i = 0; i < 9; i++) begin
      write_line(make_line(12, 9), {64{8'(i + 1)}}, LINE_BYTES'(1) << i, '0);
    end
    for (int i = 0; i < 9; i++) read_line(make_line(12, 9), rtag);
    drain("target list overflow");

    // fill one set past its ways with dirty lines, then read the victims back
    for (int i = 0; i < NUM_WAYS + 4; i++) begin
      write_line(make_line(100 + i, 20), {16{32'(i) ^ 32'hC0DE_0000}}, 64'h00FF_0000_0000_00F0, '0);
    end
    drain("dirty evictions");
    for (int i = 0; i < NUM_WAYS + 4; i++) read_line(make_line(100 + i, 20), rtag);
    drain("read back evicted lines");
    if (writebacks == 0) fail("no write-back seen");

    // a hit, then a miss to its set four cycles later: the way just hit is not the victim
    for (int way = 0; way < NUM_WAYS; way++) begin
      write_line(make_line(3200 + way, 74), {16{32'(way)}}, '1, '0);
      drain("fill set 74");
    end
    read_line(make_line(3200, 74), rtag);
    repeat (4) @(negedge clk);
    read_line(make_line(3300, 74), rtag);
    drain("hit then miss in one set");
    if (last_victim != make_line(3201, 74)) begin
      fail($sformatf(
           "victim %h, expected the oldest way's line %h", last_victim, make_line(3201, 74)));
    end

    // bypass write under an empty mask, then read it from memory
    write_line(make_line(200, 30), {16{32'h5555_AAAA}}, 64'hFF, 4'd1);
    drain("bypass write");
    if (last_bypass.targets[0].exokay) fail("plain bypass write marked exclusive");
    xmon_all_reserved = 1'b1;
    write_exclusive(make_line(201, 30), {16{32'h6666_9999}}, 64'hF0, 4'd1);
    drain("exclusive bypass write");
    xmon_all_reserved = 1'b0;
    if (!last_bypass.targets[0].exokay) fail("exclusive bypass write not marked exclusive");
    read_line(make_line(200, 30), rtag);
    drain("read after bypass");

    // a downstream error answers SLVERR and installs nothing
    error_line = make_line(300, 40);
    push_request(1'b0, error_line, '0, '0, '0, RESP_SLVERR, rtag);
    push_request(1'b0, error_line, '0, '0, '0, RESP_SLVERR, rtag);
    drain("fill error");
    error_line = '1;
    read_line(make_line(300, 40), rtag);
    drain("read after fill error");

    // single-bit tag error: corrected in flight, the request still hits
    read_line(make_line(400, 50), rtag);
    drain("tag error setup");
    flip_tag_bit(50, 3);
    read_line(make_line(400, 50), rtag);
    read_line(make_line(400, 50), rtag);
    drain("single tag error");
    if (err_events[ERR_TAG_CORR] == 0) fail("no corrected tag error logged");

    // single-bit data error: corrected on the way out
    flip_data_bit(50, 17);
    read_line(make_line(400, 50), rtag);
    drain("single data error");
    read_line(make_line(400, 50), rtag);
    drain("read after correction");
    if (err_events[ERR_DATA_CORR] != 1) fail("corrected data error not logged once");

    // throughput of resident reads
    for (int i = 0; i < 32; i++) read_line(make_line(500 + i, 60 + i), rtag);
    drain("warm 32 lines");
    start_cycle = cycle;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 32; i++) begin
        while (outstanding >= 48) @(negedge clk);
        read_line(make_line(500 + i, 60 + i), rtag);
      end
    end
    drain("128 resident reads");
    $display("128 resident reads took %0d cycles", cycle - start_cycle);
    if (cycle - start_cycle > 128 + 20) fail("resident reads slower than one per cycle");

    // with the response channel stalled every other cycle
    start_cycle = cycle;
    fork
      begin
        for (int i = 0; i < 64; i++) begin
          rsp_stall = i % 2 == 0;
          @(negedge clk);
        end
        rsp_stall = 1'b0;
      end
      begin
        for (int i = 0; i < 32; i++) read_line(make_line(500 + i, 60 + i), rtag);
      end
    join
    drain("reads under backpressure");

    if (errors != 0) $fatal(1, "bank smoke: %0d errors", errors);
    $display("PASS bank smoke: %0d responses checked, %0d fills, %0d write-backs", checks, fills,
             writebacks);
    $finish;
  end

endmodule
