module tb_evict;
  import sbk_pkg::*;

  parameter int unsigned NUM_BANKS = 4;

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned LINES_PER_BANK = 6;
  localparam int unsigned MSHRS = 8;
  localparam int unsigned WATCHDOG = 200000;
  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_W-1:0] data_t;
  typedef logic [LINE_BYTES-1:0] strb_t;
  typedef logic [WORDS_PER_LINE-1:0] words_t;

  // commands
  localparam int CMD_RESERVE = 0;
  localparam int CMD_READ = 1;

  // mshr states
  localparam int M_IDLE = 0;
  localparam int M_FWD = 1;
  localparam int M_BUSY = 2;
  localparam int M_AR = 3;
  localparam int M_R = 4;

  class Entry;
    int id;
    int bank;
    line_t line;
    eb_kind_e kind;
    bit full;
    data_t data;
    strb_t strb;
    words_t poison;
    sbk_target_t targets[MAX_TARGETS];
    logic [MAX_TARGETS-1:0] target_valid;
    int idx;
    bit delivered;
    bit issued;
    bit written;
    bit bdone;
    bit berr;
    bit bpoison;
    int claims;
    int targets_left;
  endclass

  class Mshr;
    int state;
    line_t line;
    data_t expect_data;
    words_t expect_poison;
    bit unchecked;
    int beats;
    Entry source;
    int wait_idx;
    bit saw_err;
  endclass

  typedef struct {
    int op;
    line_t line;
    eb_kind_e kind;
    int delay;
    int targets;
    words_t poison;
    strb_t strb;
  } cmd_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_t line;
  } aw_rec_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    logic [1:0] resp;
    int due;
  } b_rec_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    data_t data;
    logic [3:0] beat_err;
    logic [1:0] err_resp;
    int beat;
    int due;
  } r_rec_t;

  typedef struct {
    err_type_e etype;
    line_t line;
  } err_rec_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = !clk;

  // design under test
  sbk_eb_if eb[NUM_BANKS] ();
  sbk_fill_if fill[NUM_BANKS] ();
  sbk_axi_if #(
      .ID_W  (M_ID_W),
      .USER_W(1)
  ) axi ();
  sbk_rsp_if wdone ();
  sbk_evt_if evt ();
  sbk_wb_if wb ();

  sbk_evict #(
      .NUM_BANKS(NUM_BANKS)
  ) u_evict (
      .clk  (clk),
      .rst_n(rst_n),
      .eb   (eb),
      .wdone     (wdone),
      .wb        (wb),
      .clean_busy()
  );

  sbk_dnm #(
      .NUM_BANKS(NUM_BANKS)
  ) u_dnm (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .fill     (fill),
      .wb       (wb),
      .axi      (axi),
      .evt      (evt)
  );

  // bank side drive and sample, flattened so loops can index them
  logic [NUM_BANKS-1:0] d_alloc;
  sbk_eb_alloc_t d_alloc_rec[NUM_BANKS];
  line_t d_lookup_line[NUM_BANKS];
  logic [NUM_BANKS-1:0] d_claim;
  logic [EB_W-1:0] d_claim_idx[NUM_BANKS];
  logic [MSHR_W-1:0] d_claim_mshr[NUM_BANKS];
  logic [NUM_BANKS-1:0] d_data_valid;
  sbk_eb_data_t d_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] d_ar_valid;
  line_t d_ar_line[NUM_BANKS];
  logic [MSHR_W-1:0] d_ar_mshr[NUM_BANKS];

  logic [NUM_BANKS-1:0] s_grant_valid;
  logic [EB_W-1:0] s_grant_idx[NUM_BANKS];
  logic [NUM_BANKS-1:0] s_grant_ready;
  logic [NUM_BANKS-1:0] s_lookup_hit;
  logic [EB_W-1:0] s_lookup_idx[NUM_BANKS];
  logic [NUM_BANKS-1:0] s_lookup_full;
  logic [NUM_BANKS-1:0] s_fwd_valid;
  logic [MSHR_W-1:0] s_fwd_mshr[NUM_BANKS];
  data_t s_fwd_data[NUM_BANKS];
  words_t s_fwd_poison[NUM_BANKS];
  logic [NUM_BANKS-1:0] s_data_ready;
  logic [EB_ENTRIES-1:0] s_busy[NUM_BANKS];
  logic [NUM_BANKS-1:0] s_ar_ready;
  logic [NUM_BANKS-1:0] s_r_valid;
  logic [MSHR_W-1:0] s_r_mshr[NUM_BANKS];
  logic [AXI_DATA_W-1:0] s_r_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] s_r_last;
  logic [NUM_BANKS-1:0] s_r_err;
  logic [1:0] s_r_poison[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign eb[b].alloc = d_alloc[b];
    // no wait order asks for the buffer here
    assign eb[b].want = 1'b0;
    assign eb[b].done = 1'b0;
    assign eb[b].alloc_rec = d_alloc_rec[b];
    assign eb[b].lookup_line = d_lookup_line[b];
    assign eb[b].claim = d_claim[b];
    assign eb[b].claim_idx = d_claim_idx[b];
    assign eb[b].claim_mshr = d_claim_mshr[b];
    assign eb[b].data_valid = d_data_valid[b];
    assign eb[b].data = d_data[b];
    assign fill[b].ar_valid = d_ar_valid[b];
    assign fill[b].ar_line = d_ar_line[b];
    assign fill[b].ar_mshr = d_ar_mshr[b];

    assign s_grant_valid[b] = eb[b].grant_valid;
    assign s_grant_idx[b] = eb[b].grant_idx;
    assign s_grant_ready[b] = eb[b].grant_ready;
    assign s_lookup_hit[b] = eb[b].lookup_hit;
    assign s_lookup_idx[b] = eb[b].lookup_idx;
    assign s_lookup_full[b] = eb[b].lookup_full;
    assign s_fwd_valid[b] = eb[b].fwd_valid;
    assign s_fwd_mshr[b] = eb[b].fwd_mshr;
    assign s_fwd_data[b] = eb[b].fwd_data;
    assign s_fwd_poison[b] = eb[b].fwd_poison;
    assign s_data_ready[b] = eb[b].data_ready;
    assign s_busy[b] = eb[b].busy;
    assign s_ar_ready[b] = fill[b].ar_ready;
    assign s_r_valid[b] = fill[b].r_valid;
    assign s_r_mshr[b] = fill[b].r_mshr;
    assign s_r_data[b] = fill[b].r_data;
    assign s_r_last[b] = fill[b].r_last;
    assign s_r_err[b] = fill[b].r_err;
    assign s_r_poison[b] = fill[b].r_poison;
  end

  // test knobs
  string test_name;
  int seed;
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  bit random_traffic = 0;
  int p_reserve = 30;
  int p_read = 30;
  int p_partial = 30;
  int p_poison = 0;
  int p_aw_ready = 70;
  int p_w_ready = 70;
  int p_ar_ready = 70;
  int p_wdone_ready = 70;
  int p_fill_err = 0;
  int p_wb_err = 0;
  int b_lat_min = 1;
  int b_lat_max = 20;
  int r_lat_min = 1;
  int r_lat_max = 30;
  int data_delay_max = 4;
  bit hold_b = 0;
  bit hold_aw = 0;
  int force_b_err = 0;
  int line_span = LINES_PER_BANK;

  // model state
  int next_id = 0;
  Entry by_idx[EB_ENTRIES];
  Entry line_list[line_t][$];
  Entry newest[line_t];
  Entry fresh[$];
  data_t arch_data[line_t];
  words_t arch_poison[line_t];
  bit unchecked[line_t];
  data_t mem[line_t];
  line_t ptable_line[$];
  words_t ptable_mask[$];
  Mshr mshrs[NUM_BANKS][MSHRS];
  cmd_t cmds[NUM_BANKS][$];
  int ar_queue[NUM_BANKS][$];
  bit vreg_busy[NUM_BANKS];
  int vreg_delay[NUM_BANKS];
  Entry vreg_entry[NUM_BANKS];
  logic [EB_ENTRIES-1:0] busy_prev;
  int target_counter = 0;
  Entry target_owner[int];
  err_rec_t expect_err[$];
  err_rec_t seen_err[$];
  int completions = 0;
  int forwards = 0;
  int fills = 0;
  int writebacks = 0;
  int poisoned_writes = 0;
  int resets = 0;
  int dropped_events = 0;
  int init_due = 0;

  // slave state
  aw_rec_t aw_wait[$];
  int w_beat = 0;
  data_t w_data;
  strb_t w_strb;
  b_rec_t b_pending[$];
  bit b_active = 0;
  b_rec_t b_cur;
  r_rec_t r_pending[$];
  bit r_active = 0;
  int r_cur;
  line_t write_open[int];
  line_t read_open[int];
  words_t read_poison[int];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "FAIL %s: stopped at %0d errors", test_name, errors);
  endfunction

  function automatic data_t initial_line(line_t line);
    data_t value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = 32'(line) * 32'h9e3779b1 + 32'(i) * 32'h85ebca6b;
    end
    return value;
  endfunction

  function automatic data_t mem_read(line_t line);
    if (!mem.exists(line)) mem[line] = initial_line(line);
    return mem[line];
  endfunction

  function automatic data_t random_line();
    data_t value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_t pool_line(int bank, int k);
    line_t line;
    line = line_t'(k) << BANK_BITS;
    line = line | line_t'(bank);
    line = line | (line_t'(34'h2_1000_0000) & ~line_t'(32'hffff));
    return line;
  endfunction

  function automatic strb_t word_bytes(words_t words);
    strb_t bytes;
    for (int i = 0; i < LINE_BYTES; i++) bytes[i] = words[i/8];
    return bytes;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // architectural value of a line
  function automatic void arch_get(line_t line, output data_t data, output words_t poison);
    if (!arch_data.exists(line)) begin
      arch_data[line]   = mem_read(line);
      arch_poison[line] = '0;
    end
    data   = arch_data[line];
    poison = arch_poison[line];
  endfunction

  function automatic void arch_apply(Entry entry);
    data_t  data;
    words_t poison;
    arch_get(entry.line, data, poison);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (entry.strb[i]) data[i*8+:8] = entry.data[i*8+:8];
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (&entry.strb[w*8+:8]) poison[w] = 1'b0;
    end
    poison                  = poison | entry.poison;
    arch_data[entry.line]   = data;
    arch_poison[entry.line] = poison;
  endfunction

  function automatic bit line_mshr_busy(int bank, line_t line);
    for (int m = 0; m < MSHRS; m++) begin
      if (mshrs[bank][m].state != M_IDLE && mshrs[bank][m].line == line) return 1;
    end
    return 0;
  endfunction

  function automatic int free_mshr(int bank);
    for (int m = 0; m < MSHRS; m++) begin
      if (mshrs[bank][m].state == M_IDLE) return m;
    end
    return -1;
  endfunction

  function automatic bit releasable(Entry entry);
    return entry.bdone && entry.claims == 0 && entry.targets_left == 0;
  endfunction

  function automatic int model_active();
    int count;
    count = 0;
    for (int e = 0; e < EB_ENTRIES; e++) if (by_idx[e] != null) count++;
    return count;
  endfunction

  function automatic int mshrs_active();
    int count;
    count = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < MSHRS; m++) if (mshrs[b][m].state != M_IDLE) count++;
    end
    return count;
  endfunction

  function automatic bit quiet();
    if (model_active() != 0 || mshrs_active() != 0) return 0;
    for (int b = 0; b < NUM_BANKS; b++) if (cmds[b].size() != 0 || vreg_busy[b]) return 0;
    return 1;
  endfunction

  // poison table of the model, updated in write-back order
  function automatic void ptable_write(line_t line, strb_t strb, words_t poison);
    words_t written;
    int     hit;
    for (int w = 0; w < WORDS_PER_LINE; w++) written[w] = &strb[w*8+:8] && !poison[w];
    hit = -1;
    foreach (ptable_line[i]) if (ptable_line[i] == line) hit = i;
    if (hit >= 0) begin
      ptable_mask[hit] = (ptable_mask[hit] & ~written) | poison;
      if (ptable_mask[hit] == '0) begin
        ptable_line.delete(hit);
        ptable_mask.delete(hit);
      end
    end else if (poison != '0) begin
      if (ptable_line.size() < POISON_ENTRIES) begin
        ptable_line.push_back(line);
        ptable_mask.push_back(poison);
      end else begin
        expect_err.push_back('{ERR_POISON_FULL, line});
        unchecked[line] = 1;
      end
    end
  endfunction

  function automatic words_t ptable_read(line_t line);
    foreach (ptable_line[i]) if (ptable_line[i] == line) return ptable_mask[i];
    return '0;
  endfunction

  // a new reservation as the bank makes it at D
  function automatic Entry make_entry(int bank, cmd_t cmd, int idx);
    Entry entry;
    entry = new();
    entry.id = next_id++;
    entry.bank = bank;
    entry.line = cmd.line;
    entry.kind = cmd.kind;
    entry.idx = idx;
    entry.data = random_line();
    entry.target_valid = '0;
    entry.targets_left = 0;
    if (cmd.kind == EB_BYPASS && cmd.strb != '1) begin
      entry.full = 0;
      entry.strb = cmd.strb;
    end else begin
      entry.full = 1;
      entry.strb = '1;
    end
    entry.poison = cmd.kind == EB_BYPASS ? '0 : cmd.poison;
    if (cmd.kind == EB_BYPASS) begin
      for (int t = 0; t < cmd.targets; t++) begin
        entry.target_valid[t] = 1'b1;
        entry.targets[t].port = PORT_W'(target_counter % 8);
        entry.targets[t].rtag = RTAG_W'(target_counter / 8);
        target_owner[target_counter] = entry;
        target_counter = (target_counter + 1) % 512;
      end
      entry.targets_left = cmd.targets;
    end
    return entry;
  endfunction

  function automatic cmd_t random_cmd(int bank);
    cmd_t cmd;
    int   kind;
    cmd.line = pool_line(bank, range(0, line_span - 1));
    cmd.delay = range(0, data_delay_max);
    cmd.poison = '0;
    cmd.strb = '1;
    cmd.targets = 0;
    if (chance(p_read)) begin
      cmd.op   = CMD_READ;
      cmd.kind = EB_VICTIM;
      return cmd;
    end
    cmd.op = CMD_RESERVE;
    kind   = range(0, 99);
    if (kind < p_partial) begin
      cmd.kind = EB_BYPASS;
      for (int i = 0; i < LINE_BYTES; i++) cmd.strb[i] = chance(50);
      if (cmd.strb == '1) cmd.strb[0] = 1'b0;
      cmd.targets = range(1, MAX_TARGETS);
    end else if (kind < p_partial + 10) begin
      cmd.kind = EB_BYPASS;
      cmd.targets = range(1, 3);
    end else begin
      cmd.kind = kind % 3 == 0 ? EB_CLEAN : EB_VICTIM;
      if (chance(p_poison)) cmd.poison = words_t'($urandom) & words_t'($urandom);
    end
    return cmd;
  endfunction

  // phase A: registered outputs of the design, then the drive of every input
  task automatic phase_sample();
    // forwards
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s_fwd_valid[b]) begin
        Mshr mshr;
        mshr = int'(s_fwd_mshr[b]) < MSHRS ? mshrs[b][s_fwd_mshr[b]] : null;
        checks++;
        if (mshr == null || mshr.state != M_FWD) begin
          fail($sformatf("bank %0d forward to mshr %0d that waits for none", b, s_fwd_mshr[b]));
        end else begin
          for (int w = 0; w < WORDS_PER_LINE; w++) begin
            if (!mshr.unchecked && !mshr.expect_poison[w] &&
                s_fwd_data[b][w*64+:64] !== mshr.expect_data[w*64+:64]) begin
              fail($sformatf(
                   "bank %0d mshr %0d line %h forward word %0d %h expected %h",
                   b,
                   s_fwd_mshr[b],
                   mshr.line,
                   w,
                   s_fwd_data[b][w*64+:64],
                   mshr.expect_data[w*64+:64]
                   ));
            end
          end
          if (!mshr.unchecked && s_fwd_poison[b] !== mshr.expect_poison) begin
            fail($sformatf(
                 "bank %0d line %h forward poison %b expected %b",
                 b,
                 mshr.line,
                 s_fwd_poison[b],
                 mshr.expect_poison
                 ));
          end
          mshr.source.claims--;
          mshr.state = M_IDLE;
          forwards++;
        end
      end
    end

    // fill data
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s_r_valid[b]) begin
        Mshr mshr;
        mshr = int'(s_r_mshr[b]) < MSHRS ? mshrs[b][s_r_mshr[b]] : null;
        checks++;
        if (mshr == null || mshr.state != M_R) begin
          fail($sformatf("bank %0d fill beat for mshr %0d that has no read", b, s_r_mshr[b]));
        end else begin
          int beat;
          int key;
          beat = mshr.beats;
          key  = b * MAX_MSHRS + int'(s_r_mshr[b]);
          if (s_r_last[b] !== (beat == BEATS_PER_LINE - 1)) fail("fill RLAST misplaced");
          if (s_r_poison[b] !== read_poison[key][beat*2+:2]) begin
            fail($sformatf(
                 "bank %0d line %h beat %0d poison %b expected %b",
                 b,
                 mshr.line,
                 beat,
                 s_r_poison[b],
                 read_poison[key][beat*2+:2]
                 ));
          end
          if (s_r_err[b]) mshr.saw_err = 1;
          if (unchecked.exists(mshr.line)) mshr.unchecked = 1;
          for (int w = 0; w < 2; w++) begin
            int word;
            word = beat * 2 + w;
            if (!mshr.unchecked && !s_r_err[b] && !mshr.expect_poison[word] &&
                s_r_data[b][w*64+:64] !== mshr.expect_data[word*64+:64]) begin
              fail($sformatf(
                   "bank %0d mshr %0d line %h fill word %0d %h expected %h",
                   b,
                   s_r_mshr[b],
                   mshr.line,
                   word,
                   s_r_data[b][w*64+:64],
                   mshr.expect_data[word*64+:64]
                   ));
            end
            if (!mshr.unchecked && !s_r_err[b] &&
                read_poison[key][word] !== mshr.expect_poison[word]) begin
              fail($sformatf(
                   "bank %0d line %h word %0d poison mark %b, architectural %b",
                   b,
                   mshr.line,
                   word,
                   read_poison[key][word],
                   mshr.expect_poison[word]
                   ));
            end
          end
          mshr.beats++;
          if (mshr.beats == BEATS_PER_LINE) begin
            mshr.state = M_IDLE;
            fills++;
          end
        end
      end
    end

    // entries the design released
    for (int e = 0; e < EB_ENTRIES; e++) begin
      if (busy_prev[e] && !s_busy[0][e]) begin
        Entry entry;
        entry = by_idx[e];
        checks++;
        if (entry == null) begin
          fail($sformatf("entry %0d released but the model holds nothing there", e));
        end else if (!releasable(entry)) begin
          fail($sformatf(
               "entry %0d line %h released with bdone %0d claims %0d completions %0d",
               e,
               entry.line,
               entry.bdone,
               entry.claims,
               entry.targets_left
               ));
        end else begin
          by_idx[e] = null;
          for (int i = 0; i < line_list[entry.line].size(); i++) begin
            if (line_list[entry.line][i] == entry) begin
              line_list[entry.line].delete(i);
              break;
            end
          end
          if (newest.exists(entry.line) && newest[entry.line] == entry) newest.delete(entry.line);
        end
      end
      if (!busy_prev[e] && s_busy[0][e] && by_idx[e] == null) begin
        fail($sformatf("entry %0d became busy without a reservation", e));
      end
    end
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (s_busy[b] !== s_busy[0]) fail("busy differs between banks");
    end
    busy_prev = s_busy[0];

    // grants
    begin
      int free_count;
      int valid_count;
      free_count  = EB_ENTRIES - $countones(s_busy[0]);
      valid_count = $countones(s_grant_valid);
      checks++;
      if (valid_count != (free_count < NUM_BANKS ? free_count : NUM_BANKS)) begin
        fail($sformatf("%0d grants with %0d free entries", valid_count, free_count));
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s_grant_valid[b] && s_busy[0][s_grant_idx[b]]) fail("grant of a busy entry");
        for (int c = b + 1; c < NUM_BANKS; c++) begin
          if (s_grant_valid[b] && s_grant_valid[c] && s_grant_idx[b] == s_grant_idx[c]) begin
            fail("one entry granted to two banks");
          end
        end
      end
    end

    // partial entries that the mshr waits on
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < MSHRS; m++) begin
        if (mshrs[b][m].state == M_BUSY && !s_busy[0][mshrs[b][m].wait_idx]) begin
          mshrs[b][m].state = M_AR;
          ar_queue[b].push_back(m);
        end
      end
    end
  endtask

  task automatic phase_drive();
    init_done = cycle >= init_due;
    for (int b = 0; b < NUM_BANKS; b++) begin
      d_alloc[b]       = 1'b0;
      d_alloc_rec[b]   = '0;
      d_claim[b]       = 1'b0;
      d_claim_idx[b]   = '0;
      d_claim_mshr[b]  = '0;
      d_lookup_line[b] = pool_line(b, range(0, line_span - 1));

      if (random_traffic && cmds[b].size() == 0) begin
        if (chance(p_reserve + p_read)) cmds[b].push_back(random_cmd(b));
      end

      // victim register toward the buffer
      if (vreg_busy[b] && vreg_delay[b] > 0) vreg_delay[b]--;
      d_data_valid[b] = vreg_busy[b] && vreg_delay[b] == 0;
      if (d_data_valid[b]) begin
        d_data[b].idx    = EB_W'(vreg_entry[b].idx);
        d_data[b].data   = vreg_entry[b].data;
        d_data[b].strb   = vreg_entry[b].strb;
        d_data[b].poison = vreg_entry[b].poison;
      end else begin
        d_data[b] = '0;
      end

      // head command
      if (cmds[b].size() != 0) begin
        cmd_t cmd;
        cmd = cmds[b][0];
        if (cmd.op == CMD_RESERVE) begin
          // a bank reserves on the registered promise alone, as the interface states
          if (s_grant_ready[b] && !vreg_busy[b] && !line_mshr_busy(b, cmd.line)) begin
            Entry entry;
            entry = make_entry(b, cmd, int'(s_grant_idx[b]));
            d_alloc[b] = 1'b1;
            d_alloc_rec[b].line = cmd.line;
            d_alloc_rec[b].kind = cmd.kind;
            d_alloc_rec[b].full = entry.full;
            d_alloc_rec[b].part = PART_W'(b);
            d_alloc_rec[b].target_valid = entry.target_valid;
            for (int t = 0; t < MAX_TARGETS; t++) d_alloc_rec[b].targets[t] = entry.targets[t];
            if (by_idx[entry.idx] != null) fail("model: reservation of an entry it holds");
            by_idx[entry.idx] = entry;
            line_list[cmd.line].push_back(entry);
            fresh.push_back(entry);
            arch_apply(entry);
            vreg_busy[b]  = 1;
            vreg_delay[b] = cmd.delay + 2;
            vreg_entry[b] = entry;
            void'(cmds[b].pop_front());
          end
        end else if (free_mshr(b) >= 0 && !line_mshr_busy(b, cmd.line)) begin
          d_lookup_line[b] = cmd.line;
        end
      end

      // fill read requests
      d_ar_valid[b] = ar_queue[b].size() != 0;
      if (d_ar_valid[b]) begin
        d_ar_mshr[b] = MSHR_W'(ar_queue[b][0]);
        d_ar_line[b] = mshrs[b][ar_queue[b][0]].line;
      end else begin
        d_ar_mshr[b] = '0;
        d_ar_line[b] = '0;
      end
    end

    wdone.ready = chance(p_wdone_ready);
    slave_drive();
  endtask

  // phase B: lookups, claims and handshakes on the combinational paths
  task automatic phase_lookup();
    for (int b = 0; b < NUM_BANKS; b++) begin
      line_t line;
      Entry  expect_entry;
      bit    must_hit;
      line = d_lookup_line[b];
      expect_entry = newest.exists(line) ? newest[line] : null;
      must_hit = expect_entry != null && !releasable(expect_entry);
      checks++;
      if (s_lookup_hit[b]) begin
        if (expect_entry == null) begin
          fail($sformatf(
               "bank %0d lookup of %h hit entry %0d, the model has none", b, line, s_lookup_idx[b]
               ));
        end else if (int'(s_lookup_idx[b]) != expect_entry.idx ||
                     s_lookup_full[b] != expect_entry.full) begin
          fail($sformatf(
               "bank %0d lookup of %h gave entry %0d full %0d, newest is %0d full %0d",
               b,
               line,
               s_lookup_idx[b],
               s_lookup_full[b],
               expect_entry.idx,
               expect_entry.full
               ));
        end
      end else if (must_hit) begin
        fail($sformatf("bank %0d lookup of %h missed newest entry %0d", b, line, expect_entry.idx));
      end

      // mshr allocation for a read
      if (cmds[b].size() != 0 && cmds[b][0].op == CMD_READ && cmds[b][0].line == line && free_mshr(
              b
          ) >= 0 && !line_mshr_busy(
              b, line
          )) begin
        int  m;
        Mshr mshr;
        m = free_mshr(b);
        mshr = mshrs[b][m];
        mshr.line = line;
        mshr.beats = 0;
        mshr.saw_err = 0;
        mshr.unchecked = unchecked.exists(line);
        arch_get(line, mshr.expect_data, mshr.expect_poison);
        if (s_lookup_hit[b] && s_lookup_full[b] && expect_entry != null) begin
          d_claim[b] = 1'b1;
          d_claim_idx[b] = s_lookup_idx[b];
          d_claim_mshr[b] = MSHR_W'(m);
          mshr.state = M_FWD;
          mshr.source = expect_entry;
          expect_entry.claims++;
        end else if (s_lookup_hit[b]) begin
          mshr.state = M_BUSY;
          mshr.wait_idx = int'(s_lookup_idx[b]);
        end else begin
          mshr.state = M_AR;
          ar_queue[b].push_back(m);
        end
        void'(cmds[b].pop_front());
      end

      // victim data and fill read handshakes
      if (d_data_valid[b] && s_data_ready[b]) begin
        vreg_entry[b].delivered = 1;
        vreg_busy[b] = 0;
      end
      if (d_ar_valid[b] && s_ar_ready[b]) begin
        mshrs[b][ar_queue[b][0]].state = M_R;
        void'(ar_queue[b].pop_front());
      end
    end
  endtask

  // phase C: completions, events and the memory side
  task automatic phase_commit();
    if (wdone.valid && wdone.ready) begin
      int   key;
      Entry entry;
      key = int'(wdone.rsp.rtag) * 8 + int'(wdone.rsp.port);
      checks++;
      if (!target_owner.exists(key)) begin
        fail($sformatf(
             "completion for port %0d tag %0d that is not owed", wdone.rsp.port, wdone.rsp.rtag));
      end else begin
        entry = target_owner[key];
        target_owner.delete(key);
        if (!entry.bdone) fail("completion before the downstream B");
        if (!wdone.rsp.is_write) fail("completion without is_write");
        if (wdone.rsp.resp != (entry.berr || entry.bpoison ? RESP_SLVERR : RESP_OKAY)) begin
          fail($sformatf("completion resp %0d, B error %0d, marked word held %0d", wdone.rsp.resp,
                         entry.berr, entry.bpoison));
        end
        entry.targets_left--;
        completions++;
      end
    end
    if (evt.err.valid) seen_err.push_back('{evt.err.etype, evt.err.line});

    // reservations become visible to lookups in the next cycle
    foreach (fresh[i]) newest[fresh[i].line] = fresh[i];
    fresh.delete();
    if (evt.perf != '0) fail("performance event from the downstream master");
    slave_commit();
  endtask

  // memory behind the master
  task automatic slave_drive();
    axi.awready = !hold_aw && chance(p_aw_ready);
    axi.wready  = chance(p_w_ready);
    axi.arready = chance(p_ar_ready);

    // write responses, any order across IDs
    if (!b_active && !hold_b && b_pending.size() != 0) begin
      int pick;
      pick = range(0, b_pending.size() - 1);
      if (b_pending[pick].due <= cycle) begin
        b_cur = b_pending[pick];
        b_pending.delete(pick);
        b_active = 1;
      end
    end
    axi.bvalid = b_active;
    axi.bid    = b_active ? b_cur.id : '0;
    axi.bresp  = b_active ? b_cur.resp : '0;

    // read data, bursts may interleave across IDs
    r_active = 0;
    if (r_pending.size() != 0 && chance(80)) begin
      int pick;
      pick = range(0, r_pending.size() - 1);
      if (r_pending[pick].due <= cycle) begin
        r_active = 1;
        r_cur = pick;
      end
    end
    axi.rvalid = r_active;
    if (r_active) begin
      r_rec_t rec;
      rec = r_pending[r_cur];
      axi.rid = rec.id;
      axi.rdata = rec.data[rec.beat*AXI_DATA_W+:AXI_DATA_W];
      axi.rresp = rec.beat_err[rec.beat] ? rec.err_resp : RESP_OKAY;
      axi.rlast = rec.beat == BEATS_PER_LINE - 1;
    end else begin
      axi.rid   = '0;
      axi.rdata = '0;
      axi.rresp = '0;
      axi.rlast = 1'b0;
    end
  endtask

  task automatic slave_commit();
    // write address
    if (axi.awvalid && axi.awready) begin
      int    id;
      line_t line;
      Entry  entry;
      id   = int'(axi.awid);
      line = axi.awaddr[ADDR_W-1:OFFSET_W];
      checks++;
      entry = id < EB_ENTRIES ? by_idx[id] : null;
      if (entry == null) begin
        fail($sformatf("AW for entry %0d that the model does not hold", id));
      end else begin
        if (entry.line != line)
          fail($sformatf("AW line %h, entry %0d holds %h", line, id, entry.line));
        if (!entry.delivered) fail("AW before the entry had its data");
        if (entry.issued) fail("entry written back twice");
        for (int i = 0; i < line_list[line].size(); i++) begin
          if (line_list[line][i] == entry) break;
          if (!line_list[line][i].bdone) begin
            fail($sformatf(
                 "entry %0d of line %h sent before older entry %0d had its B",
                 id,
                 line,
                 line_list[line][i].idx
                 ));
          end
        end
        entry.issued = 1;
      end
      foreach (write_open[k]) if (write_open[k] == line) fail("two writes of one line outstanding");
      foreach (read_open[k]) if (read_open[k] == line) fail("write of a line under a fill read");
      write_open[id] = line;
      aw_wait.push_back('{axi.awid, line});
    end

    // write data, in AW order
    if (axi.wvalid && axi.wready) begin
      if (aw_wait.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        w_data[w_beat*AXI_DATA_W+:AXI_DATA_W] = axi.wdata;
        w_strb[w_beat*AXI_STRB_W+:AXI_STRB_W] = axi.wstrb;
        if (axi.wlast != (w_beat == BEATS_PER_LINE - 1)) fail("WLAST misplaced");
        w_beat++;
        if (w_beat == BEATS_PER_LINE) begin
          aw_rec_t rec;
          Entry    entry;
          data_t   value;
          bit      bad;
          rec    = aw_wait.pop_front();
          w_beat = 0;
          entry  = by_idx[int'(rec.id)];
          bad    = force_b_err > 0 || chance(p_wb_err);
          if (force_b_err > 0) force_b_err--;
          writebacks++;
          if (entry != null) begin
            strb_t  expect_strb;
            words_t held;
            // a marked word that the write covers only in part stays out of memory
            held = ptable_read(entry.line) & ~entry.poison;
            for (int w = 0; w < WORDS_PER_LINE; w++) begin
              if (&entry.strb[w*8+:8] || !(|entry.strb[w*8+:8])) held[w] = 1'b0;
            end
            entry.bpoison = held != '0;
            if (entry.bpoison) poisoned_writes++;
            expect_strb = entry.strb & ~word_bytes(entry.poison | held);
            checks++;
            if (w_strb !== expect_strb) begin
              fail($sformatf("entry %0d WSTRB %h expected %h", rec.id, w_strb, expect_strb));
            end
            for (int i = 0; i < LINE_BYTES; i++) begin
              if (expect_strb[i] && w_data[i*8+:8] !== entry.data[i*8+:8]) begin
                fail($sformatf(
                     "entry %0d W byte %0d %h expected %h",
                     rec.id,
                     i,
                     w_data[i*8+:8],
                     entry.data[i*8+:8]
                     ));
                break;
              end
            end
            ptable_write(entry.line, entry.strb, entry.poison);
            entry.written = 1;
          end
          value = mem_read(rec.line);
          if (!bad) begin
            for (int i = 0; i < LINE_BYTES; i++) if (w_strb[i]) value[i*8+:8] = w_data[i*8+:8];
            mem[rec.line] = value;
          end else begin
            unchecked[rec.line] = 1;
            expect_err.push_back('{ERR_DN_WRITEBACK, rec.line});
          end
          b_pending.push_back('{rec.id, bad ? (chance(50) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY,
                              cycle + range(b_lat_min, b_lat_max)});
        end
      end
    end

    // write response
    if (axi.bvalid && axi.bready) begin
      Entry entry;
      entry = by_idx[int'(b_cur.id)];
      if (entry == null) begin
        fail("B for an entry the model does not hold");
      end else begin
        entry.bdone = 1;
        entry.berr  = b_cur.resp[1];
      end
      write_open.delete(int'(b_cur.id));
      b_active = 0;
    end

    // read address
    if (axi.arvalid && axi.arready) begin
      r_rec_t rec;
      line_t  line;
      int     key;
      bit     bad;
      line = axi.araddr[ADDR_W-1:OFFSET_W];
      key  = int'(axi.arid[MSHR_W+:BANK_W]) * MAX_MSHRS + int'(axi.arid[MSHR_W-1:0]);
      checks++;
      if (int'(axi.arid[MSHR_W+:BANK_W]) >= NUM_BANKS || int'(axi.arid[MSHR_W-1:0]) >= MSHRS) begin
        fail($sformatf("AR ID %h out of range", axi.arid));
      end else if (mshrs[axi.arid[MSHR_W+:BANK_W]][axi.arid[MSHR_W-1:0]].state != M_R ||
                   mshrs[axi.arid[MSHR_W+:BANK_W]][axi.arid[MSHR_W-1:0]].line != line) begin
        fail($sformatf("AR ID %h line %h matches no fill read", axi.arid, line));
      end
      foreach (write_open[k]) if (write_open[k] == line) fail("fill read of a line under a write");
      read_open[key] = line;
      read_poison[key] = ptable_read(line);
      bad = chance(p_fill_err);
      rec.id = axi.arid;
      rec.data = mem_read(line);
      rec.beat_err = bad ? 4'($urandom) | 4'b0001 : 4'b0000;
      rec.err_resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
      rec.beat = 0;
      rec.due = cycle + range(r_lat_min, r_lat_max);
      r_pending.push_back(rec);
    end

    // read data
    if (r_active && axi.rready) begin
      r_pending[r_cur].beat++;
      if (r_pending[r_cur].beat == BEATS_PER_LINE) begin
        int key;
        key = int'(r_pending[r_cur].id[MSHR_W+:BANK_W]) * MAX_MSHRS +
            int'(r_pending[r_cur].id[MSHR_W-1:0]);
        read_open.delete(key);
        r_pending.delete(r_cur);
      end else begin
        r_pending[r_cur].due = cycle + (chance(70) ? 0 : range(1, 4));
      end
    end
  endtask

  // Write data is offered in the cycle after the last of three events: the AW handshake of its
  // write-back, the arrival of its line from the buffer and the last W beat of the write before.
  typedef struct {
    int line_cycle;
    int aw_cycle;
  } w_start_t;
  w_start_t w_starts[$];
  int w_last_cycle = 0;
  bit w_started = 0;

  function automatic void w_start_reset();
    w_starts.delete();
    w_last_cycle = 0;
    w_started = 0;
  endfunction

  function automatic void w_start_check();
    if (wb.req_valid && wb.req_ready) w_starts.push_back('{-1, -1});
    if (wb.line_valid) begin
      foreach (w_starts[i]) begin
        if (w_starts[i].line_cycle < 0) begin
          w_starts[i].line_cycle = cycle;
          break;
        end
      end
    end
    if (axi.awvalid && axi.awready) begin
      foreach (w_starts[i]) begin
        if (w_starts[i].aw_cycle < 0) begin
          w_starts[i].aw_cycle = cycle;
          break;
        end
      end
    end
    if (w_starts.size() != 0 && !w_started && w_starts[0].line_cycle >= 0
        && w_starts[0].aw_cycle >= 0) begin
      int due;
      due = 1 + ((w_starts[0].line_cycle > w_starts[0].aw_cycle) ? w_starts[0].line_cycle
                                                                   : w_starts[0].aw_cycle);
      if (w_last_cycle > due - 1) due = w_last_cycle + 1;
      checks++;
      if (axi.wvalid && cycle < due) fail("W offered before its address and line were in");
      if (!axi.wvalid && cycle >= due) fail($sformatf("W not offered, due in cycle %0d", due));
    end
    if (axi.wvalid) w_started = 1;
    if (axi.wvalid && axi.wready && axi.wlast) begin
      if (w_starts.size() != 0) void'(w_starts.pop_front());
      w_last_cycle = cycle;
      w_started = 0;
    end
  endfunction

  // one clock per pass, every phase before the rising edge
  event cycle_done;
  bit   running = 0;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > WATCHDOG) begin
        fail("cycle watchdog expired");
        finish();
      end
      phase_sample();
      phase_drive();
      #1;
      phase_lookup();
      #1;
      phase_commit();
      w_start_check();
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  // bank side trace
  bit trace = 0;
  always @(posedge clk) begin
    if (trace && running) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        $display("%0t b%0d ar %b/%b %h m%0d data %b/%b idx %0d alloc %b claim %b", $time, b,
                 d_ar_valid[b], s_ar_ready[b], d_ar_line[b], d_ar_mshr[b], d_data_valid[b],
                 s_data_ready[b], d_data[b].idx, d_alloc[b], d_claim[b]);
      end
    end
  end

  task automatic idle_drive();
    for (int b = 0; b < NUM_BANKS; b++) begin
      d_alloc[b] = 1'b0;
      d_alloc_rec[b] = '0;
      d_lookup_line[b] = '0;
      d_claim[b] = 1'b0;
      d_claim_idx[b] = '0;
      d_claim_mshr[b] = '0;
      d_data_valid[b] = 1'b0;
      d_data[b] = '0;
      d_ar_valid[b] = 1'b0;
      d_ar_line[b] = '0;
      d_ar_mshr[b] = '0;
    end
    wdone.ready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.arready = 1'b0;
    axi.bvalid = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;
    axi.rvalid = 1'b0;
    axi.rid = '0;
    axi.rdata = '0;
    axi.rresp = '0;
    axi.rlast = 1'b0;
  endtask

  task automatic wait_quiet(int limit);
    int start;
    start = cycle;
    while (!quiet()) begin
      tick();
      if (cycle - start > limit) begin
        fail($sformatf(
             "no drain within %0d cycles: %0d entries, %0d mshrs",
             limit,
             model_active(),
             mshrs_active()
             ));
        report_state();
        return;
      end
    end
    repeat (4) tick();
  endtask

  function automatic void report_state();
    for (int e = 0; e < EB_ENTRIES; e++) begin
      if (by_idx[e] != null) begin
        $display("  entry %0d line %h full %0d delivered %0d issued %0d written %0d", e,
                 by_idx[e].line, by_idx[e].full, by_idx[e].delivered, by_idx[e].issued,
                 by_idx[e].written);
        $display("    bdone %0d claims %0d targets %0d", by_idx[e].bdone, by_idx[e].claims,
                 by_idx[e].targets_left);
      end
    end
  endfunction

  // final memory against the architectural values
  function automatic void check_memory();
    foreach (arch_data[line]) begin
      data_t  value;
      words_t marks;
      if (unchecked.exists(line)) continue;
      value = mem_read(line);
      marks = ptable_read(line);
      checks++;
      if (marks !== arch_poison[line]) begin
        fail($sformatf("line %h poison table %b, architectural %b", line, marks, arch_poison[line]
             ));
      end
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (!arch_poison[line][w] && value[w*64+:64] !== arch_data[line][w*64+:64]) begin
          fail($sformatf(
               "line %h memory word %0d %h expected %h",
               line,
               w,
               value[w*64+:64],
               arch_data[line][w*64+:64]
               ));
        end
      end
    end
  endfunction

  function automatic void check_events();
    err_rec_t pending[$];
    pending = expect_err;
    foreach (seen_err[i]) begin
      int hit;
      hit = -1;
      foreach (pending[j]) begin
        if (hit < 0 && pending[j].etype == seen_err[i].etype && pending[j].line == seen_err[i].line)
          hit = j;
      end
      checks++;
      if (hit < 0)
        fail($sformatf("unexpected error event %0d line %h", seen_err[i].etype, seen_err[i].line));
      else pending.delete(hit);
    end
    foreach (pending[j])
    fail($sformatf("missing error event %0d line %h", pending[j].etype, pending[j].line));
  endfunction

  task automatic finish();
    string summary;
    check_memory();
    check_events();
    if (target_owner.size() != 0)
      fail($sformatf("%0d completions never came", target_owner.size()));
    if (errors != 0) begin
      $fatal(1, "FAIL %s seed %0d banks %0d: %0d errors", test_name, seed, NUM_BANKS, errors);
    end
    summary = $sformatf("%0d cycles, %0d checks, %0d forwards, %0d fills", cycle, checks, forwards,
                        fills);
    summary = {
      summary,
      $sformatf(", %0d write-backs, %0d completions, %0d resets", writebacks, completions, resets)
    };
    $display("PASS %s seed %0d banks %0d: %s", test_name, seed, NUM_BANKS, summary);
    $finish;
  endtask

  // directed helpers
  function automatic cmd_t reserve_cmd(line_t line, eb_kind_e kind, int delay);
    cmd_t cmd;
    cmd.op = CMD_RESERVE;
    cmd.line = line;
    cmd.kind = kind;
    cmd.delay = delay;
    cmd.targets = kind == EB_BYPASS ? 2 : 0;
    cmd.poison = '0;
    cmd.strb = '1;
    return cmd;
  endfunction

  function automatic cmd_t partial_cmd(line_t line, strb_t strb, int delay);
    cmd_t cmd;
    cmd = reserve_cmd(line, EB_BYPASS, delay);
    cmd.strb = strb;
    return cmd;
  endfunction

  function automatic cmd_t read_cmd(line_t line);
    cmd_t cmd;
    cmd = reserve_cmd(line, EB_VICTIM, 0);
    cmd.op = CMD_READ;
    return cmd;
  endfunction

  task automatic wait_cmds(int limit);
    int start;
    bit pending;
    start = cycle;
    do begin
      tick();
      pending = 0;
      for (int b = 0; b < NUM_BANKS; b++) if (cmds[b].size() != 0) pending = 1;
      if (cycle - start > limit) begin
        fail("commands not taken in time");
        return;
      end
    end while (pending);
  endtask

  function automatic Entry newest_of(line_t line);
    return newest.exists(line) ? newest[line] : null;
  endfunction

  // forward from a full entry whose data is in, and from one still reserved
  task automatic test_forward();
    line_t line;
    line   = pool_line(0, 1);
    hold_b = 1;
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 0));
    wait_cmds(50);
    repeat (10) tick();
    cmds[0].push_back(read_cmd(line));
    wait_cmds(50);
    repeat (10) tick();
    if (forwards != 1) fail("no forward from a full entry");

    line = pool_line(0, 2);
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 12));
    cmds[0].push_back(read_cmd(line));
    wait_cmds(50);
    if (newest_of(line) == null || newest_of(line).delivered)
      fail("claim did not meet a reserved entry");
    repeat (30) tick();
    if (forwards != 2) fail("no forward from a reserved entry");
    hold_b = 0;
    wait_quiet(2000);
  endtask

  // a partial entry holds the fill read until its B
  task automatic test_partial();
    line_t line;
    strb_t strb;
    int    start;
    line   = pool_line(0, 3);
    strb   = 64'h0000_00ff_0f00_f00f;
    hold_b = 1;
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 0));
    cmds[0].push_back(partial_cmd(line, strb, 0));
    wait_cmds(50);
    repeat (10) tick();
    cmds[0].push_back(read_cmd(line));
    wait_cmds(50);
    start = cycle;
    repeat (40) tick();
    if (fills != 0 || mshrs[0][0].state != M_BUSY) fail("fill read left before the partial B");
    hold_b = 0;
    wait_quiet(2000);
    if (fills != 1) fail("fill read never issued after the partial B");
    if (forwards != 0) fail("partial entry forwarded");
  endtask

  // two full entries of one line: lookups see the newer one, write-backs go oldest first
  task automatic test_newest();
    line_t line;
    line   = pool_line(0, 4);
    hold_b = 1;
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 0));
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 3));
    cmds[0].push_back(partial_cmd(line, 64'hffff_0000_0000_0001, 0));
    cmds[0].push_back(reserve_cmd(line, EB_CLEAN, 1));
    wait_cmds(100);
    repeat (20) tick();
    cmds[0].push_back(read_cmd(line));
    wait_cmds(50);
    repeat (40) tick();
    if (forwards != 1) fail("no forward from the newest of four entries");
    hold_b = 0;
    wait_quiet(3000);
  endtask

  // claims around the B of the claimed entry, with every bank grabbing free entries
  task automatic test_reuse();
    for (int offset = 0; offset < 6; offset++) begin
      line_t lines[NUM_BANKS];
      int    start_forwards;
      hold_b = 1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        lines[b] = pool_line(b, 0);
        cmds[b].push_back(reserve_cmd(lines[b], EB_VICTIM, 0));
      end
      wait_cmds(100);
      while (b_pending.size() < NUM_BANKS || b_active) tick();
      start_forwards = forwards;
      hold_b = 0;
      b_lat_min = 0;
      b_lat_max = 0;

      // every bank claims in the same cycle, offset cycles after the first B is on the bus
      while (!(axi.bvalid && axi.bready)) tick();
      repeat (offset) tick();
      for (int b = 0; b < NUM_BANKS; b++) begin
        cmds[b].push_back(read_cmd(lines[b]));
        for (int k = 0; k < 4; k++)
        cmds[b].push_back(reserve_cmd(pool_line(b, 1 + k), EB_VICTIM, 0));
      end
      wait_quiet(3000);
      b_lat_min = 1;
      b_lat_max = 20;
      if (forwards + fills == start_forwards) fail("reuse round moved no data");
    end
  endtask

  // fill the buffer, then every bank evicts in one cycle
  task automatic test_full();
    int count;
    hold_aw = 1;
    count   = 0;
    while (count < EB_ENTRIES - NUM_BANKS) begin
      for (int b = 0; b < NUM_BANKS && count < EB_ENTRIES - NUM_BANKS; b++) begin
        cmds[b].push_back(reserve_cmd(pool_line(b, count % LINES_PER_BANK), EB_VICTIM, 0));
        count++;
      end
      wait_cmds(100);
    end
    repeat (10) tick();
    for (int b = 0; b < NUM_BANKS; b++) begin
      cmds[b].push_back(reserve_cmd(pool_line(b, 5), EB_VICTIM, 3));
    end
    // each bank reserves on its registered promise, which may come a few cycles after the last
    // reservation before it
    for (int step = 0; step < 2 * NUM_BANKS + 2; step++) begin
      bit pending;
      tick();
      pending = 0;
      for (int b = 0; b < NUM_BANKS; b++) if (cmds[b].size() != 0) pending = 1;
      if (!pending) break;
    end
    for (int b = 0; b < NUM_BANKS; b++)
      if (cmds[b].size() != 0) fail("bank could not evict into the last free entries");
    tick();
    if (s_grant_valid != '0) fail("grant with a full buffer");
    if (s_busy[0] != '1) fail("buffer not full");
    for (int b = 0; b < NUM_BANKS; b++) cmds[b].push_back(read_cmd(pool_line(b, 5)));
    repeat (20) tick();
    hold_aw = 0;
    wait_quiet(5000);
  endtask

  // errors on fills and write-backs
  task automatic test_errors();
    p_fill_err = 100;
    for (int b = 0; b < NUM_BANKS; b++) cmds[b].push_back(read_cmd(pool_line(b, 2)));
    wait_quiet(2000);
    p_fill_err = 0;
    for (int b = 0; b < NUM_BANKS; b++)
      if (!mshrs[b][0].saw_err) fail("fill error not passed to the bank");
    force_b_err = 2 * NUM_BANKS;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cmds[b].push_back(reserve_cmd(pool_line(b, 3), EB_VICTIM, 0));
      cmds[b].push_back(partial_cmd(pool_line(b, 4), 64'h00ff_0000_0000_ff00, 0));
    end
    wait_quiet(3000);
  endtask

  // poison table: make, match, clear, full
  task automatic test_poison();
    cmd_t  cmd;
    line_t line;
    line = pool_line(0, 0);
    cmd = reserve_cmd(line, EB_VICTIM, 0);
    cmd.poison = 8'b0100_0010;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (ptable_line.size() != 1) fail("model: no poison entry");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);

    // a full-word write clears word 1, a part-word write keeps word 6
    cmds[0].push_back(partial_cmd(line, 64'h00f0_0000_0000_ff00, 0));
    wait_quiet(2000);
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);
    cmds[0].push_back(partial_cmd(line, 64'h00ff_0000_0000_0000, 0));
    wait_quiet(2000);
    if (ptable_line.size() != 0) fail("model: poison entry not cleared");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);

    // nine poisoned lines against eight entries
    line_span = 12;
    for (int k = 0; k < POISON_ENTRIES + 1; k++) begin
      cmd = reserve_cmd(pool_line(k % NUM_BANKS, k), EB_VICTIM, 0);
      cmd.poison = 8'b1000_0001;
      cmds[k%NUM_BANKS].push_back(cmd);
      wait_quiet(2000);
    end
    for (int k = 0; k < POISON_ENTRIES + 1; k++)
      cmds[k%NUM_BANKS].push_back(read_cmd(pool_line(k % NUM_BANKS, k)));
    wait_quiet(3000);
    if (expect_err.size() != 1) fail("model: poison table did not overflow");
  endtask

  // bypass writes into marked words: a part-covered word is held back and the write fails, a
  // whole-word write clears the mark
  task automatic test_bypass_poison();
    cmd_t  cmd;
    line_t line;
    int    held_count;
    line = pool_line(0, 0);
    cmd = reserve_cmd(line, EB_VICTIM, 0);
    cmd.poison = 8'b0001_0100;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (ptable_read(line) != 8'b0001_0100) fail("model: words 2 and 4 not marked");

    // bytes 17 to 19 of word 2 only
    held_count = poisoned_writes;
    cmd = partial_cmd(line, 64'h0000_0000_000e_0000, 0);
    cmd.targets = 1;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (poisoned_writes != held_count + 1) fail("part-word bypass write into word 2 not held");
    if (ptable_read(line) != 8'b0001_0100) fail("model: marks changed by a part-word write");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);

    // word 4 whole, word 2 and word 0 in part, for two merged writes
    held_count = poisoned_writes;
    cmd = partial_cmd(line, 64'h0000_00ff_00f0_000f, 0);
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (poisoned_writes != held_count + 1) fail("mixed bypass write not held");
    if (ptable_read(line) != 8'b0000_0100) fail("model: word 4 not cleared, or word 2 cleared");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);

    // an unmarked word in part passes, then word 2 whole clears the entry
    held_count = poisoned_writes;
    cmd = partial_cmd(line, 64'h0000_0000_0000_0f00, 0);
    cmd.targets = 1;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    cmd = partial_cmd(line, 64'h0000_0000_00ff_0000, 0);
    cmd.targets = 1;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (poisoned_writes != held_count) fail("bypass write outside the marks, or a whole word, held");
    if (ptable_line.size() != 0) fail("model: poison entry not freed");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);
  endtask

  // Bypass writes with every strobe clear. Each goes out as a whole burst with WSTRB clear and
  // completes its targets on the B. Such an entry is partial, so a miss behind it waits for the B
  // and reads memory. A marked word that such a write leaves alone keeps its mark and fails no
  // target.
  task automatic test_zero_strobes();
    cmd_t  cmd;
    line_t line;
    int    start_writebacks;
    int    start_completions;
    int    held_count;
    line = pool_line(0, 5);
    start_writebacks = writebacks;
    start_completions = completions;
    hold_b = 1;
    cmds[0].push_back(reserve_cmd(line, EB_VICTIM, 0));
    cmds[0].push_back(partial_cmd(line, '0, 0));
    wait_cmds(50);
    repeat (10) tick();
    cmds[0].push_back(read_cmd(line));
    wait_cmds(50);
    repeat (40) tick();
    if (fills != 0 || forwards != 0) fail("miss behind a zero-strobe entry took data before its B");
    hold_b = 0;
    wait_quiet(2000);
    if (fills != 1) fail("fill read never issued after the zero-strobe B");
    if (forwards != 0) fail("zero-strobe entry forwarded");
    if (writebacks != start_writebacks + 2) fail("zero-strobe write not sent downstream");
    if (completions != start_completions + 2) fail("zero-strobe write targets not completed");

    // one per bank at once, each with every target
    start_writebacks  = writebacks;
    start_completions = completions;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cmd = partial_cmd(pool_line(b, 6), '0, b);
      cmd.targets = MAX_TARGETS;
      cmds[b].push_back(cmd);
    end
    wait_quiet(3000);
    if (writebacks != start_writebacks + NUM_BANKS) fail("zero-strobe writes not all sent");
    if (completions != start_completions + NUM_BANKS * MAX_TARGETS)
      fail("zero-strobe write targets not all completed");

    // marked words 0 and 5, then a write with no strobe at all
    line = pool_line(0, 7);
    cmd = reserve_cmd(line, EB_VICTIM, 0);
    cmd.poison = 8'b0010_0001;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (ptable_read(line) != 8'b0010_0001) fail("model: words 0 and 5 not marked");
    held_count = poisoned_writes;
    cmd = partial_cmd(line, '0, 0);
    cmd.targets = 1;
    cmds[0].push_back(cmd);
    wait_quiet(2000);
    if (poisoned_writes != held_count) fail("model: zero-strobe write held as a part-word write");
    if (ptable_read(line) != 8'b0010_0001) fail("model: marks changed by a zero-strobe write");
    cmds[0].push_back(read_cmd(line));
    wait_quiet(2000);
  endtask

  // reset in mid-traffic, with traffic again in the first cycle after it
  function automatic void model_reset();
    err_rec_t pending[$];
    for (int e = 0; e < EB_ENTRIES; e++) by_idx[e] = null;
    line_list.delete();
    newest.delete();
    fresh.delete();
    arch_data.delete();
    arch_poison.delete();
    unchecked.delete();
    ptable_line.delete();
    ptable_mask.delete();
    target_owner.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      cmds[b].delete();
      ar_queue[b].delete();
      vreg_busy[b] = 0;
      for (int m = 0; m < MSHRS; m++) mshrs[b][m].state = M_IDLE;
    end
    busy_prev = '0;
    aw_wait.delete();
    w_beat = 0;
    w_start_reset();
    b_pending.delete();
    b_active = 0;
    r_pending.delete();
    r_active = 0;
    write_open.delete();
    read_open.delete();

    // Events of work cut off by the reset are dropped on both sides, so only matched ones count.
    pending = expect_err;
    for (int i = seen_err.size() - 1; i >= 0; i--) begin
      for (int j = 0; j < pending.size(); j++) begin
        if (pending[j].etype == seen_err[i].etype && pending[j].line == seen_err[i].line) begin
          pending.delete(j);
          seen_err.delete(i);
          break;
        end
      end
    end
    dropped_events += pending.size() + seen_err.size();
    expect_err.delete();
    seen_err.delete();
  endfunction

  // master valid and ready outputs are low in every reset cycle, the first one included
  function automatic void check_reset_outputs();
    checks++;
    if (axi.arvalid || axi.awvalid || axi.wvalid || axi.rready || axi.bready) begin
      fail("master valid or ready high during reset");
    end
  endfunction

  task automatic apply_reset(int hold, int init_delay);
    running = 0;
    @(negedge clk);
    rst_n = 1'b0;
    idle_drive();
    model_reset();
    for (int b = 0; b < NUM_BANKS; b++)
      cmds[b].push_back(reserve_cmd(pool_line(b, 0), EB_VICTIM, 0));
    // init_done is a bank flop, so it falls only after the first edge in reset
    for (int i = 0; i < hold; i++) begin
      #1;
      check_reset_outputs();
      @(negedge clk);
      init_done = 1'b0;
    end
    @(posedge clk);
    rst_n = 1'b1;
    init_due = cycle + 1 + init_delay;
    running = 1;
    resets++;
  endtask

  task automatic test_reset();
    random_traffic = 1;
    for (int round = 0; round < 6; round++) begin
      repeat (range(200, 3000)) tick();
      apply_reset(range(1, 4), round % 2 == 0 ? 0 : range(1, 6));
    end
    repeat (3000) tick();
    random_traffic = 0;
    wait_quiet(20000);
    if (resets != 6) fail("reset rounds not run");
  endtask

  task automatic test_random(int cycles);
    random_traffic = 1;
    repeat (cycles) tick();
    random_traffic = 0;
    wait_quiet(20000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    process::self().srandom(seed);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < MSHRS; m++) begin
        mshrs[b][m] = new();
        mshrs[b][m].state = M_IDLE;
      end
      vreg_busy[b] = 0;
    end
    busy_prev = '0;
    idle_drive();

    // reset, then a few cycles before init_done
    repeat (5) begin
      @(negedge clk);
      check_reset_outputs();
    end
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (axi.rready || axi.bready || wb.req_ready) fail("master ready before init_done");
    init_done = 1'b1;
    init_due  = 0;
    running   = 1;

    case (test_name)
      "forward": test_forward();
      "partial": test_partial();
      "newest": test_newest();
      "reuse": test_reuse();
      "full": test_full();
      "errors": test_errors();
      "poison": begin
        p_wdone_ready = 100;
        test_poison();
      end
      "bypass_poison": begin
        p_wdone_ready = 100;
        test_bypass_poison();
      end
      "zero_strobes": begin
        p_wdone_ready = 100;
        test_zero_strobes();
      end
      "random": test_random(50000);
      "reset": test_reset();
      "random_poison": begin
        p_poison = 20;
        test_random(20000);
      end
      "random_errors": begin
        p_fill_err = 10;
        p_wb_err   = 10;
        test_random(20000);
      end
      "random_stress": begin
        p_aw_ready = 30;
        p_w_ready = 40;
        p_ar_ready = 30;
        p_wdone_ready = 30;
        b_lat_max = 60;
        r_lat_max = 80;
        line_span = 3;
        p_reserve = 45;
        p_read = 45;
        test_random(20000);

        // the poison table under the same slow memory, directed
        p_wdone_ready = 100;
        test_poison();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish();
  end

endmodule
