module tb_pf_smoke;
  import sbk_pkg::*;

  parameter int unsigned NUM_BANKS = 4;
  parameter int unsigned NUM_PARTITIONS = 16;
  parameter int unsigned PF_STREAMS = 8;

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned WATCHDOG = 20000;
  // spacing of training accesses, long enough for every owed line to leave
  localparam int unsigned SPACING = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  sbk_pfctl_if ctl ();
  sbk_queue_if pf_q[NUM_BANKS] ();

  sbk_pf_train_t [NUM_PORTS-1:0] train;
  sbk_perf_evt_t [NUM_BANKS-1:0] perf;
  logic                          epoch_end;
  logic          [NUM_BANKS-1:0] issue_enable;

  sbk_pf #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .PF_STREAMS    (PF_STREAMS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .train    (train),
      .perf     (perf),
      .epoch_end(epoch_end),
      .ctl      (ctl),
      .pf_q     (pf_q)
  );

  // arbiter stand-in: takes an offer when enabled and records it
  sbk_req_t issued_list[NUM_BANKS][$];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign pf_q[bank].issue = pf_q[bank].valid && issue_enable[bank];

    always @(posedge clk) begin
      if (rst_n && pf_q[bank].issue) issued_list[bank].push_back(pf_q[bank].req);
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("tb_pf_smoke: %s", what);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic access (input int port, input logic [PF_PAGE_W-1:0] page,
                         input logic [PF_INDEX_W-1:0] index, input logic [PART_W-1:0] part);
    @(negedge clk);
    train[port].valid = 1'b1;
    train[port].line  = {page, index};
    train[port].part  = part;
    @(negedge clk);
    train[port].valid = 1'b0;
    wait_cycles(SPACING);
  endtask

  task automatic set_range(input logic [PART_W-1:0] part, input logic [PF_LEVEL_W-1:0] min_level,
                           input logic [PF_LEVEL_W-1:0] max_level);
    @(negedge clk);
    ctl.min_level[part] = min_level;
    ctl.max_level[part] = max_level;
    @(negedge clk);
  endtask

  task automatic pulse_epoch();
    @(negedge clk);
    epoch_end = 1'b1;
    @(negedge clk);
    epoch_end = 1'b0;
    // boundary register, then the level register
    wait_cycles(2);
  endtask

  task automatic clear_lists();
    for (int bank = 0; bank < NUM_BANKS; bank++) issued_list[bank].delete();
  endtask

  // The expected lines of each case were worked out by hand from the rules of the specification.
  task automatic expect_lines(input string name, input logic [LINE_ADDR_W-1:0] lines[$],
                              input logic [PART_W-1:0] part, input logic [PORT_W-1:0] port);
    logic [LINE_ADDR_W-1:0] per_bank[NUM_BANKS][$];
    foreach (lines[index]) per_bank[line_bank(lines[index], BANK_BITS)].push_back(lines[index]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      check(issued_list[bank].size() == per_bank[bank].size(), $sformatf(
            "%s: bank %0d took %0d prefetches, expected %0d",
            name,
            bank,
            issued_list[bank].size(),
            per_bank[bank].size()
            ));
      for (
          int index = 0; index < issued_list[bank].size() && index < per_bank[bank].size(); index++
      ) begin
        sbk_req_t req;
        req = issued_list[bank][index];
        check(req.line == per_bank[bank][index], $sformatf(
              "%s: bank %0d prefetch %0d line %h, expected %h",
              name,
              bank,
              index,
              req.line,
              per_bank[bank][index]
              ));
        check(req.op == OP_PREFETCH && req.part == part && req.port == port, $sformatf(
              "%s: bank %0d prefetch %0d op %0d part %0d port %0d",
              name,
              bank,
              index,
              req.op,
              req.part,
              req.port
              ));
      end
    end
    clear_lists();
  endtask

  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [PF_PAGE_W-1:0] page,
                                                     input int index);
    return {page, PF_INDEX_W'(index)};
  endfunction

  task automatic read_counter(input bit useful, input logic [PART_W-1:0] part,
                              output logic [APB_DATA_W-1:0] value);
    @(negedge clk);
    ctl.read_index = {useful, part};
    #1 value = ctl.read_data;
  endtask

  task automatic bank_events(input int count, input bit useful, input logic [PART_W-1:0] part);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      perf[0].pf_issued = !useful;
      perf[0].pf_useful = useful;
      perf[0].pf_part   = part;
      @(negedge clk);
      perf[0] = '0;
    end
    wait_cycles(2);
  endtask

  // Register timing of the specification (Registers): a write takes effect in the cycle after its
  // access phase, and a read returns the value held in the cycle of its setup phase. The register
  // block pulses cnt_clear in the access phase of a CNT_CLEAR write, as it pulses the clear of
  // HIT, MISS and WB, and PF_CFG changes in the cycle after the access phase of its write. The
  // level register takes the new range at the next edge, and the register block clamps PF_LEVEL
  // itself in between.
  task automatic clear_timing();
    logic [APB_DATA_W-1:0] value;
    // events in the two cycles before the clear, in its cycle and in the one after
    for (int index = -2; index <= 1; index++) begin
      @(negedge clk);
      perf[0].pf_issued = 1'b1;
      perf[0].pf_part   = PART_W'(1);
      ctl.cnt_clear     = index == 0;
      ctl.read_index    = {1'b0, PART_W'(1)};
      if (index == 1) begin
        #2 value = ctl.read_data;
        check(value == '0, $sformatf("PF_ISSUED[1] is %0d in the cycle after CNT_CLEAR", value));
      end
    end
    @(negedge clk);
    perf[0] = '0;
    ctl.cnt_clear = 1'b0;
    #2 value = ctl.read_data;
    check(value == 32'd1, $sformatf(
          "PF_ISSUED[1] is %0d two cycles after CNT_CLEAR, expected 1", value));
    @(negedge clk);
    #2 value = ctl.read_data;
    check(value == 32'd2, $sformatf(
          "PF_ISSUED[1] is %0d three cycles after CNT_CLEAR, expected 2", value));
  endtask

  task automatic range_timing();
    @(negedge clk);
    ctl.min_level[3] = PF_LEVEL_W'(3);
    ctl.max_level[3] = PF_LEVEL_W'(3);
    #2
      check(ctl.level[3] == '0, $sformatf(
            "level of partition 3 is %0d in the cycle PF_CFG takes 3 to 3, expected 0",
            ctl.level[3]));
    @(negedge clk);
    #2
      check(ctl.level[3] == PF_LEVEL_W'(3), $sformatf(
            "level of partition 3 is %0d in the cycle after PF_CFG takes 3 to 3, expected 3",
            ctl.level[3]));
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("tb_pf_smoke: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  initial begin
    logic [LINE_ADDR_W-1:0] lines [$];
    logic [ APB_DATA_W-1:0] value;
    logic [  PF_PAGE_W-1:0] page;

    train = '0;
    perf = '0;
    epoch_end = 1'b0;
    issue_enable = '1;
    ctl.enable = 1'b1;
    ctl.high = PF_THRESHOLD_W'(8);
    ctl.low = PF_THRESHOLD_W'(2);
    ctl.min_level = '0;
    ctl.max_level = '0;
    ctl.cnt_clear = 1'b0;
    ctl.read_index = '0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    if ($test$plusargs("clear_timing") || $test$plusargs("range_timing")) begin
      if ($test$plusargs("clear_timing")) clear_timing();
      if ($test$plusargs("range_timing")) range_timing();
      wait_cycles(4);
      if (errors == 0) begin
        $display("PASS tb_pf_smoke: %0d checks", checks);
      end else begin
        $display("FAIL tb_pf_smoke: %0d of %0d checks failed", errors, checks);
      end
      $finish;
    end

    // level 0: the stream triggers but sends nothing
    check(ctl.level == '0, "levels not 0 after reset");
    page = PF_PAGE_W'('h123);
    for (int index = 0; index < 6; index++) access (0, page, PF_INDEX_W'(index), PART_W'(2));
    lines.delete();
    expect_lines("level 0", lines, PART_W'(2), PORT_W'(0));

    // a range of 4 to 4 moves the level at once
    set_range(PART_W'(3), PF_LEVEL_W'(4), PF_LEVEL_W'(4));
    check(ctl.level[3] == PF_LEVEL_W'(4), "level of partition 3 not clamped to 4");

    // level 4, stride 1 from index 0: the third step triggers and the list catches up with
    // its distance, D + G - 1 = 19 lines ahead of the access
    page = PF_PAGE_W'('h456);
    for (int index = 0; index < 10; index++) access (1, page, PF_INDEX_W'(index), PART_W'(3));
    lines.delete();
    for (int index = 4; index <= 28; index++) lines.push_back(line_of(page, index));
    expect_lines("stride 1 at level 4", lines, PART_W'(3), PORT_W'(1));

    // level 1 up to the page end, then the takeover on the next page
    set_range(PART_W'(4), PF_LEVEL_W'(1), PF_LEVEL_W'(1));
    page = PF_PAGE_W'('h789);
    for (int index = 56; index < 64; index++) access (2, page, PF_INDEX_W'(index), PART_W'(4));
    access (2, page + 1'b1, PF_INDEX_W'(0), PART_W'(4));
    access (2, page + 1'b1, PF_INDEX_W'(1), PART_W'(4));
    lines.delete();
    for (int index = 60; index < 64; index++) lines.push_back(line_of(page, index));
    lines.push_back(line_of(page + 1'b1, 1));
    lines.push_back(line_of(page + 1'b1, 2));
    expect_lines("page end and takeover", lines, PART_W'(4), PORT_W'(2));

    // stride -3 at level 3 (D 8, G 2): from 50 down, limit i - 27
    set_range(PART_W'(5), PF_LEVEL_W'(3), PF_LEVEL_W'(3));
    page = PF_PAGE_W'('hABC);
    for (int index = 50; index >= 38; index -= 3) access (3, page, PF_INDEX_W'(index), PART_W'(5));
    // 41 triggers: base 41, lines 38 and 35; 38: furthest 35, lines 32 and 29
    lines.delete();
    lines.push_back(line_of(page, 38));
    lines.push_back(line_of(page, 35));
    lines.push_back(line_of(page, 32));
    lines.push_back(line_of(page, 29));
    expect_lines("stride -3 at level 3", lines, PART_W'(5), PORT_W'(3));

    // the filter drops the lines of a second port that follows the same stream
    page = PF_PAGE_W'('hDEF);
    for (int index = 0; index < 5; index++) begin
      access (0, page, PF_INDEX_W'(index), PART_W'(3));
      access (4, page, PF_INDEX_W'(index), PART_W'(3));
    end
    lines.delete();
    for (int index = 4; index <= 11; index++) lines.push_back(line_of(page, index));
    expect_lines("filter", lines, PART_W'(3), PORT_W'(0));

    // throttle: 16 triggers lift level 0 to 1, fewer bring it back down
    set_range(PART_W'(6), PF_LEVEL_W'(0), PF_LEVEL_W'(4));
    pulse_epoch();
    check(ctl.level[6] == '0, "level of partition 6 rose without triggers");
    page = PF_PAGE_W'('h321);
    for (int index = 0; index < 20; index++) access (0, page, PF_INDEX_W'(index), PART_W'(6));
    pulse_epoch();
    check(ctl.level[6] == PF_LEVEL_W'(1), $sformatf(
          "level of partition 6 is %0d after 17 triggers", ctl.level[6]));
    clear_lists();
    pulse_epoch();
    check(ctl.level[6] == '0, $sformatf(
          "level of partition 6 is %0d after an idle epoch", ctl.level[6]));

    // software counters
    bank_events(5, 1'b0, PART_W'(7));
    bank_events(3, 1'b1, PART_W'(7));
    read_counter(1'b0, PART_W'(7), value);
    check(value == 32'd5, $sformatf("PF_ISSUED[7] is %0d, expected 5", value));
    read_counter(1'b1, PART_W'(7), value);
    check(value == 32'd3, $sformatf("PF_USEFUL[7] is %0d, expected 3", value));
    @(negedge clk);
    ctl.cnt_clear = 1'b1;
    @(negedge clk);
    ctl.cnt_clear = 1'b0;
    wait_cycles(2);
    read_counter(1'b0, PART_W'(7), value);
    check(value == '0, $sformatf("PF_ISSUED[7] is %0d after CNT_CLEAR", value));

    wait_cycles(10);
    if (errors == 0) begin
      $display("PASS tb_pf_smoke: %0d checks", checks);
    end else begin
      $display("FAIL tb_pf_smoke: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
