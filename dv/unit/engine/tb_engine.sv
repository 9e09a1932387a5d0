module tb_engine
  import sbk_pkg::*;
  import tb_engine_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_WAYS       = 16,
    parameter int SETS_PER_BANK  = 256,
    parameter int NUM_PARTITIONS = 16,
    parameter int DEPTH          = 4
);

  localparam int LOCK = int'(ENG_LOCK);
  localparam int MAINT = int'(ENG_MAINT);
  localparam int SCRUB = int'(ENG_SCRUB);
  localparam int BANK_BITS = $clog2(NUM_BANKS);

  localparam logic [1:0] CMD_PRELOAD = 2'd1;
  localparam logic [1:0] CMD_RELEASE = 2'd2;
  localparam logic [1:0] CMD_SUSPEND = 2'd3;
  localparam logic [1:0] MOP_CLEAN = 2'd1;
  localparam logic [1:0] MOP_INVAL = 2'd2;
  localparam logic [1:0] MOP_CLEAN_INVAL = 2'd3;
  localparam logic [1:0] SCP_RANGE = 2'd0;
  localparam logic [1:0] SCP_SET_WAY = 2'd1;
  localparam logic [1:0] SCP_PARTITION = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic clean_busy;

  always #5 clk = !clk;

  // design under test and its surroundings
  sbk_engctl_if ctl ();
  sbk_eng_if lock_if[NUM_BANKS] ();
  sbk_eng_if maint_if[NUM_BANKS] ();
  sbk_eng_if scrub_if[NUM_BANKS] ();
  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_queue_if fill_q[NUM_BANKS] ();
  sbk_queue_if correct_q[NUM_BANKS] ();
  sbk_queue_if pf_q[NUM_BANKS] ();
  sbk_bank_req_if bank_req[NUM_BANKS] ();
  sbk_bank_stat_if stat[NUM_BANKS] ();

  sbk_eng_rsp_t [NUM_BANKS-1:0] rsp;
  logic [NUM_BANKS-1:0] bank_clean_busy;
  logic [NUM_PORTS:0][WEIGHT_W-1:0] weight;

  // engine handshakes and results seen by the monitor
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] eng_valid;
  logic [NUM_ENGINES-1:0][NUM_BANKS-1:0] eng_ready;
  sbk_req_t [NUM_ENGINES-1:0][NUM_BANKS-1:0] eng_req;

  assign clean_busy = |bank_clean_busy;

  sbk_lock #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_lock (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (ctl),
      .req      (lock_if),
      .rsp      (rsp)
  );

  sbk_maint #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_maint (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .ctl       (ctl),
      .req       (maint_if),
      .rsp       (rsp),
      .clean_busy(clean_busy)
  );

  sbk_scrub #(
      .NUM_BANKS    (NUM_BANKS),
      .NUM_WAYS     (NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .ctl      (ctl),
      .req      (scrub_if),
      .rsp      (rsp)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_PORTS-1:0] port_valid;
    sbk_req_t [NUM_PORTS-1:0] port_req;
    logic [NUM_PORTS-1:0] port_issue;
    logic unused_issue;

    sbk_eng_queue #(
        .DEPTH(DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .lock    (lock_if[b]),
        .maint   (maint_if[b]),
        .scrub   (scrub_if[b]),
        .engine_q(engine_q[b]),
        .stat    (stat[b])
    );

    sbk_bank_arb u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_valid(port_valid),
        .port_req  (port_req),
        .port_issue(port_issue),
        .engine_q  (engine_q[b]),
        .fill_q    (fill_q[b]),
        .correct_q (correct_q[b]),
        .pf_q      (pf_q[b]),
        .weight    (weight),
        .bank_req  (bank_req[b])
    );

    tb_engine_bank #(
        .BANK_INDEX(b)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_done (init_done),
        .req       (bank_req[b]),
        .stat      (stat[b]),
        .clean_busy(bank_clean_busy[b])
    );

    assign fill_q[b].valid = 1'b0;
    assign fill_q[b].req = '0;
    assign correct_q[b].valid = 1'b0;
    assign correct_q[b].req = '0;
    assign pf_q[b].valid = 1'b0;
    assign pf_q[b].req = '0;
    assign unused_issue = ^{port_issue, fill_q[b].issue, correct_q[b].issue, pf_q[b].issue};
    assign rsp[b] = stat[b].eng;

    // port traffic that competes for the bank, each port read accepted at D
    always @(posedge clk) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        sbk_req_t r;
        r = '0;
        r.op = OP_READ;
        r.port = PORT_W'(p);
        r.line = set_line(rnd(0, SETS_PER_BANK - 1), b);
        port_valid[p] <= rst_n && init_done && chance(port_pct);
        port_req[p]   <= r;
      end
    end

    assign eng_valid[LOCK][b] = lock_if[b].valid;
    assign eng_ready[LOCK][b] = lock_if[b].ready;
    assign eng_req[LOCK][b] = lock_if[b].req;
    assign eng_valid[MAINT][b] = maint_if[b].valid;
    assign eng_ready[MAINT][b] = maint_if[b].ready;
    assign eng_req[MAINT][b] = maint_if[b].req;
    assign eng_valid[SCRUB][b] = scrub_if[b].valid;
    assign eng_ready[SCRUB][b] = scrub_if[b].ready;
    assign eng_req[SCRUB][b] = scrub_if[b].req;
  end

  // monitor

  int lock_events = 0;
  int maint_events = 0;
  longint unsigned lock_event_cycle = 0;
  longint unsigned maint_event_cycle = 0;
  longint unsigned clean_drained_cycle = 0;
  int open_before = 0;
  bit scrub_strict = 0;
  int scrub_gap = 1;
  longint unsigned scrub_last_push[MAX_BANKS];
  int scrub_gap_checked = 0;

  always @(negedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle watchdog after %0d cycles", CYCLE_LIMIT);
    if (rst_n) begin
      int open;

      // pushes
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (eng_valid[e][b] && eng_ready[e][b]) begin
            pushes[e][b]++;
            last_push_cycle[e] = cycle;
            if (!init_done) fail($sformatf("engine %0d pushed before init_done", e));
            if (e == SCRUB) begin
              if (scrub_strict && scrub_last_push[b] != 0) begin
                if (cycle - scrub_last_push[b] != longint'(scrub_gap))
                  fail($sformatf(
                       "bank %0d: scrub pushes %0d cycles apart, interval %0d",
                       b,
                       cycle - scrub_last_push[b],
                       scrub_gap
                       ));
                scrub_gap_checked++;
              end
              scrub_last_push[b] = cycle;
            end
          end
        end
      end

      // results
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rsp[b].valid) begin
          int e;
          e = int'(rsp[b].engine);
          if (e >= NUM_ENGINES) begin
            fail($sformatf("bank %0d: result for engine %0d", b, e));
          end else if (rsp[b].pending) begin
            pendings[e]++;
            if (e != LOCK) fail("pending result for an engine other than the lock engine");
          end else begin
            finals[e]++;
            last_final_cycle[e] = cycle;
            if (rsp[b].fail) fails[e]++;
            if (finals[e] > accepted_total[e])
              fail($sformatf("engine %0d: more final results than accepted requests", e));
          end
        end
      end

      // clean entries
      open = open_cleans();
      if (open == 0 && open_before != 0) clean_drained_cycle = cycle;
      open_before = open;

      // command completion
      if (ctl.lock_done_event) begin
        lock_events++;
        lock_event_cycle = cycle;
        if (!ctl.lock_done) fail("lock done event without LOCK_STATUS.DONE");
        // a SUSPEND of another partition completes while the running command goes on
        if (!ctl.lock_busy) begin
          if (outstanding(LOCK) != 0)
            fail($sformatf("lock done with %0d results outstanding", outstanding(LOCK)));
          if (total_pushes(LOCK) != accepted_total[LOCK])
            fail($sformatf(
                 "lock done with %0d pushed and %0d accepted",
                 total_pushes(
                     LOCK
                 ),
                 accepted_total[LOCK]
                 ));
        end
      end
      if (ctl.maint_done_event) begin
        maint_events++;
        maint_event_cycle = cycle;
        if (!ctl.maint_done) fail("maintenance done event without MAINT_STATUS.DONE");
        if (ctl.maint_busy) fail("maintenance done event while busy");
        if (outstanding(MAINT) != 0)
          fail($sformatf("maintenance done with %0d results outstanding", outstanding(MAINT)));
        if (total_pushes(MAINT) != accepted_total[MAINT])
          fail($sformatf(
               "maintenance done with %0d pushed and %0d accepted",
               total_pushes(
                   MAINT
               ),
               accepted_total[MAINT]
               ));
        if (open != 0) fail($sformatf("maintenance done with %0d clean write-backs open", open));
        if (clean_busy) fail("maintenance done while clean_busy");
      end
      if (!ctl.scrub_busy && outstanding(SCRUB) != 0)
        fail($sformatf("SCRUB_BUSY low with %0d scrub results outstanding", outstanding(SCRUB)));
    end
    cycle++;
  end

  // command drivers

  task automatic lock_command(input logic [1:0] cmd, input int part);
    ctl.lock_cmd_valid <= 1'b1;
    ctl.lock_cmd <= cmd;
    ctl.lock_part <= PART_W'(part);
    @(posedge clk);
    ctl.lock_cmd_valid <= 1'b0;
    ctl.lock_cmd <= 2'(rnd(0, 3));
  endtask

  task automatic maint_command(input logic [1:0] op, input logic [1:0] scope, input int part,
                               input int bank, input int set, input int way);
    ctl.maint_cmd_valid <= 1'b1;
    ctl.maint_op <= op;
    ctl.maint_scope <= scope;
    ctl.maint_part <= PART_W'(part);
    ctl.maint_bank <= BANK_W'(bank);
    ctl.maint_set <= SET_W'(set);
    ctl.maint_way <= WAY_W'(way);
    @(posedge clk);
    ctl.maint_cmd_valid <= 1'b0;
  endtask

  task automatic wait_lock_events(input int count, input int limit, input string what);
    int waited;
    waited = 0;
    while (lock_events < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "FAIL %s: no lock completion within %0d cycles", what, limit);
    end
  endtask

  task automatic wait_maint_events(input int count, input int limit, input string what);
    int waited;
    waited = 0;
    while (maint_events < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        $fatal(1, "FAIL %s: no maintenance completion within %0d cycles", what, limit);
    end
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut(input int init_delay);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    ctl.lock_cmd_valid <= 1'b0;
    ctl.maint_cmd_valid <= 1'b0;
    ctl.scrub_enable <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    clear_records();
    lock_events  = 0;
    maint_events = 0;
    foreach (scrub_last_push[b]) scrub_last_push[b] = 0;
    if (init_delay > 0) begin
      repeat (init_delay) @(posedge clk);
      init_done <= 1'b1;
      @(posedge clk);
    end
  endtask

  // expected request streams

  typedef struct {
    op_e               op;
    scope_e            scope;
    logic [PART_W-1:0] part;
    bit                check_part;
    bit                check_way;
  } shape_t;

  // every accepted request of the engine must be one of the expected keys, each exactly once
  function automatic void check_stream(input int engine, input bit expected[longint],
                                       input shape_t shape, input bit all_expected,
                                       input string what);
    bit seen[longint];
    int missing;
    int reported;
    reported = 0;
    for (int i = 0; i < accepted[engine].size(); i++) begin
      sbk_req_t r;
      longint   key;
      r   = accepted[engine][i].req;
      key = shape.check_way ? ((longint'(r.line) << 4) | longint'(r.way)) : longint'(r.line);
      if (r.op != shape.op || r.scope != shape.scope || (shape.check_part && r.part != shape.part))
      begin
        if (reported++ < 3)
          fail($sformatf(
               "%s: request %s scope %s part %0d, expected %s scope %s part %0d",
               what,
               r.op.name(),
               r.scope.name(),
               r.part,
               shape.op.name(),
               shape.scope.name(),
               shape.part
               ));
      end
      if (!expected.exists(key)) begin
        if (reported++ < 3)
          fail($sformatf(
               "%s: unexpected request line %h way %0d in bank %0d",
               what,
               r.line,
               r.way,
               accepted[engine][i].bank
               ));
      end else if (seen.exists(key)) begin
        if (reported++ < 3) fail($sformatf("%s: line %h way %0d sent twice", what, r.line, r.way));
      end
      seen[key] = 1;
    end
    $display("%s: %0d requests checked against %0d expected", what, accepted[engine].size(),
             expected.size());
    if (all_expected) begin
      missing = 0;
      foreach (expected[key]) if (!seen.exists(key)) missing++;
      if (missing != 0)
        fail($sformatf("%s: %0d of %0d requests missing", what, missing, expected.size()));
    end
  endfunction

  function automatic void expect_lines(inout bit expected[longint], input longint first,
                                       input longint last);
    for (longint line = first; line <= last; line++) expected[line] = 1;
  endfunction

  function automatic void expect_sets(inout bit expected[longint]);
    for (int b = 0; b < num_banks; b++)
    for (int s = 0; s < SETS_PER_BANK; s++) expected[longint'(set_line(s, b))] = 1;
  endfunction

  function automatic void expect_set_ways(inout bit expected[longint]);
    for (int b = 0; b < num_banks; b++)
    for (int s = 0; s < SETS_PER_BANK; s++)
    for (int w = 0; w < num_ways; w++) expected[(longint'(set_line(s, b))<<4)|longint'(w)] = 1;
  endfunction

  function automatic op_e maint_op_of(input logic [1:0] op);
    case (op)
      MOP_CLEAN: return OP_CLEAN;
      MOP_INVAL: return OP_INVAL;
      default:   return OP_CLEAN_INVAL;
    endcase
  endfunction

  // lock engine

  task automatic run_preload(input int part, input longint start_addr, input longint end_addr,
                             input string what);
    bit expected[longint];
    shape_t shape;
    int events;
    longint unsigned command_cycle;
    ctl.lock_start <= ADDR_W'(start_addr);
    ctl.lock_end   <= ADDR_W'(end_addr);
    @(posedge clk);
    clear_engine(LOCK);
    events = lock_events;
    command_cycle = cycle;
    lock_command(CMD_PRELOAD, part);
    @(posedge clk);
    if (ctl.lock_done) fail($sformatf("%s: LOCK_STATUS.DONE still set after a PRELOAD", what));
    if (!ctl.lock_busy) fail($sformatf("%s: LOCK_STATUS.BUSY not set after a PRELOAD", what));
    wait_lock_events(events + 1, 200_000, what);
    settle(2);
    if (start_addr >> 6 <= end_addr >> 6) expect_lines(expected, start_addr >> 6, end_addr >> 6);
    shape = '{
        op: OP_PRELOAD,
        scope: SCOPE_LINE,
        part: PART_W'(part),
        check_part: 1,
        check_way: 0
    };
    check_stream(LOCK, expected, shape, 1, what);
    if (lock_events != events + 1)
      fail($sformatf("%s: %0d completions for one command", what, lock_events - events));
    if (ctl.lock_busy) fail($sformatf("%s: busy after completion", what));
    if (ctl.lock_fail_count != APB_DATA_W'(fails[LOCK]))
      fail($sformatf(
           "%s: LOCK_FAIL_CNT %0d, %0d lines failed", what, ctl.lock_fail_count, fails[LOCK]));
    if (accepted_total[LOCK] == 0) begin
      if (lock_event_cycle - command_cycle > 4)
        fail($sformatf("%s: empty preload took %0d cycles", what, lock_event_cycle - command_cycle
             ));
    end else if (lock_event_cycle - last_final_cycle[LOCK] > 2) begin
      fail($sformatf(
           "%s: done %0d cycles after the last result",
           what,
           lock_event_cycle - last_final_cycle[LOCK]
           ));
    end
  endtask

  task automatic run_release(input int part, input string what);
    bit expected[longint];
    shape_t shape;
    int events;
    int fail_count;
    @(posedge clk);
    clear_engine(LOCK);
    events = lock_events;
    fail_count = int'(ctl.lock_fail_count);
    lock_command(CMD_RELEASE, part);
    wait_lock_events(events + 1, 200_000, what);
    settle(2);
    expect_sets(expected);
    shape = '{
        op: OP_RELEASE,
        scope: SCOPE_LINE,
        part: PART_W'(part),
        check_part: 1,
        check_way: 0
    };
    check_stream(LOCK, expected, shape, 1, what);
    if (int'(ctl.lock_fail_count) != fail_count)
      fail($sformatf("%s: RELEASE changed LOCK_FAIL_CNT", what));
    if (lock_event_cycle - last_final_cycle[LOCK] > 2)
      fail($sformatf(
           "%s: done %0d cycles after the last result",
           what,
           lock_event_cycle - last_final_cycle[LOCK]
           ));
  endtask

  // a random range of up to lines long: empty, at the top of the space, within one line, or
  // anywhere, and unaligned at either end
  function automatic void random_range(input int kind, input int lines, output longint start_addr,
                                       output longint end_addr);
    longint top;
    top = (longint'(1) << ADDR_W) - 1;
    case (kind % 4)
      0: begin
        start_addr = longint'(rnd(64, 1 << 20)) << 6;
        end_addr   = start_addr - longint'(rnd(1, 200));
      end
      1: begin
        start_addr = top - (longint'(rnd(0, lines - 1)) << 6) - longint'(rnd(0, 63));
        end_addr   = top - longint'(rnd(0, 63));
      end
      2: begin
        start_addr = (longint'(rnd(0, 1 << 20)) << 6) + longint'(rnd(0, 63));
        end_addr   = (start_addr & ~longint'(63)) + longint'(rnd(0, 63));
      end
      default: begin
        start_addr = (longint'(rng64()) & top) - (longint'(lines) << 6);
        if (start_addr < 0) start_addr = 0;
        end_addr = start_addr + (longint'(rnd(0, lines - 1)) << 6) + longint'(rnd(0, 63));
      end
    endcase
  endfunction

  task automatic test_preload();
    busy_knobs();
    run_preload(3 % num_partitions, 40'h12_3456_7840, 40'h12_3456_7840 + 64 * 300 + 17,
                "preload long");
    run_preload(1, 40'h100, 40'h13f, "preload one line");
    run_preload(2, 40'h1000, 40'h0fff, "preload empty");
    run_preload(2, 40'h0, 40'h7f, "preload lines 0 and 1");
    run_preload(2, 40'h3f, 40'h0, "preload line 0");
    run_preload(2, 40'hff_ffff_ff80, 40'hff_ffff_ffff, "preload last two lines");
    // carries between the halves of the walkers' range and next-line arithmetic
    run_preload(1, 40'h1ff_ffc0, 40'h200_0000, "preload across 32 MiB");
    run_preload(1, 40'hff_f000, 40'h100_1000, "preload across 16 MiB");
    run_preload(1, 40'h7f_f000, 40'h80_1000, "preload across 8 MiB");
    run_preload(1, 40'h3_ff00, 40'h4_0100, "preload across 256 KiB");
    run_preload(1, 40'h7_ff00, 40'h8_0100, "preload across 512 KiB");
    run_preload(1, 40'hf_ff00, 40'h10_0100, "preload across 1 MiB");
    run_preload(1, 40'h3f_ffff_ffc0, 40'h40_0000_0000, "preload across 256 GiB");
    run_preload(1, 40'h3fff_ff00, 40'h4000_0100, "preload across 1 GiB");
    run_preload(1, 40'h7fff_ff00, 40'h8000_0100, "preload across 2 GiB");
    run_preload(1, 40'hffff_ff00, 40'h1_0000_0100, "preload across 4 GiB");
    for (int i = 0; i < 12; i++) begin
      longint start_addr, end_addr;
      random_range(i, rnd(1, 200), start_addr, end_addr);
      run_preload(rnd(0, num_partitions - 1), start_addr, end_addr, $sformatf(
                  "preload random %0d", i));
    end
  endtask

  task automatic test_release();
    busy_knobs();
    fail_pct = 50;
    run_preload(4 % num_partitions, 40'h4000, 40'h4000 + 64 * 40, "release fail count");
    run_release(4 % num_partitions, "release");
    default_knobs();
    run_release(num_partitions - 1, "release idle bank");
  endtask

  task automatic test_lock_suspend();
    busy_knobs();
    for (int i = 0; i < 6; i++) begin
      bit expected[longint];
      shape_t shape;
      int events;
      int part;
      bit release_command;
      longint unsigned suspend_cycle;
      string what;
      release_command = (i % 2) == 1;
      what = $sformatf("suspend %s %0d", release_command ? "release" : "preload", i);
      part = rnd(0, num_partitions - 1);
      ctl.lock_start <= ADDR_W'(40'h80_0000);
      ctl.lock_end   <= ADDR_W'(40'h80_0000 + 64 * 3000);
      @(posedge clk);
      clear_engine(LOCK);
      events = lock_events;
      lock_command(release_command ? CMD_RELEASE : CMD_PRELOAD, part);
      // a release sends one request per set, so in a build of few sets the suspend follows at once
      if (release_command && SETS_PER_BANK < 64) settle(rnd(1, 2));
      else settle(rnd(10, 150));
      suspend_cycle = cycle;
      lock_command(CMD_SUSPEND, part);
      wait_lock_events(events + 1, 20_000, what);
      settle(3);
      if (lock_events != events + 1)
        fail($sformatf("%s: %0d completions", what, lock_events - events));
      if (last_push_cycle[LOCK] > suspend_cycle)
        fail($sformatf(
             "%s: pushed at cycle %0d after the suspend at %0d",
             what,
             last_push_cycle[LOCK],
             suspend_cycle
             ));
      if (release_command) expect_sets(expected);
      else expect_lines(expected, 40'h80_0000 >> 6, (40'h80_0000 + 64 * 3000) >> 6);
      shape = '{
          op: release_command ? OP_RELEASE : OP_PRELOAD,
          scope: SCOPE_LINE,
          part: PART_W'(part),
          check_part: 1,
          check_way: 0
      };
      check_stream(LOCK, expected, shape, 0, what);
      if (accepted_total[LOCK] == 0 || accepted_total[LOCK] >= expected.size())
        fail($sformatf(
             "%s: %0d of %0d requests sent, so the suspend was not exercised",
             what,
             accepted_total[LOCK],
             expected.size()
             ));
      if (ctl.lock_busy || !ctl.lock_done) fail($sformatf("%s: status after suspend", what));
    end
  endtask

  task automatic test_lock_ignore();
    int events;
    int part;
    int other;
    bit expected[longint];
    shape_t shape;
    longint unsigned write_cycle;
    busy_knobs();

    // SUSPEND while idle completes at once
    events = lock_events;
    write_cycle = cycle;
    lock_command(CMD_SUSPEND, 0);
    settle(3);
    if (lock_events != events + 1 || lock_event_cycle - write_cycle > 2)
      fail("SUSPEND while idle did not complete at once");

    // CMD 0 does nothing
    events = lock_events;
    ctl.lock_cmd_valid <= 1'b1;
    ctl.lock_cmd <= 2'd0;
    ctl.lock_part <= '0;
    @(posedge clk);
    ctl.lock_cmd_valid <= 1'b0;
    settle(10);
    if (lock_events != events || ctl.lock_busy) fail("LOCK_CMD with CMD 0 was not ignored");

    // commands while a preload runs
    part  = rnd(0, num_partitions - 1);
    other = (part + 1) % num_partitions;
    ctl.lock_start <= ADDR_W'(40'h2_0000);
    ctl.lock_end   <= ADDR_W'(40'h2_0000 + 64 * 800);
    @(posedge clk);
    clear_engine(LOCK);
    events = lock_events;
    lock_command(CMD_PRELOAD, part);
    settle(20);
    lock_command(CMD_PRELOAD, other);
    settle(5);
    lock_command(CMD_RELEASE, other);
    settle(5);
    write_cycle = cycle;
    lock_command(CMD_SUSPEND, other);
    settle(3);
    if (lock_events != events + 1 || lock_event_cycle - write_cycle > 2)
      fail("SUSPEND of another partition did not complete at once");
    if (!ctl.lock_busy) fail("SUSPEND of another partition stopped the running preload");
    if (num_partitions < 16) begin
      write_cycle = cycle;
      lock_command(CMD_PRELOAD, 15);
      settle(3);
      if (lock_events != events + 1) fail("PRELOAD while busy was not ignored");
    end
    wait_lock_events(events + 2, 100_000, "ignore");
    settle(2);
    expect_lines(expected, 40'h2_0000 >> 6, (40'h2_0000 + 64 * 800) >> 6);
    shape = '{
        op: OP_PRELOAD,
        scope: SCOPE_LINE,
        part: PART_W'(part),
        check_part: 1,
        check_way: 0
    };
    check_stream(LOCK, expected, shape, 1, "ignore while busy");
    if (lock_events != events + 2) fail("ignored commands completed");

    // partitions outside the build complete at once without effect
    if (num_partitions < 16) begin
      int fail_count;
      fail_count = int'(ctl.lock_fail_count);
      for (int c = 1; c <= 2; c++) begin
        clear_engine(LOCK);
        events = lock_events;
        write_cycle = cycle;
        lock_command(c == 1 ? CMD_PRELOAD : CMD_RELEASE, num_partitions + rnd(0, 15 - num_partitions
                     ));
        settle(20);
        if (lock_events != events + 1 || lock_event_cycle - write_cycle > 2)
          fail("command for a partition outside the build did not complete at once");
        if (total_pushes(LOCK) != 0)
          fail("command for a partition outside the build sent requests");
        if (int'(ctl.lock_fail_count) != fail_count)
          fail("command for a partition outside the build changed LOCK_FAIL_CNT");
      end
    end
  endtask

  // maintenance engine

  task automatic run_maint(input logic [1:0] op, input logic [1:0] scope, input int part,
                           input int bank, input int set, input int way, input longint start_addr,
                           input longint end_addr, input string what);
    bit expected[longint];
    shape_t shape;
    int events;
    longint unsigned command_cycle;
    longint unsigned settled;
    bit in_build;
    ctl.maint_start <= ADDR_W'(start_addr);
    ctl.maint_end   <= ADDR_W'(end_addr);
    @(posedge clk);
    clear_engine(MAINT);
    events = maint_events;
    command_cycle = cycle;
    maint_command(op, scope, part, bank, set, way);
    @(posedge clk);
    in_build = scope == SCP_RANGE || (scope == SCP_SET_WAY && bank < num_banks && set < SETS_PER_BANK &&
        way < num_ways)
        || (scope == SCP_PARTITION && part < num_partitions);
    if (!in_build) begin
      if (!ctl.maint_done || ctl.maint_busy)
        fail($sformatf("%s: command outside the build did not complete at once", what));
    end else begin
      if (ctl.maint_done) fail($sformatf("%s: MAINT_STATUS.DONE still set after a command", what));
      if (!ctl.maint_busy) fail($sformatf("%s: MAINT_STATUS.BUSY not set after a command", what));
    end
    wait_maint_events(events + 1, 400_000, what);
    settle(2);
    shape = '{
        op: maint_op_of(op),
        scope: SCOPE_LINE,
        part: PART_W'(part),
        check_part: 0,
        check_way: 0
    };
    case (scope)
      SCP_RANGE: begin
        if (start_addr >> 6 <= end_addr >> 6)
          expect_lines(expected, start_addr >> 6, end_addr >> 6);
      end
      SCP_SET_WAY: begin
        shape.scope = SCOPE_SET_WAY;
        shape.check_way = 1;
        if (bank < num_banks && way < num_ways)
          expected[(longint'(set_line(set, bank))<<4)|longint'(way)] = 1;
      end
      default: begin
        shape.scope = SCOPE_PART;
        shape.check_way = 1;
        shape.check_part = 1;
        if (part < num_partitions) expect_set_ways(expected);
      end
    endcase
    check_stream(MAINT, expected, shape, 1, what);
    if (maint_events != events + 1)
      fail($sformatf("%s: %0d completions for one command", what, maint_events - events));
    settled = command_cycle;
    if (accepted_total[MAINT] != 0 && last_final_cycle[MAINT] > settled)
      settled = last_final_cycle[MAINT];
    if (clean_drained_cycle > settled) settled = clean_drained_cycle;
    if (maint_event_cycle - settled > 4)
      fail($sformatf(
           "%s: done %0d cycles after the last result and write-back",
           what,
           maint_event_cycle - settled
           ));
  endtask

  function automatic logic [1:0] random_op();
    return 2'(rnd(1, 3));
  endfunction

  task automatic test_maint_range();
    busy_knobs();
    run_maint(MOP_CLEAN, SCP_RANGE, 0, 0, 0, 0, 40'h1_0000, 40'h1_0000 + 64 * 257 + 3,
              "range clean");
    run_maint(MOP_CLEAN_INVAL, SCP_RANGE, 0, 0, 0, 0, 40'h5_0040, 40'h5_0040, "range one line");
    run_maint(MOP_INVAL, SCP_RANGE, 0, 0, 0, 0, 40'h5_0040, 40'h5_003f, "range empty");
    run_maint(MOP_INVAL, SCP_RANGE, 0, 0, 0, 0, 40'h0, 40'h40, "range lines 0 and 1");
    for (int i = 0; i < 12; i++) begin
      longint start_addr, end_addr;
      random_range(i, rnd(1, 300), start_addr, end_addr);
      run_maint(random_op(), SCP_RANGE, 0, 0, 0, 0, start_addr, end_addr, $sformatf(
                "range random %0d", i));
    end
  endtask

  task automatic test_maint_set_way();
    busy_knobs();
    for (int i = 0; i < 24; i++) begin
      int bank, way;
      bank = (i % 4 == 3) ? rnd(0, MAX_BANKS - 1) : rnd(0, num_banks - 1);
      way  = (i % 4 == 2) ? rnd(0, MAX_WAYS - 1) : rnd(0, num_ways - 1);
      run_maint(random_op(), SCP_SET_WAY, 0, bank, rnd(0, SETS_PER_BANK - 1), way, 0, 0, $sformatf(
                "set/way %0d bank %0d way %0d", i, bank, way));
    end
  endtask

  task automatic test_maint_partition();
    busy_knobs();
    run_maint(MOP_CLEAN_INVAL, SCP_PARTITION, rnd(0, num_partitions - 1), 0, 0, 0, 0, 0,
              "partition");
    if (num_partitions < 16)
      run_maint(MOP_CLEAN, SCP_PARTITION, rnd(num_partitions, 15), 0, 0, 0, 0, 0,
                "partition outside the build");
  endtask

  task automatic test_maint_ignore();
    int events;
    bit expected[longint];
    shape_t shape;
    busy_knobs();

    // OP 0 and SCOPE 3 do nothing
    events = maint_events;
    clear_engine(MAINT);
    maint_command(2'd0, SCP_RANGE, 0, 0, 0, 0);
    settle(3);
    maint_command(MOP_CLEAN, 2'd3, 0, 0, 0, 0);
    settle(10);
    if (maint_events != events || ctl.maint_busy || total_pushes(MAINT) != 0)
      fail("MAINT_CMD with OP 0 or SCOPE 3 was not ignored");

    // commands while a range runs
    ctl.maint_start <= ADDR_W'(40'h3_0000);
    ctl.maint_end   <= ADDR_W'(40'h3_0000 + 64 * 600);
    @(posedge clk);
    clear_engine(MAINT);
    maint_command(MOP_CLEAN, SCP_RANGE, 0, 0, 0, 0);
    settle(30);
    maint_command(MOP_INVAL, SCP_PARTITION, 1, 0, 0, 0);
    settle(4);
    maint_command(MOP_INVAL, SCP_SET_WAY, 0, 0, 5, 1);
    settle(4);
    maint_command(MOP_INVAL, SCP_SET_WAY, 0, 3, 5, 15);
    wait_maint_events(events + 1, 100_000, "maintenance ignore");
    settle(20);
    expect_lines(expected, 40'h3_0000 >> 6, (40'h3_0000 + 64 * 600) >> 6);
    shape = '{op: OP_CLEAN, scope: SCOPE_LINE, part: '0, check_part: 0, check_way: 0};
    check_stream(MAINT, expected, shape, 1, "maintenance ignore while busy");
    if (maint_events != events + 1) fail("maintenance commands while busy were not ignored");
  endtask

  // every clean is dirty and its B is slow, so done waits for the eviction buffer
  task automatic test_maint_clean_wait();
    busy_knobs();
    dirty_pct = 100;
    b_min = 1;
    b_max = 3;
    for (int i = 0; i < 8; i++)
      run_maint(MOP_CLEAN, SCP_SET_WAY, 0, rnd(0, num_banks - 1), rnd(0, SETS_PER_BANK - 1), rnd(
                0, num_ways - 1), 0, 0, $sformatf("clean wait short %0d", i));
    b_min = 20;
    b_max = 300;
    for (int i = 0; i < 4; i++) begin
      longint start_addr;
      start_addr = longint'(rnd(0, 1 << 20)) << 6;
      run_maint(i % 2 == 0 ? MOP_CLEAN : MOP_CLEAN_INVAL, SCP_RANGE, 0, 0, 0, 0, start_addr,
                start_addr + 64 * rnd(0, 40), $sformatf("clean wait long %0d", i));
    end
  endtask

  // scrubber

  // checks each bank's scrub requests walk (set, way) with way fastest from where it stood
  task automatic check_scrub_walk(inout int position[MAX_BANKS], input string what);
    for (int i = 0; i < accepted[SCRUB].size(); i++) begin
      accepted_t a;
      int set, way;
      a   = accepted[SCRUB][i];
      set = position[a.bank] / num_ways;
      way = position[a.bank] % num_ways;
      if (a.req.line != set_line(
              set, a.bank
          ) || int'(a.req.way) != way || a.req.scope != SCOPE_SET_WAY) begin
        fail($sformatf(
             "%s: bank %0d scrubbed line %h way %0d, expected set %0d way %0d",
             what,
             a.bank,
             a.req.line,
             a.req.way,
             set,
             way
             ));
        return;
      end
      position[a.bank] = (position[a.bank] + 1) % (SETS_PER_BANK * num_ways);
    end
  endtask

  task automatic stop_scrub(input string what);
    int waited;
    longint unsigned cleared;
    ctl.scrub_enable <= 1'b0;
    cleared = cycle;
    @(posedge clk);
    waited = 0;
    while (ctl.scrub_busy) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "FAIL %s: SCRUB_BUSY stuck", what);
    end
    if (outstanding(SCRUB) != 0) fail($sformatf("%s: SCRUB_BUSY fell too early", what));
    if (last_final_cycle[SCRUB] > cleared) cleared = last_final_cycle[SCRUB];
    if (cycle - cleared > 3)
      fail($sformatf(
           "%s: SCRUB_BUSY fell %0d cycles after SCRUB_EN was cleared and the last result",
           what,
           cycle - cleared
           ));
  endtask

  task automatic test_scrub();
    int position[MAX_BANKS];
    int intervals[4] = '{0, 1, 3, 17};
    foreach (position[b]) position[b] = 0;
    clear_engine(SCRUB);

    // quiet banks: exactly one request per interval
    default_knobs();
    foreach (intervals[k]) begin
      int cycles;
      scrub_gap = intervals[k] == 0 ? 1 : intervals[k];
      foreach (scrub_last_push[b]) scrub_last_push[b] = 0;
      scrub_gap_checked = 0;
      scrub_strict = 1;
      ctl.scrub_interval <= APB_DATA_W'(intervals[k]);
      ctl.scrub_enable   <= 1'b1;
      cycles = 40 * scrub_gap + 20;
      settle(cycles);
      scrub_strict = 0;
      stop_scrub($sformatf("scrub interval %0d", intervals[k]));
      if (scrub_gap_checked < 30 * num_banks)
        fail($sformatf("scrub interval %0d: only %0d gaps checked", intervals[k], scrub_gap_checked
             ));
      check_scrub_walk(position, $sformatf("scrub interval %0d", intervals[k]));
      clear_engine(SCRUB);
    end

    // busy banks: requests wait but keep the walk
    busy_knobs();
    ctl.scrub_interval <= 32'd2;
    ctl.scrub_enable   <= 1'b1;
    settle(3000);
    stop_scrub("scrub under load");
    check_scrub_walk(position, "scrub under load");
    if (accepted_total[SCRUB] < 3000 / 2 / 4)
      fail($sformatf("scrub under load: only %0d requests", accepted_total[SCRUB]));
    clear_engine(SCRUB);

    // Banks that stall for six intervals hold four requests in the queue and owe two, and each
    // owed request is still sent, so the count matches the ticks.
    default_knobs();
    begin
      longint unsigned enabled;
      ctl.scrub_interval <= 32'd8;
      ctl.scrub_enable   <= 1'b1;
      enabled = cycle;
      for (int i = 0; i < 10; i++) begin
        ready_pct = 0;
        settle(48);
        ready_pct = 100;
        settle(60);
      end
      enabled = cycle - enabled;
      stop_scrub("scrub stalls");
      check_scrub_walk(position, "scrub stalls");
      for (int b = 0; b < num_banks; b++) begin
        if (pushes[SCRUB][b] < int'(enabled / 8) - 1 || pushes[SCRUB][b] > int'(enabled / 8) + 1)
          fail($sformatf(
               "scrub stalls: bank %0d got %0d requests in %0d cycles at interval 8",
               b,
               pushes[SCRUB][b],
               enabled
               ));
      end
      clear_engine(SCRUB);
    end

    // a full patrol wraps to set 0 way 0
    default_knobs();
    ctl.scrub_interval <= 32'd1;
    ctl.scrub_enable   <= 1'b1;
    settle(SETS_PER_BANK * num_ways + 200);
    stop_scrub("scrub patrol");
    check_scrub_walk(position, "scrub patrol");
    if (accepted_total[SCRUB] < (SETS_PER_BANK * num_ways + 100) * num_banks)
      fail("scrub patrol: patrol did not wrap");
  endtask

  // commands and scrubbing set up during the reset sweep start when it ends
  task automatic test_init_hold();
    bit expected[longint];
    shape_t shape;
    busy_knobs();
    reset_dut(0);
    ctl.lock_start <= ADDR_W'(40'h7_0000);
    ctl.lock_end <= ADDR_W'(40'h7_0000 + 64 * 100);
    ctl.maint_start <= ADDR_W'(40'h9_0000);
    ctl.maint_end <= ADDR_W'(40'h9_0000 + 64 * 100);
    ctl.scrub_interval <= 32'd3;
    ctl.scrub_enable <= 1'b1;
    settle(20);
    lock_command(CMD_PRELOAD, 2);
    lock_command(CMD_RELEASE, 3);
    settle(5);
    maint_command(MOP_CLEAN, SCP_RANGE, 0, 0, 0, 0);
    maint_command(MOP_INVAL, SCP_PARTITION, 1, 0, 0, 0);
    settle(100);
    if (!ctl.lock_busy || !ctl.maint_busy) fail("command written during the sweep not busy");
    if (ctl.scrub_busy) fail("SCRUB_BUSY during the sweep");
    if (total_pushes(LOCK) + total_pushes(MAINT) + total_pushes(SCRUB) != 0)
      fail("requests before init_done");
    init_done <= 1'b1;
    wait_lock_events(1, 50_000, "init hold");
    wait_maint_events(1, 50_000, "init hold");
    stop_scrub("init hold");
    settle(10);
    if (lock_events != 1 || maint_events != 1) fail("commands during the sweep completed twice");
    expect_lines(expected, 40'h7_0000 >> 6, (40'h7_0000 + 64 * 100) >> 6);
    shape = '{op: OP_PRELOAD, scope: SCOPE_LINE, part: 2, check_part: 1, check_way: 0};
    check_stream(LOCK, expected, shape, 1, "init hold preload");
    expected.delete();
    expect_lines(expected, 40'h9_0000 >> 6, (40'h9_0000 + 64 * 100) >> 6);
    shape = '{op: OP_CLEAN, scope: SCOPE_LINE, part: 0, check_part: 0, check_way: 0};
    check_stream(MAINT, expected, shape, 1, "init hold range");
    if (accepted_total[SCRUB] == 0) fail("init hold: scrubbing did not start");
  endtask

  // all three engines at once on every bank
  task automatic test_concurrent();
    bit expected[longint];
    shape_t shape;
    int position[MAX_BANKS];
    int part;
    busy_knobs();
    foreach (position[b]) position[b] = 0;
    reset_dut(20);
    part = 5 % num_partitions;
    weight[NUM_PORTS] <= WEIGHT_W'(2);
    ctl.lock_start <= ADDR_W'(40'hA_0000);
    ctl.lock_end <= ADDR_W'(40'hA_0000 + 64 * 900);
    ctl.maint_start <= ADDR_W'(40'hB_0000);
    ctl.maint_end <= ADDR_W'(40'hB_0000 + 64 * 700);
    ctl.scrub_interval <= 32'd2;
    ctl.scrub_enable <= 1'b1;
    @(posedge clk);
    lock_command(CMD_PRELOAD, part);
    maint_command(MOP_CLEAN_INVAL, SCP_RANGE, 0, 0, 0, 0);
    wait_lock_events(1, 200_000, "concurrent");
    settle(2);
    expect_lines(expected, 40'hA_0000 >> 6, (40'hA_0000 + 64 * 900) >> 6);
    shape = '{
        op: OP_PRELOAD,
        scope: SCOPE_LINE,
        part: PART_W'(part),
        check_part: 1,
        check_way: 0
    };
    check_stream(LOCK, expected, shape, 1, "concurrent preload");
    clear_engine(LOCK);
    lock_command(CMD_RELEASE, part);
    wait_lock_events(2, 200_000, "concurrent release");
    wait_maint_events(1, 200_000, "concurrent");
    stop_scrub("concurrent");
    settle(5);
    weight[NUM_PORTS] <= WEIGHT_W'(1);
    expected.delete();
    expect_sets(expected);
    shape.op = OP_RELEASE;
    check_stream(LOCK, expected, shape, 1, "concurrent release");
    expected.delete();
    expect_lines(expected, 40'hB_0000 >> 6, (40'hB_0000 + 64 * 700) >> 6);
    shape = '{op: OP_CLEAN_INVAL, scope: SCOPE_LINE, part: '0, check_part: 0, check_way: 0};
    check_stream(MAINT, expected, shape, 1, "concurrent range");
    check_scrub_walk(position, "concurrent scrub");
  endtask

  // a reset in the middle of every engine's work leaves nothing behind
  task automatic test_reset();
    busy_knobs();
    for (int round = 0; round < 4; round++) begin
      reset_dut(20);
      ctl.lock_start <= ADDR_W'(40'hC_0000);
      ctl.lock_end <= ADDR_W'(40'hC_0000 + 64 * 2000);
      ctl.maint_start <= ADDR_W'(40'hD_0000);
      ctl.maint_end <= ADDR_W'(40'hD_0000 + 64 * 2000);
      ctl.scrub_interval <= 32'd1;
      ctl.scrub_enable <= 1'b1;
      @(posedge clk);
      lock_command(round % 2 == 0 ? CMD_PRELOAD : CMD_RELEASE, 1);
      maint_command(MOP_CLEAN, round % 2 == 0 ? SCP_RANGE : SCP_PARTITION, 1, 0, 0, 0);
      settle(rnd(5, 200));
    end
    reset_dut(20);
    if (ctl.lock_busy || ctl.maint_busy || ctl.scrub_busy || ctl.lock_done || ctl.maint_done ||
        ctl.lock_fail_count != '0)
      fail("status not cleared by reset");
    run_preload(1, 40'hE_0000, 40'hE_0000 + 64 * 100, "preload after reset");
    run_maint(MOP_CLEAN_INVAL, SCP_RANGE, 0, 0, 0, 0, 40'hE_0000, 40'hE_0000 + 64 * 100,
              "range after reset");
  endtask

  // one request per cycle through each bank's queue, and an equal share for three engines
  task automatic test_throughput();
    longint unsigned start_cycle;
    int lines;
    int window[NUM_ENGINES];
    default_knobs();
    lines = 256 * num_banks;
    ctl.lock_start <= ADDR_W'(40'h10_0000);
    ctl.lock_end   <= ADDR_W'(40'h10_0000 + 64 * (lines - 1));
    @(posedge clk);
    clear_engine(LOCK);
    start_cycle = cycle;
    lock_command(CMD_PRELOAD, 0);
    wait_lock_events(lock_events + 1, 10_000, "throughput");
    if (lock_event_cycle - start_cycle > 256 + 12)
      fail($sformatf(
           "throughput: %0d lines per bank took %0d cycles", 256, lock_event_cycle - start_cycle));
    $display("throughput: %0d lines per bank in %0d cycles", 256, lock_event_cycle - start_cycle);

    // three engines pushing into every bank at once
    ctl.lock_end <= ADDR_W'(40'h10_0000 + 64 * 4000 * num_banks);
    ctl.maint_start <= ADDR_W'(40'h10_0000);
    ctl.maint_end <= ADDR_W'(40'h10_0000 + 64 * 4000 * num_banks);
    ctl.scrub_interval <= 32'd1;
    @(posedge clk);
    clear_records();
    lock_command(CMD_PRELOAD, 0);
    // a partition command outlasts the window only when the bank has enough (set, way) pairs
    if (SETS_PER_BANK * num_ways >= 1024) maint_command(MOP_INVAL, SCP_PARTITION, 0, 0, 0, 0);
    else maint_command(MOP_INVAL, SCP_RANGE, 0, 0, 0, 0);
    ctl.scrub_enable <= 1'b1;
    settle(50);
    for (int e = 0; e < NUM_ENGINES; e++) window[e] = pushes[e][0];
    settle(300);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      window[e] = pushes[e][0] - window[e];
      if (window[e] < 98 || window[e] > 102)
        fail($sformatf("share: engine %0d had %0d of 300 pushes into bank 0", e, window[e]));
    end
    $display("share of bank 0 over 300 cycles: lock %0d, maintenance %0d, scrub %0d", window[LOCK],
             window[MAINT], window[SCRUB]);
    lock_command(CMD_SUSPEND, 0);
    wait_maint_events(maint_events + 1, 100_000, "share");
    stop_scrub("share");
    settle(5);
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    num_banks = NUM_BANKS;
    num_ways = NUM_WAYS;
    num_partitions = NUM_PARTITIONS;
    for (int s = 0; s <= NUM_PORTS; s++) weight[s] = WEIGHT_W'(1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    rng_seed(longint'(seed));
    $display("test %s seed %0d banks %0d ways %0d partitions %0d depth %0d", test_name, seed,
             NUM_BANKS, NUM_WAYS, NUM_PARTITIONS, DEPTH);
    ctl.lock_cmd_valid = 1'b0;
    ctl.lock_cmd = '0;
    ctl.lock_part = '0;
    ctl.lock_start = '0;
    ctl.lock_end = '0;
    ctl.maint_cmd_valid = 1'b0;
    ctl.maint_op = '0;
    ctl.maint_scope = '0;
    ctl.maint_part = '0;
    ctl.maint_bank = '0;
    ctl.maint_set = '0;
    ctl.maint_way = '0;
    ctl.maint_start = '0;
    ctl.maint_end = '0;
    ctl.scrub_enable = 1'b0;
    ctl.scrub_interval = '0;
    default_knobs();

    reset_dut(30);

    if (test_name == "preload" || test_name == "all") test_preload();
    if (test_name == "release" || test_name == "all") test_release();
    if (test_name == "lock_suspend" || test_name == "all") test_lock_suspend();
    if (test_name == "lock_ignore" || test_name == "all") test_lock_ignore();
    if (test_name == "maint_range" || test_name == "all") test_maint_range();
    if (test_name == "maint_set_way" || test_name == "all") test_maint_set_way();
    if (test_name == "maint_partition" || test_name == "all") test_maint_partition();
    if (test_name == "maint_ignore" || test_name == "all") test_maint_ignore();
    if (test_name == "maint_clean_wait" || test_name == "all") test_maint_clean_wait();
    if (test_name == "scrub" || test_name == "all") test_scrub();
    if (test_name == "throughput" || test_name == "all") test_throughput();
    if (test_name == "init_hold" || test_name == "all") test_init_hold();
    if (test_name == "concurrent" || test_name == "all") test_concurrent();
    if (test_name == "reset" || test_name == "all") test_reset();

    if (finals[LOCK] + finals[MAINT] + finals[SCRUB] + lock_events + maint_events == 0)
      fail("no engine request completed");
    if (errors == 0) begin
      $display("PASS %s: %0d lock, %0d maintenance completions, %0d cycles", test_name,
               lock_events, maint_events, cycle);
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
