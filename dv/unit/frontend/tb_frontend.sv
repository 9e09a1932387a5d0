module tb_frontend
  import sbk_pkg::*;
  import tb_frontend_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int NUM_BANKS      = 4,
    parameter int NUM_PARTITIONS = 12
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;

  always #5 clk = !clk;
  always @(negedge clk) cycle++;

  // cycle watchdog
  always @(negedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle watchdog after %0d cycles", CYCLE_LIMIT);
  end

  // design under test and its surroundings
  sbk_axi_if #(
      .ID_W  (S_ID_W),
      .USER_W(USER_W)
  ) axi[NUM_PORTS] ();
  sbk_cfg_if cfg ();
  sbk_bank_req_if bank_req[NUM_BANKS] ();
  sbk_bank_stat_if stat[NUM_BANKS] ();
  sbk_queue_if engine_q[NUM_BANKS] ();
  sbk_queue_if fill_q[NUM_BANKS] ();
  sbk_queue_if correct_q[NUM_BANKS] ();
  sbk_queue_if pf_q[NUM_BANKS] ();
  sbk_wbuf_if wbuf[NUM_BANKS] ();
  sbk_xmon_if xmon[NUM_BANKS] ();
  sbk_rsp_if bank_rsp[NUM_BANKS] ();
  sbk_rsp_if eb_rsp ();
  sbk_evt_if evt ();
  sbk_pf_train_t [NUM_PORTS-1:0] train;

  // directory slices' sweeps
  // Resets alternate between one slice behind the banks' sweep of 20 cycles and every slice
  // ahead of it, so that both halves of the front end's AND decide when init_done rises.
  logic [NUM_BANKS-1:0] directory_init;
  logic [NUM_BANKS-1:0] directory_init_drv = '0;
  int                   directory_sweep [NUM_BANKS];
  int                   directory_count;
  int                   resets;

  always @(posedge clk) begin
    if (!rst_n) begin
      directory_count = 0;
      directory_init  = '0;
    end else begin
      directory_count++;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (directory_count >= directory_sweep[b]) directory_init[b] = 1'b1;
      end
    end
    directory_init_drv <= directory_init;
  end

  task automatic pick_directory_sweeps();
    int late;
    late = rnd(0, NUM_BANKS - 1);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (resets % 2 == 1) directory_sweep[b] = rnd(1, 19);
      else if (b == late) directory_sweep[b] = rnd(25, 40);
      else directory_sweep[b] = rnd(1, 40);
    end
    resets++;
  endtask

  // init_done of the bench, the AND of every bank's and slice's flag
  logic [NUM_BANKS-1:0] bank_init;
  logic                 dut_init_done;
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_init
    assign bank_init[b] = stat[b].init_done;
  end
  assign init_done = &{bank_init, directory_init_drv};

  logic [NUM_PORTS:0][WEIGHT_W-1:0] weight_q;
  assign cfg.weight = weight_q;
  assign cfg.mask   = '0;
  assign cfg.quota  = '0;

  sbk_frontend #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .axi                (axi),
      .cfg                (cfg),
      .bank_req           (bank_req),
      .stat               (stat),
      .engine_q           (engine_q),
      .fill_q             (fill_q),
      .correct_q          (correct_q),
      .pf_q               (pf_q),
      .wbuf               (wbuf),
      .xmon               (xmon),
      .bank_rsp           (bank_rsp),
      .eb_rsp             (eb_rsp),
      .evt                (evt),
      .train              (train),
      .directory_init_done(directory_init_drv),
      .init_done          (dut_init_done)
  );

  // no prefetch is offered here
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_no_prefetch
    assign pf_q[b].valid = 1'b0;
    assign pf_q[b].req   = '0;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tb_bank_model #(
        .BANK_INDEX(b)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (bank_req[b]),
        .stat     (stat[b]),
        .engine_q (engine_q[b]),
        .fill_q   (fill_q[b]),
        .correct_q(correct_q[b]),
        .wbuf     (wbuf[b]),
        .xmon     (xmon[b]),
        .rsp      (bank_rsp[b])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_master
    tb_axi_master #(
        .PORT(p)
    ) u_master (
        .clk  (clk),
        .rst_n(rst_n),
        .axi  (axi[p])
    );
  end

  // eviction buffer write completions
  bit eb_valid;
  sbk_rsp_t eb_out;
  bit eb_valid_drv;
  sbk_rsp_t eb_out_drv;
  assign eb_rsp.valid = eb_valid_drv;
  assign eb_rsp.rsp   = eb_out_drv;

  always @(posedge clk) begin
    if (!rst_n) begin
      eb_valid = 0;
      eb_pool.delete();
      eb_ready_cycle.delete();
    end else begin
      if (eb_valid && eb_rsp.ready) eb_valid = 0;
      if (!eb_valid && eb_pool.size() > 0 && eb_ready_cycle[0] <= cycle) begin
        eb_out = eb_pool.pop_front();
        void'(eb_ready_cycle.pop_front());
        eb_valid = 1;
      end
    end
    eb_valid_drv <= eb_valid;
    eb_out_drv   <= eb_out;
  end

  // no port takes a transfer in reset or before the sweep ends
  logic [NUM_PORTS-1:0] any_ready;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
    assign any_ready[p] = axi[p].arready || axi[p].awready || axi[p].wready;
  end
  always @(posedge clk) begin
    if ((!rst_n || !init_done) && any_ready != '0)
      fail("a ready output is high in reset or before init_done");
  end

  // the front end's init_done against the bench's, in every cycle
  int init_wait_directory;
  int init_wait_bank;
  always @(posedge clk) begin
    if (dut_init_done !== init_done)
      fail($sformatf("init_done %b, expected %b (banks %b, slices %b)", dut_init_done, init_done,
                     bank_init, directory_init_drv));
    if (rst_n && &bank_init && !(&directory_init_drv)) init_wait_directory++;
    if (rst_n && !(&bank_init) && &directory_init_drv) init_wait_bank++;
  end

  // partition error events
  always @(posedge clk) begin
    if (rst_n && evt.err.valid) begin
      int found;
      found = -1;
      if (evt.err.etype != ERR_PARTITION) fail("front end error event of the wrong type");
      foreach (partition_lines[k])
      if (found < 0 && partition_lines[k] == longint'(evt.err.line)) found = k;
      if (found < 0)
        fail($sformatf("partition error event for line %h not expected", evt.err.line));
      else partition_lines.delete(found);
      partition_events++;
    end
  end

  // test helpers
  function automatic tb_burst new_burst(input int port, input bit write,
                                        input longint unsigned addr, input int len, input int size,
                                        input int kind, input int id);
    tb_burst b;
    b = new();
    b.port = port;
    b.write = write;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.kind = kind;
    b.id = id;
    b.lock = 0;
    b.user = rnd(0, num_partitions - 1);
    return b;
  endfunction

  // a legal random burst inside a region of the given number of 4 KiB pages
  function automatic tb_burst random_burst(input int port, input bit write,
                                           input longint unsigned base, input int pages);
    tb_burst b;
    int kind;
    int size;
    int len;
    longint unsigned step;
    longint unsigned page;
    longint unsigned offset;
    int pick;
    pick = rnd(0, 99);
    kind = (pick < 15) ? TB_FIXED : (pick < 75) ? TB_INCR : TB_WRAP;
    size = rnd(0, 4);
    step = longint'(1) << size;
    page = base + longint'(rnd(0, pages - 1)) * 4096;
    if (kind == TB_WRAP) begin
      len = (1 << rnd(1, 4)) - 1;
      offset = longint'(rnd(0, 4095)) & ~(step - 1);
    end else if (kind == TB_FIXED) begin
      len = rnd(0, 15);
      offset = longint'(rnd(0, 4095)) & ~(step - 1);
      if (chance(30)) offset = offset | longint'(rnd(0, int'(step) - 1));
    end else begin
      pick = rnd(0, 99);
      len  = (pick < 50) ? rnd(0, 7) : (pick < 85) ? rnd(8, 31) : rnd(32, 255);
      if ((longint'(len) + 1) * step > 4096) len = int'(4096 / step) - 1;
      offset = longint'(rnd(0, int'(4096 - (longint'(len) + 1) * step))) & ~(step - 1);
      if (chance(30)) offset = offset | longint'(rnd(0, int'(step) - 1));
    end
    b = new_burst(port, write, page + offset, len, size, kind, rnd(0, TB_IDS - 1));
    if (write) b.fill_write_data(80);
    return b;
  endfunction

  task automatic queue_read(input tb_burst b);
    ar_todo[b.port].push_back(b);
  endtask

  task automatic queue_write(input tb_burst b);
    if (b.write_resp() != TB_SLVERR) b.record_write();
    aw_todo[b.port].push_back(b);
    w_todo[b.port].push_back(b);
  endtask

  task automatic wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    while (outstanding() > 0 || eb_pool.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "FAIL %s: watchdog after %0d cycles, %0d bursts outstanding", what, limit,
               outstanding());
      end
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    pick_directory_sweeps();
    repeat (cycles) @(posedge clk);
    clear_traffic();
    partition_lines.delete();
    mem.delete();
    written.delete();
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
    @(posedge clk);
  endtask

  // every written byte reached the bank model
  task automatic check_memory(input string what);
    int mismatches;
    mismatches = 0;
    foreach (written[addr]) begin
      if (mem_byte(addr) != written[addr]) begin
        mismatches++;
        if (mismatches <= 5)
          fail($sformatf(
               "%s: byte %h holds %h, expected %h", what, addr, mem_byte(addr), written[addr]));
      end
    end
    $display("%s: %0d written bytes compared, %0d mismatches", what, written.size(), mismatches);
  endtask

  localparam longint unsigned READ_BASE = 40'h10_0000_0000;
  localparam longint unsigned WRITE_BASE = 40'h20_0000_0000;
  localparam longint unsigned ERROR_BASE = 40'h30_0000_0000;

  function automatic longint unsigned write_base(input int port);
    return WRITE_BASE + longint'(port) * 40'h10_0000;
  endfunction

  // random traffic on every port
  task automatic random_traffic(input int bursts, input int read_pct, input int error_pct,
                                input int part_err_pct);
    for (int k = 0; k < bursts; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_burst b;
        bit write;
        longint unsigned base;
        write = !chance(read_pct);
        base  = write ? write_base(p) : READ_BASE;
        if (chance(error_pct)) base = ERROR_BASE + longint'(p) * 40'h10_0000;
        b = random_burst(p, write, base, write ? 16 : 64);
        if (num_partitions < 16 && chance(part_err_pct)) b.user = rnd(num_partitions, 15);
        if (write) queue_write(b);
        else queue_read(b);
      end
    end
  endtask

  // read back what was written, through the read path
  task automatic read_back(input int bursts);
    for (int k = 0; k < bursts; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_read(random_burst(p, 0, write_base(p), 16));
      end
    end
  endtask

  // every test starts from the same knobs
  task automatic default_knobs();
    bank_ready_pct = 100;
    reject_pct = 0;
    min_latency = 2;
    max_latency = 2;
    rready_pct = 100;
    bready_pct = 100;
    valid_gap_pct = 0;
    block_max = 12;
    in_order_rsp = 1;
    internal_traffic = 0;
    engine_busy = 0;
    for (int s = 0; s <= NUM_PORTS; s++) weight_q[s] = WEIGHT_W'(1);
  endtask

  // tests
  task automatic test_latency();
    default_knobs();
    min_latency = 2;
    max_latency = 2;
    for (int p = 0; p < NUM_PORTS; p++) begin
      queue_read(new_burst(p, 0, READ_BASE + longint'(p) * 64, 3, 4, TB_INCR, p));
      wait_idle(200, "latency");
      $display("latency: port %0d first R beat %0d cycles after the AR handshake", p, last_latency);
      if (last_latency != 8)
        fail($sformatf("hit latency %0d cycles on port %0d, budget 8", last_latency, p));
    end
  endtask

  task automatic test_reads();
    default_knobs();
    min_latency = 2;
    max_latency = 30;
    in_order_rsp = 0;
    bank_ready_pct = 80;
    rready_pct = 70;
    valid_gap_pct = 20;
    random_traffic(120, 100, 10, 5);
    wait_idle(200000, "reads");
  endtask

  task automatic test_writes();
    default_knobs();
    min_latency = 2;
    max_latency = 40;
    in_order_rsp = 0;
    bank_ready_pct = 80;
    bready_pct = 70;
    valid_gap_pct = 20;
    random_traffic(120, 0, 10, 5);
    wait_idle(200000, "writes");
    check_memory("writes");
    rready_pct = 80;
    read_back(60);
    wait_idle(200000, "read back");
  endtask

  task automatic test_mixed();
    default_knobs();
    min_latency = 2;
    max_latency = 40;
    in_order_rsp = 0;
    bank_ready_pct = 85;
    rready_pct = 80;
    bready_pct = 80;
    valid_gap_pct = 10;
    reject_pct = 10;
    internal_traffic = 1;
    random_traffic(150, 50, 8, 5);
    wait_idle(300000, "mixed");
    check_memory("mixed");
    read_back(40);
    wait_idle(200000, "mixed read back");
  endtask

  task automatic test_rejects();
    default_knobs();
    min_latency = 2;
    max_latency = 20;
    in_order_rsp = 0;
    reject_pct = 35;
    block_max = 25;
    internal_traffic = 1;
    random_traffic(80, 50, 0, 0);
    wait_idle(300000, "rejects");
    check_memory("rejects");
  endtask

  // Most bursts carry a partition error, so every port holds an AR and an AW event at once while
  // the round robin serves other ports. The bound handshake checker sees the offered line change.
  task automatic test_part_errors();
    default_knobs();
    min_latency  = 2;
    max_latency  = 10;
    in_order_rsp = 0;
    rready_pct   = 70;
    bready_pct   = 70;
    random_traffic(120, 50, 0, 70);
    wait_idle(300000, "part_errors");
    check_memory("part_errors");
    if (partition_events == 0) fail("part_errors: no partition error event");
  endtask

  // R held off on one port: the return buffer fills and no bank sees a 25th read
  task automatic test_rrb_full();
    int start_count;
    default_knobs();
    min_latency = 2;
    max_latency = 6;
    rready_pct  = 0;
    start_count = reads_accepted[0];
    for (int k = 0; k < 40; k++)
      queue_read(new_burst(0, 0, READ_BASE + longint'(k) * 64, 3, 4, TB_INCR, k % 16));
    repeat (400) @(posedge clk);
    begin
      int accepted;
      accepted = reads_accepted[0] - start_count;
      $display("rrb_full: %0d line reads reached the banks with R held off", accepted);
      if (accepted != RRB_LINES)
        fail($sformatf("%0d reads accepted with R held off, expected %0d", accepted, RRB_LINES));
    end
    rready_pct = 100;
    wait_idle(20000, "rrb_full");
  endtask

  // a burst that the return buffer cannot hold whole, behind slow lines of another ID
  task automatic test_rrb_short();
    default_knobs();
    for (int round = 0; round < 4; round++) begin
      min_latency = 40;
      max_latency = 60;
      for (int k = 0; k < 22; k++) begin
        queue_read(new_burst(0, 0, READ_BASE + longint'(k) * 64, 3, 4, TB_INCR, 1));
      end
      begin
        tb_burst b;
        b = new_burst(0, 0, READ_BASE + 40'h2000 + longint'(round) * 16, 15, 4, TB_FIXED, 2);
        if (num_partitions < 16 && round[0]) b.user = 15;
        queue_read(b);
        b = new_burst(0, 0, READ_BASE + 40'h3000 + longint'(round) * 8, 255, 0, TB_INCR, 3);
        queue_read(b);
      end
      wait_idle(20000, "rrb_short");
    end
  endtask

  // A wrapping read that returns to its first line arrives first while every other slot holds a
  // slow line of another ID: the generator must not lock onto it before all its lines have slots.
  task automatic test_rrb_wrap();
    default_knobs();
    in_order_rsp = 0;
    for (int round = 0; round < 6; round++) begin
      int slow;
      slow = (round < 3) ? 23 : 22;
      for (int k = 0; k < slow; k++) begin
        queue_read(new_burst(0, 0, READ_BASE + 40'h2_0000_0000 + longint'(k) * 64, 3, 4, TB_INCR, 1
                   ));
      end
      queue_read(new_burst(
                 0, 0, READ_BASE + 40'h4000 + longint'(round) * 256 + 40'h30, 7, 4, TB_WRAP, 2));
      queue_read(new_burst(
                 0, 0, READ_BASE + 40'h5000 + longint'(round) * 256 + 40'h48, 15, 4, TB_WRAP, 3));
      wait_idle(3000, "rrb_wrap");
    end
  endtask

  // exclusive accesses, one at a time so that the order at D is the issue order
  tb_monitor monitor;

  task automatic exclusive_read(input int port, input int id, input longint unsigned addr,
                                input int len, input int size, input int kind);
    tb_burst b;
    b = new_burst(port, 0, addr, len, size, kind, id);
    b.lock = 1;
    if (b.exclusive()) monitor.set(port, id, addr >> 6);
    queue_read(b);
    wait_idle(2000, "exclusive read");
  endtask

  task automatic exclusive_write(input int port, input int id, input longint unsigned addr,
                                 input int len, input int size, input int kind, input bit lock,
                                 input int expect_resp, input int strobe_pct = 100);
    tb_burst b;
    bit performed;
    longint unsigned list[$];
    b = new_burst(port, 1, addr, len, size, kind, id);
    b.lock = lock;
    b.fill_write_data(strobe_pct);
    b.lines(list);
    performed = 1;
    foreach (list[k]) performed = monitor.write(port, id, list[k], b.exclusive()) && performed;
    b.forced_resp = b.exclusive() ? (performed ? TB_EXOKAY : TB_OKAY) : TB_OKAY;
    if (b.forced_resp != expect_resp)
      fail($sformatf(
           "exclusive test expects %0d, monitor model says %0d", expect_resp, b.forced_resp));
    if (performed) b.record_write();
    aw_todo[port].push_back(b);
    w_todo[port].push_back(b);
    wait_idle(2000, "exclusive write");
  endtask

  task automatic test_exclusive();
    longint unsigned line_a;
    longint unsigned base;
    default_knobs();
    monitor = new();
    monitor.reset();
    base   = 40'h28_0000_0000;
    line_a = base;

    // reservation then write
    exclusive_read(0, 1, line_a, 3, 4, TB_INCR);
    exclusive_write(0, 1, line_a, 3, 4, TB_INCR, 1, TB_EXOKAY);

    // another master's write clears it
    exclusive_read(0, 1, line_a + 16, 0, 4, TB_INCR);
    exclusive_write(1, 2, line_a + 32, 0, 2, TB_INCR, 0, TB_OKAY);
    exclusive_write(0, 1, line_a, 1, 3, TB_INCR, 1, TB_OKAY);

    // no reservation
    exclusive_write(2, 3, base + 40'h1000, 0, 4, TB_INCR, 1, TB_OKAY);

    // traffic to the same set, which evicts the line in a cache, leaves the reservation
    exclusive_read(3, 4, base + 40'h2000, 3, 4, TB_INCR);
    for (int k = 1; k <= 24; k++)
      queue_read(new_burst(1, 0, base + 40'h2000 + longint'(k) * 40'h2_0000, 3, 4, TB_INCR, k % 16
                 ));
    for (int k = 1; k <= 24; k++) begin
      tb_burst w;
      w = new_burst(2, 1, base + 40'h1_2000 + longint'(k) * 40'h2_0000, 3, 4, TB_INCR, k % 16);
      w.fill_write_data(100);
      w.record_write();
      aw_todo[2].push_back(w);
      w_todo[2].push_back(w);
    end
    wait_idle(20000, "same-set traffic");
    exclusive_write(3, 4, base + 40'h2000, 3, 4, TB_INCR, 1, TB_EXOKAY);

    // wider than a line, or crossing one: a normal access with OKAY
    exclusive_read(0, 5, base + 40'h3000, 7, 4, TB_INCR);
    exclusive_read(0, 6, base + 40'h3130, 1, 4, TB_INCR);
    exclusive_read(0, 7, base + 40'h3200, 15, 4, TB_WRAP);
    exclusive_write(0, 5, base + 40'h3000, 7, 4, TB_INCR, 1, TB_OKAY);

    // a pair holds one reservation, the newest
    exclusive_read(1, 5, base + 40'h4000, 0, 4, TB_INCR);
    exclusive_read(1, 5, base + 40'h4040, 0, 4, TB_INCR);
    exclusive_write(1, 5, base + 40'h4000, 0, 4, TB_INCR, 1, TB_OKAY);
    exclusive_write(1, 5, base + 40'h4040, 0, 4, TB_INCR, 1, TB_EXOKAY);

    // a pair's own normal write keeps its reservation
    exclusive_read(4, 7, base + 40'h5000, 1, 3, TB_WRAP);
    exclusive_write(4, 7, base + 40'h5008, 0, 3, TB_INCR, 0, TB_OKAY);
    exclusive_write(4, 7, base + 40'h5000, 1, 3, TB_WRAP, 1, TB_EXOKAY);

    // fixed bursts within one line
    exclusive_read(2, 9, base + 40'h6010, 2, 2, TB_FIXED);
    exclusive_write(2, 9, base + 40'h6010, 0, 2, TB_FIXED, 1, TB_EXOKAY);

    // seventeen pairs: the least recently reserved one loses its reservation
    for (int k = 0; k < 17; k++)
      exclusive_read(k % NUM_PORTS, 8 + k / NUM_PORTS, base + 40'h8000 + longint'(k) * 64, 0, 4,
                     TB_INCR);
    for (int k = 0; k < 17; k++)
      exclusive_write(k % NUM_PORTS, 8 + k / NUM_PORTS, base + 40'h8000 + longint'(k) * 64, 0, 4,
                      TB_INCR, 1, (k == 0) ? TB_OKAY : TB_EXOKAY);

    check_memory("exclusive");
    read_back_region(base, 40'h9000);
  endtask

  task automatic read_back_region(input longint unsigned base, input longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 256) begin
      queue_read(new_burst(int'((offset >> 8) % NUM_PORTS), 0, base + offset, 15, 4, TB_INCR, 3));
    end
    wait_idle(50000, "read back region");
  endtask

  // Writes with every strobe clear, over lines written before. Each line request must reach a
  // bank as a write and be answered, exclusive writes must pass and end other reservations, and
  // no byte may change.
  localparam longint unsigned ZERO_BASE = 40'h2c_0000_0000;
  localparam int ZERO_PAGES = 8;

  task automatic test_zero_strobes();
    longint unsigned list[$];
    int lines_before;
    int zero_before;
    int writes_before;
    int expected_lines;
    int bursts;
    default_knobs();
    min_latency = 2;
    max_latency = 20;
    in_order_rsp = 0;
    bank_ready_pct = 80;
    bready_pct = 70;
    valid_gap_pct = 20;
    monitor = new();
    monitor.reset();

    // known bytes in every line of the region, bypass lines included
    for (longint unsigned offset = 0; offset < ZERO_PAGES * 4096; offset += 256) begin
      tb_burst b;
      b = new_burst(
          int'((offset >> 8) % NUM_PORTS),
          1,
          ZERO_BASE + offset,
          15,
          4,
          TB_INCR,
          int'((offset >> 8) % TB_IDS)
      );
      b.fill_write_data(100);
      queue_write(b);
    end
    wait_idle(50000, "zero strobes setup");

    // random bursts of every kind and size, no strobe set
    lines_before = write_lines;
    zero_before = zero_strobe_lines;
    writes_before = writes_done;
    expected_lines = 0;
    bursts = 0;
    for (int k = 0; k < 60; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        tb_burst b;
        b = random_burst(p, 1, ZERO_BASE, ZERO_PAGES);
        b.fill_write_data(0);
        b.lines(list);
        expected_lines += list.size();
        bursts++;
        queue_write(b);
      end
    end
    wait_idle(200000, "zero strobes");
    if (writes_done - writes_before != bursts)
      fail($sformatf("zero strobes: %0d of %0d bursts answered", writes_done - writes_before, bursts
           ));
    if (write_lines - lines_before != expected_lines)
      fail($sformatf(
           "zero strobes: %0d write line requests reached the banks, expected %0d",
           write_lines - lines_before,
           expected_lines
           ));
    if (zero_strobe_lines - zero_before != expected_lines)
      fail($sformatf(
           "zero strobes: %0d line requests without strobes, expected %0d",
           zero_strobe_lines - zero_before,
           expected_lines
           ));
    $display("zero strobes: %0d bursts, %0d line requests", bursts, expected_lines);

    // exclusive pair with no strobe set, and a plain zero-strobe write that ends a reservation
    exclusive_read(0, 1, ZERO_BASE + 40'h2000, 3, 4, TB_INCR);
    exclusive_write(0, 1, ZERO_BASE + 40'h2000, 3, 4, TB_INCR, 1, TB_EXOKAY, 0);
    exclusive_read(0, 2, ZERO_BASE + 40'h2040, 3, 4, TB_INCR);
    exclusive_write(1, 3, ZERO_BASE + 40'h2050, 0, 2, TB_INCR, 0, TB_OKAY, 0);
    exclusive_write(0, 2, ZERO_BASE + 40'h2040, 3, 4, TB_INCR, 1, TB_OKAY, 100);
    exclusive_read(2, 4, ZERO_BASE + 40'h2080, 0, 4, TB_INCR);
    exclusive_write(3, 5, ZERO_BASE + 40'h2088, 0, 3, TB_FIXED, 0, TB_OKAY, 0);
    exclusive_write(2, 4, ZERO_BASE + 40'h2080, 0, 4, TB_INCR, 1, TB_OKAY, 100);

    // the setup bytes are unchanged, and no other byte of the region was written
    check_memory("zero strobes");
    foreach (mem[addr]) begin
      if (addr >= ZERO_BASE && addr < ZERO_BASE + ZERO_PAGES * 4096 && !written.exists(addr))
        fail($sformatf("zero strobes: byte %h written", addr));
    end
    read_back_region(ZERO_BASE, ZERO_PAGES * 4096);
  endtask

  // shares of one bank under full load from every port and the engine
  task automatic test_wrr();
    longint unsigned start[NUM_SOURCES];
    longint unsigned counts[NUM_SOURCES];
    int weights[NUM_PORTS+1];
    int total_weight;
    longint unsigned total;
    default_knobs();
    weights = '{3, 1, 0, 4, 2, 2};
    for (int s = 0; s <= NUM_PORTS; s++) weight_q[s] = WEIGHT_W'(weights[s]);
    min_latency = 2;
    max_latency = 2;
    engine_busy = 1;
    for (int k = 0; k < 700; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_read(new_burst(
                   p, 0, READ_BASE + longint'(rnd(0, 4095)) * 256, 0, 4, TB_INCR, rnd(0, 15)));
      end
    end
    repeat (300) @(posedge clk);
    foreach (start[s]) start[s] = issued[0][s];
    repeat (2000) @(posedge clk);
    foreach (counts[s]) counts[s] = issued[0][s] - start[s];
    engine_busy = 0;
    total = 0;
    total_weight = 0;
    for (int s = 0; s <= NUM_PORTS; s++) begin
      total += counts[s];
      total_weight += (weights[s] == 0) ? 1 : weights[s];
    end
    for (int s = 0; s <= NUM_PORTS; s++) begin
      real share;
      real target;
      share  = real'(counts[s]) / real'(total);
      target = real'((weights[s] == 0) ? 1 : weights[s]) / real'(total_weight);
      $display("wrr: source %0d weight %0d share %0.3f target %0.3f", s, weights[s], share, target);
      if (share < target - 0.02 || share > target + 0.02)
        fail($sformatf("source %0d share %0.3f, target %0.3f", s, share, target));
    end
    wait_idle(100000, "wrr");
    for (int s = 0; s <= NUM_PORTS; s++) weight_q[s] = WEIGHT_W'(1);
  endtask

  // fixed order ahead of the shared sources
  task automatic test_priority();
    default_knobs();
    internal_traffic = 1;
    reject_pct = 0;
    random_traffic(40, 100, 0, 0);
    wait_idle(100000, "priority");
  endtask

  // five ports, 64-byte reads of resident lines, every R channel ready
  task automatic test_bandwidth();
    longint unsigned start_beats;
    real rate;
    default_knobs();
    min_latency = 2;
    max_latency = 2;
    for (int k = 0; k < 800; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_read(new_burst(
                   p, 0, READ_BASE + longint'(rnd(0, 16383)) * 64, 3, 4, TB_INCR, rnd(0, 15)));
      end
    end
    repeat (200) @(posedge clk);
    start_beats = r_beats;
    repeat (2000) @(posedge clk);
    rate = real'(r_beats - start_beats) / 2000.0;
    $display("bandwidth: %0.3f R beats per cycle over 5 ports at %0d banks (ideal bank model)",
             rate, NUM_BANKS);
    // the target belongs to the default build; other builds report their figure
    if (NUM_BANKS == 4 && rate < 3.2)
      fail($sformatf("read bandwidth %0.3f beats per cycle, target 3.2", rate));
    wait_idle(100000, "bandwidth");
  endtask

  // reset in the middle of traffic, then an access in the first cycle ready may rise
  task automatic test_reset();
    tb_burst first;
    default_knobs();
    min_latency  = 2;
    max_latency  = 30;
    in_order_rsp = 0;
    reject_pct   = 10;
    random_traffic(60, 50, 0, 5);
    repeat (300) @(posedge clk);
    reset_dut(7);
    reject_pct = 0;
    first = new_burst(2, 0, READ_BASE + 40'h440, 3, 4, TB_INCR, 6);
    queue_read(first);
    do @(posedge clk); while (!init_done);
    if (!axi[2].arready || !axi[2].arvalid)
      fail("no AR handshake in the first cycle after init_done");
    wait_idle(2000, "first access");
    if (first.beats_seen != 4) fail("first access after reset did not complete");
    random_traffic(40, 50, 5, 5);
    wait_idle(200000, "after reset");
    check_memory("after reset");
  endtask

  // A port whose replay was accepted is no longer blocked, so a later read of that port does not
  // wait for the wake level of its old reject while another port holds it low.
  task automatic test_unblock();
    reason_e reasons[6];
    reasons = '{RSN_MSHR_FULL, RSN_QUOTA, RSN_TARGETS_FULL, RSN_LINE_BUSY, RSN_EB_FULL, RSN_CORRECT_BUSY};
    default_knobs();
    foreach (reasons[r]) begin
      tb_burst first, other, next;
      longint unsigned base;
      int waited;

      // lines four apart, so all three reach one bank at every bank count
      base = READ_BASE + 40'h8000 + longint'(r) * 40'h1000;
      scripted_rejects.push_back('{0, reasons[r], 10});
      first = new_burst(0, 0, base, 3, 4, TB_INCR, 1);
      first.user = 0;
      queue_read(first);
      wait_idle(500, "unblock replay");

      scripted_rejects.push_back('{1, reasons[r], 400});
      other = new_burst(1, 0, base + 40'h100, 3, 4, TB_INCR, 1);
      other.user = 0;
      queue_read(other);
      waited = 0;
      while (scripted_rejects.size() != 0 && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (scripted_rejects.size() != 0) fail("unblock: port 1 never reached D");

      next = new_burst(0, 0, base + 40'h200, 3, 4, TB_INCR, 2);
      next.user = 0;
      queue_read(next);
      waited = 0;
      while (next.beats_seen != 4 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (next.beats_seen != 4 || next.first_beat_cycle - next.handshake_cycle != 8) begin
        fail($sformatf("unblock: port 0 read after a %s reject took %0d cycles, hit latency 8",
                       reasons[r].name(), waited));
      end
      wait_idle(2000, "unblock");
    end
    scripted_rejects.delete();
  endtask

  // A one-beat burst sent straight from the bank response leaves the generator idle while the
  // next burst of its ID already waits in the return buffer, so that burst starts from a buffer read.
  task automatic test_rrb_successor();
    default_knobs();
    in_order_rsp = 0;
    for (int round = 0; round < 8; round++) begin
      tb_burst first, second;
      first = new_burst(0, 0, READ_BASE + 40'h2_0001_0000 + longint'(round) * 64, 0, 4, TB_INCR, 4);
      second = new_burst(0, 0, READ_BASE + 40'h1_0000 + longint'(round) * 256, 3, 4, TB_INCR, 4);
      queue_read(first);
      queue_read(second);
      wait_idle(2000, "rrb_successor");
      if (second.beats_seen != 4) fail("rrb_successor: second burst incomplete");
    end
  endtask

  string test_name;
  int unsigned seed;

  initial begin
    num_banks = NUM_BANKS;
    num_partitions = NUM_PARTITIONS;
    for (int s = 0; s <= NUM_PORTS; s++) weight_q[s] = WEIGHT_W'(1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    rng_seed(longint'(seed));
    $display("test %s seed %0d banks %0d partitions %0d", test_name, seed, NUM_BANKS,
             NUM_PARTITIONS);

    // two resets, so that a slice decides init_done in the first and the banks in the second
    reset_dut(5);
    wait_init();
    reset_dut(5);
    wait_init();

    if (test_name == "latency" || test_name == "all") test_latency();
    if (test_name == "reads" || test_name == "all") test_reads();
    if (test_name == "writes" || test_name == "all") test_writes();
    if (test_name == "mixed" || test_name == "all") test_mixed();
    if (test_name == "rejects" || test_name == "all") test_rejects();
    if (test_name == "part_errors" || test_name == "all") test_part_errors();
    if (test_name == "rrb_full" || test_name == "all") test_rrb_full();
    if (test_name == "rrb_short" || test_name == "all") test_rrb_short();
    if (test_name == "rrb_wrap" || test_name == "all") test_rrb_wrap();
    if (test_name == "exclusive" || test_name == "all") test_exclusive();
    if (test_name == "wrr" || test_name == "all") test_wrr();
    if (test_name == "priority" || test_name == "all") test_priority();
    if (test_name == "bandwidth" || test_name == "all") test_bandwidth();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "unblock" || test_name == "all") test_unblock();
    if (test_name == "rrb_successor" || test_name == "all") test_rrb_successor();
    if (test_name == "zero_strobes" || test_name == "all") test_zero_strobes();

    if (partition_lines.size() != 0)
      fail($sformatf("%0d partition errors without an event", partition_lines.size()));
    if (init_wait_directory == 0) fail("init_done never waited for a directory slice");
    if (init_wait_bank == 0) fail("init_done never waited for a bank");
    if (reads_done + writes_done == 0) fail("no traffic completed");
    if (errors == 0) begin
      $display("PASS %s: %0d read and %0d write bursts checked, %0d partition events, %0d cycles",
               test_name, reads_done, writes_done, partition_events, cycle);
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
