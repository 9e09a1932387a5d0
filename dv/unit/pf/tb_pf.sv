module tb_pf
  import sbk_pkg::*;
  import tb_pf_model_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_PARTITIONS = 16,
    parameter int unsigned PF_STREAMS = 8
);

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  sbk_pf_train_t [NUM_PORTS-1:0] train;
  sbk_perf_evt_t [NUM_BANKS-1:0] perf;
  logic                          epoch_end;

  always #5 clk = ~clk;

  sbk_pfctl_if ctl ();
  sbk_queue_if pf_q[NUM_BANKS] ();

  logic     [NUM_BANKS-1:0] q_valid;
  logic     [NUM_BANKS-1:0] q_issue;
  sbk_req_t                 q_req   [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    assign q_valid[b]     = pf_q[b].valid;
    assign q_req[b]       = pf_q[b].req;
    assign pf_q[b].issue  = q_issue[b];
  end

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

  pf_model     model;
  longint      cycle;
  longint      cycle_limit;
  int unsigned errors;
  string       test_name;
  int          seed;
  bit          checking;
  int unsigned issue_percent;
  int unsigned reads_checked;
  int unsigned pops;
  int unsigned resets;
  int unsigned first_cycle_trains;
  bit          reset_last_cycle;
  line_t       popped[$];
  longint      trace_from;
  longint      trace_to;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "FAIL tb_pf %s: stopped at %0d errors", test_name, errors);
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic string line_text(longint unsigned line);
    return $sformatf("%0h:%0d", line >> PF_INDEX_W, line % PF_PAGE_LINES);
  endfunction

  // settings held by the register block
  task automatic set_range(int unsigned q, int unsigned min_level, int unsigned max_level);
    ctl.min_level[q] = PF_LEVEL_W'(min_level);
    ctl.max_level[q] = PF_LEVEL_W'(max_level);
  endtask

  task automatic set_thresholds(int unsigned high, int unsigned low);
    ctl.high = PF_THRESHOLD_W'(high);
    ctl.low  = PF_THRESHOLD_W'(low);
  endtask

  task automatic clear_pulses();
    train = '0;
    perf = '0;
    epoch_end = 1'b0;
    ctl.cnt_clear = 1'b0;
  endtask

  task automatic access(int unsigned p, longint unsigned line, int unsigned q);
    train[p].valid = 1'b1;
    train[p].line  = LINE_ADDR_W'(line);
    train[p].part  = PART_W'(q);
  endtask

  task automatic bank_event(int unsigned b, int unsigned q, bit is_issued, bit is_useful);
    perf[b].pf_issued = is_issued;
    perf[b].pf_useful = is_useful;
    perf[b].pf_part   = PART_W'(q);
  endtask

  function automatic inputs_t sample_inputs();
    inputs_t in;
    in.rst_n = rst_n;
    in.train = train;
    in.perf = '0;
    for (int b = 0; b < NUM_BANKS; b++) in.perf[b] = perf[b];
    in.epoch_end = epoch_end;
    in.cnt_clear = ctl.cnt_clear;
    in.enable = ctl.enable;
    in.high = ctl.high;
    in.low = ctl.low;
    for (int q = 0; q < MAX_PARTS; q++) begin
      in.min_level[q] = ctl.min_level[q];
      in.max_level[q] = ctl.max_level[q];
    end
    for (int b = 0; b < MAX_BANKS; b++) in.issue[b] = b < NUM_BANKS ? q_issue[b] : 1'b0;
    return in;
  endfunction

  // outputs registered at the last edge
  task automatic check_outputs();
    for (int b = 0; b < NUM_BANKS; b++) begin
      line_t    expected;
      bit       present;
      sbk_req_t request;
      present = model.head(b, expected);
      if (q_valid[b] !== present) begin
        fail($sformatf("bank %0d queue valid %b, expected %b%s", b, q_valid[b], present,
                       present ? $sformatf(" with %s part %0d port %0d", line_text(expected.line),
                                           expected.part, expected.port) : ""));
      end else if (present) begin
        request = '0;
        request.op = OP_PREFETCH;
        request.line = LINE_ADDR_W'(expected.line);
        request.part = PART_W'(expected.part);
        request.port = PORT_W'(expected.port);
        if (q_req[b] !== request) begin
          fail($sformatf("bank %0d offers op %0d line %s part %0d port %0d (request %h), expected %s part %0d port %0d",
                         b, q_req[b].op, line_text(q_req[b].line), q_req[b].part, q_req[b].port,
                         q_req[b], line_text(expected.line), expected.part, expected.port));
        end
      end
    end
    check_levels();
  endtask

  // The register block clamps PF_LEVEL, so the level outputs are the registers themselves and
  // must not follow a range driven since the last edge.
  task automatic check_levels();
    for (int q = 0; q < MAX_PARTS; q++) begin
      if (ctl.level[q] !== PF_LEVEL_W'(model.level[q])) begin
        fail($sformatf("level of partition %0d is %0d, expected %0d", q, ctl.level[q],
                       model.level[q]));
      end
    end
  endtask

  task automatic check_read();
    int unsigned index;
    index = ctl.read_index;
    if (ctl.read_data !== model.read(index)) begin
      fail($sformatf("%s of partition %0d reads %0h, expected %0h",
                     index >= MAX_PARTS ? "PF_USEFUL" : "PF_ISSUED", index % MAX_PARTS,
                     ctl.read_data, model.read(index)));
    end
    reads_checked++;
  endtask

  // One cycle: the caller has set this cycle's inputs. Pops follow the queue's valid with the
  // backpressure of issue_percent.
  task automatic tick();
    inputs_t in;
    for (int b = 0; b < NUM_BANKS; b++) q_issue[b] = q_valid[b] === 1'b1 && chance(issue_percent);
    ctl.read_index = (PART_W + 1)'($urandom);
    #1;
    if (checking) begin
      check_read();
      check_levels();
    end
    if (rst_n && reset_last_cycle && train != '0) first_cycle_trains++;
    reset_last_cycle = !rst_n;
    for (int b = 0; b < NUM_BANKS; b++) begin
      line_t line;
      if (q_issue[b] && model.head(b, line)) begin
        popped.push_back(line);
        pops++;
      end
    end
    in = sample_inputs();
    model.trace = cycle >= trace_from && cycle < trace_to;
    if (model.trace) $display("cycle %0d rst_n %b", cycle, rst_n);
    model.step(in);
    @(negedge clk);
    cycle++;
    // the register block shares the reset and restores PF_CTRL and PF_CFG with it
    if (!in.rst_n) default_settings();
    if (cycle > cycle_limit) $fatal(1, "FAIL tb_pf %s: watchdog at cycle %0d", test_name, cycle);
    clear_pulses();
    checking = 1;
    #1;
    check_outputs();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (model.queued() != 0) begin
      tick();
      if (++waited > 2000) begin
        fail("prefetches not drained");
        return;
      end
    end
    idle(2);
  endtask

  // A register write lands two cycles after a reset at the earliest, so the first cycle after
  // it keeps the reset settings.
  task automatic reset_unit(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
    resets++;
    tick();
  endtask

  task automatic default_settings();
    ctl.enable = 1'b1;
    set_thresholds(8, 4);
    for (int q = 0; q < MAX_PARTS; q++) set_range(q, 0, 0);
    ctl.read_index = '0;
    clear_pulses();
  endtask

  function automatic int unsigned part_of(int unsigned k);
    return k % NUM_PARTITIONS;
  endfunction

  // fresh pages for each stream of a test
  longint unsigned next_page = 64'h1000;
  function automatic longint unsigned new_page();
    next_page += 64'h11;
    return next_page;
  endfunction

  `include "tb_pf_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    model = new(NUM_BANKS, NUM_PARTITIONS, PF_STREAMS);
    cycle = 0;
    cycle_limit = 2_000_000;
    errors = 0;
    checking = 0;
    issue_percent = 100;
    q_issue = '0;
    default_settings();
    @(negedge clk);
    reset_unit(3);

    case (test_name)
      "stride": test_stride();
      "limit": test_limit();
      "repeat": test_repeat();
      "streams": test_streams();
      "ports": test_ports();
      "thresholds": test_thresholds();
      "rise_fall": test_rise_fall();
      "clamp": test_clamp();
      "saturation": test_saturation();
      "counters": test_counters();
      "enable": test_enable();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s tb_pf %s seed %0d banks %0d partitions %0d streams %0d: %0d cycles, %0d triggers, %0d lines sent, %0d queued, %0d popped, %0d full drops, %0d filter drops, %0d takeovers, %0d replacements, %0d rises, %0d falls, %0d clamps, %0d saturating adds, %0d reads, %0d resets",
             errors != 0 ? "FAIL" : "PASS", test_name, seed, NUM_BANKS, NUM_PARTITIONS, PF_STREAMS, cycle,
             model.trigger_total, model.sent_total, model.entered_total, pops,
             model.full_drops, model.filter_drops, model.takeovers, model.replacements,
             model.level_rises, model.level_falls, model.level_clamps, model.saturated_adds,
             reads_checked, resets);
    if (errors != 0) $fatal(1, "FAIL tb_pf %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
