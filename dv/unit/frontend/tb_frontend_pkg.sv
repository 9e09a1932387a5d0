package tb_frontend_pkg;
  import sbk_pkg::*;
  import tb_random_pkg::*;

  localparam int TB_PORTS = 5;
  localparam int TB_IDS = 16;
  localparam int TB_FIXED = 0;
  localparam int TB_INCR = 1;
  localparam int TB_WRAP = 2;
  localparam int TB_OKAY = 0;
  localparam int TB_EXOKAY = 1;
  localparam int TB_SLVERR = 2;

  // build of the design under test, set by the top
  int num_banks = 4;
  int num_partitions = 16;
  longint unsigned cycle = 0;
  int errors = 0;

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int ERROR_LIMIT = 10;
  // ten times the longest run (all tests in one, about 40,000 cycles)
  localparam longint unsigned CYCLE_LIMIT = 400_000;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "FAIL: stopped at %0d errors", errors);
  endfunction

  // knobs of the bank model and the masters
  int bank_ready_pct = 100;
  int reject_pct = 0;
  int min_latency = 2;
  int max_latency = 2;
  int rready_pct = 100;
  int bready_pct = 100;
  int valid_gap_pct = 0;
  int block_max = 12;
  bit in_order_rsp = 1'b1;
  bit internal_traffic = 1'b0;
  bit engine_busy = 1'b0;

  // rejects asked for by a test, each taken by the next request of its port to reach D
  typedef struct {
    int      port;
    reason_e reason;
    int      block;
  } scripted_reject_t;
  scripted_reject_t scripted_rejects[$];

  // memory behind the banks and the testbench's own record of what was written
  byte unsigned mem[longint unsigned];
  byte unsigned written[longint unsigned];

  function automatic byte unsigned pattern(input longint unsigned addr);
    return byte'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ addr[39:32] ^ 8'h5a);
  endfunction

  function automatic byte unsigned mem_byte(input longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : pattern(addr);
  endfunction

  function automatic byte unsigned expected_byte(input longint unsigned addr);
    return written.exists(addr) ? written[addr] : pattern(addr);
  endfunction

  // lines whose accesses the bank model answers with errors
  function automatic bit error_line(input longint unsigned line);
    return line[33:30] == 4'h3;
  endfunction

  function automatic logic [3:0] error_beats(input longint unsigned line);
    logic [3:0] bits;
    bits = line[3:0] ^ line[7:4];
    return (bits == 0) ? 4'hf : bits;
  endfunction

  // reads of these lines take long, as misses do
  function automatic bit slow_line(input longint unsigned line);
    return line[27];
  endfunction

  // writes to these lines complete through the eviction buffer
  function automatic bit bypass_line(input longint unsigned line);
    return line[8];
  endfunction

  // one AXI burst and what the testbench expects of it
  class tb_burst;
    int port;
    int id;
    longint unsigned addr;
    int len;
    int size;
    int kind;
    bit lock;
    int user;
    bit write;
    logic [127:0] wdata[$];
    logic [15:0] wstrb[$];
    int forced_resp = -1;
    int beats_seen = 0;
    longint unsigned handshake_cycle = 0;
    longint unsigned first_beat_cycle = 0;

    function int beats();
      return len + 1;
    endfunction

    function longint unsigned bytes_per_beat();
      return longint'(1) << size;
    endfunction

    // address of beat n as the protocol defines it
    function longint unsigned beat_addr(input int n);
      longint unsigned step;
      longint unsigned aligned;
      longint unsigned window;
      longint unsigned base;
      step = bytes_per_beat();
      aligned = (addr / step) * step;
      if (kind == TB_FIXED || n == 0) return addr;
      if (kind == TB_INCR) return aligned + longint'(n) * step;
      window = step * longint'(beats());
      base   = (addr / window) * window;
      return base + ((addr - base + longint'(n) * step) % window);
    endfunction

    function int lane_low(input int n);
      return int'(beat_addr(n) % 16);
    endfunction

    function int lane_high(input int n);
      longint unsigned aligned;
      aligned = (beat_addr(n) / bytes_per_beat()) * bytes_per_beat();
      return int'(aligned % 16) + int'(bytes_per_beat()) - 1;
    endfunction

    function longint unsigned beat_line(input int n);
      return beat_addr(n) >> 6;
    endfunction

    function bit part_err();
      return user >= num_partitions;
    endfunction

    // every byte in the first line
    function bit one_line();
      longint unsigned first;
      first = beat_line(0);
      for (int n = 0; n < beats(); n++) begin
        if (beat_line(n) != first) return 0;
        if (((beat_addr(n) & ~longint'(15)) + longint'(lane_high(n))) >> 6 != first) return 0;
      end
      return 1;
    endfunction

    function bit exclusive();
      return lock && one_line();
    endfunction

    // line requests in order of first touch, one per beat when fixed
    function void lines(ref longint unsigned list[$]);
      list.delete();
      for (int n = 0; n < beats(); n++) begin
        bit seen;
        seen = 0;
        if (kind != TB_FIXED) begin
          foreach (list[k]) if (list[k] == beat_line(n)) seen = 1;
        end
        if (!seen) list.push_back(beat_line(n));
      end
    endfunction

    function bit touches_error_line();
      longint unsigned list[$];
      lines(list);
      foreach (list[k]) if (error_line(list[k])) return 1;
      return 0;
    endfunction

    // response expected on R beat n
    function int read_resp(input int n);
      longint unsigned line;
      if (part_err()) return TB_SLVERR;
      line = beat_line(n);
      if (error_line(line) && error_beats(line) [(beat_addr(n)>>4)&3]) return TB_SLVERR;
      return exclusive() ? TB_EXOKAY : TB_OKAY;
    endfunction

    function int write_resp();
      if (forced_resp >= 0) return forced_resp;
      if (part_err() || touches_error_line()) return TB_SLVERR;
      return TB_OKAY;
    endfunction

    // random write data with strobes inside the active lanes
    function void fill_write_data(input int strobe_pct);
      wdata.delete();
      wstrb.delete();
      for (int n = 0; n < beats(); n++) begin
        logic [127:0] data;
        logic [ 15:0] strb;
        data = {rng64(), rng64()};
        strb = '0;
        for (int lane = lane_low(n); lane <= lane_high(n); lane++) strb[lane] = chance(strobe_pct);
        wdata.push_back(data);
        wstrb.push_back(strb);
      end
    endfunction

    // record the write in the expected memory, in issue order of its port
    function void record_write();
      for (int n = 0; n < beats(); n++) begin
        longint unsigned base;
        base = beat_addr(n) & ~longint'(15);
        for (int lane = lane_low(n); lane <= lane_high(n); lane++) begin
          if (wstrb[n][lane]) written[base+longint'(lane)] = wdata[n][lane*8+:8];
        end
      end
    endfunction

    function string describe();
      return $sformatf(
          "%s port %0d id %0d addr %h len %0d size %0d burst %0d lock %0d user %0d",
          write ? "write" : "read",
          port,
          id,
          addr,
          len,
          size,
          kind,
          lock,
          user
      );
    endfunction
  endclass

  // per port traffic queues
  tb_burst ar_todo[TB_PORTS][$];
  tb_burst aw_todo[TB_PORTS][$];
  tb_burst w_todo[TB_PORTS][$];
  tb_burst r_wait[TB_PORTS][TB_IDS][$];
  tb_burst b_wait[TB_PORTS][TB_IDS][$];
  tb_burst r_active[TB_PORTS];
  int reads_done = 0;
  int writes_done = 0;
  // write line requests performed by the bank models, and those with every strobe clear
  int write_lines = 0;
  int zero_strobe_lines = 0;
  longint unsigned r_beats = 0;
  int last_latency = 0;
  int partition_events = 0;
  longint unsigned partition_lines[$];

  function automatic int outstanding();
    int total;
    total = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      total += ar_todo[p].size() + aw_todo[p].size() + w_todo[p].size();
      for (int i = 0; i < TB_IDS; i++) total += r_wait[p][i].size() + b_wait[p][i].size();
    end
    return total;
  endfunction

  function automatic void clear_traffic();
    for (int p = 0; p < TB_PORTS; p++) begin
      ar_todo[p].delete();
      aw_todo[p].delete();
      w_todo[p].delete();
      r_active[p] = null;
      for (int i = 0; i < TB_IDS; i++) begin
        r_wait[p][i].delete();
        b_wait[p][i].delete();
      end
    end
  endfunction

  // exclusive monitor as the testbench reads the AXI rules: 16 reservations, least recently set
  // replaced first
  class tb_monitor;
    bit valid[16];
    int port[16];
    int id[16];
    longint unsigned line[16];
    longint unsigned stamp[16];
    longint unsigned clock;

    function void reset();
      foreach (valid[k]) valid[k] = 0;
      clock = 0;
    endfunction

    function bit holds(input int p, input int i, input longint unsigned l);
      foreach (valid[k]) if (valid[k] && port[k] == p && id[k] == i && line[k] == l) return 1;
      return 0;
    endfunction

    function void set(input int p, input int i, input longint unsigned l);
      int target;
      clock++;
      target = -1;
      foreach (valid[k]) if (valid[k] && port[k] == p && id[k] == i) target = k;
      if (target < 0) foreach (valid[k]) if (!valid[k] && target < 0) target = k;
      if (target < 0) begin
        target = 0;
        foreach (valid[k]) if (stamp[k] < stamp[target]) target = k;
      end
      valid[target] = 1;
      port[target] = p;
      id[target] = i;
      line[target] = l;
      stamp[target] = clock;
    endfunction

    // returns whether the write is performed
    function bit write(input int p, input int i, input longint unsigned l, input bit excl);
      if (excl && !holds(p, i, l)) return 0;
      clear_for_write(p, i, l, excl);
      return 1;
    endfunction

    // what a performed write does to the reservations
    function void clear_for_write(input int p, input int i, input longint unsigned l,
                                  input bit excl);
      foreach (valid[k]) begin
        if (valid[k] && line[k] == l && !(port[k] == p && id[k] == i)) valid[k] = 0;
        if (excl && valid[k] && port[k] == p && id[k] == i) valid[k] = 0;
      end
    endfunction
  endclass

  // read tags held by each port between acceptance at a bank and delivery
  bit tag_busy[TB_PORTS][64];
  int reads_held[TB_PORTS];
  int reads_accepted[TB_PORTS];
  longint unsigned issued[4][8];

  // eviction buffer write completions
  sbk_rsp_t eb_pool[$];
  longint unsigned eb_ready_cycle[$];

endpackage
