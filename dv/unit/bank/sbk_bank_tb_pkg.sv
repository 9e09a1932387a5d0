package sbk_bank_tb_pkg;
  import sbk_pkg::*;
  import sbk_bank_tb_order_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_W-1:0] data_t;
  typedef logic [LINE_BYTES-1:0] strb_t;
  typedef logic [WORDS_PER_LINE-1:0] poison_t;
  typedef logic [BEATS_PER_LINE-1:0] beats_t;

  // the bank is tested at the largest set count
  localparam int unsigned SETS_PER_BANK = MAX_SETS;

  localparam int unsigned RTAGS = 1 << RTAG_W;
  localparam int unsigned NUM_QUEUE_SOURCES = NUM_PORTS + 1;

  // cycles after its last response in which a retired MSHR may still be seen busy
  localparam int RETIRE_SLACK = 6;

  // request held by a source queue, with its write data
  typedef struct packed {
    sbk_req_t    req;
    data_t       wdata;
    strb_t       wstrb;
    int unsigned uid;
  } tb_req_t;

  // what the bench saw at stage D in the cycle of a decision
  typedef struct packed {
    logic                     alloc;
    sbk_eb_alloc_t            rec;
    logic                     grant_valid;
    logic [EB_W-1:0]          grant_idx;
    logic                     claim;
    logic [EB_W-1:0]          claim_idx;
    logic [MSHR_W-1:0]        claim_mshr;
    logic                     eb_hit;
    logic [EB_W-1:0]          eb_idx;
    logic                     eb_full;
    logic                     xmon_hit;
    // resources that the bench's wait order hides from the source at D, because another source is
    // or may be first
    logic                     mshr_hidden_may;
    logic                     mshr_hidden_must;
    logic                     quota_hidden;
    logic                     eb_hidden;
    // no buffer entry surely promised, or the victim register possibly full
    logic                     eb_busy_may;
  } d_obs_t;

  // run state
  int unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 30;
  bit          verbose = 0;

  function automatic void fail(string msg);
    error_count++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (error_count >= 10) $fatal(1, "stopped at the tenth error");
  endfunction

  function automatic void note(string msg);
    $display("NOTE  @%0d: %s", cycle, msg);
  endfunction

  function automatic void trace(string msg);
    if (verbose) $display("TRACE @%0d: %s", cycle, msg);
  endfunction

  // xorshift64* so both simulators draw the same numbers
  longint unsigned rng_state = 64'h2545F4914F6CDD1D;

  function automatic void rng_seed(longint unsigned seed);
    rng_state = seed ^ 64'h9E3779B97F4A7C15;
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rng64());
  endfunction

  function automatic longint unsigned rng64();
    longint unsigned x;
    x = rng_state;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    rng_state = x;
    return x * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic int unsigned rng_below(int unsigned n);
    if (n == 0) return 0;
    return int'(rng64() % longint'(n));
  endfunction

  function automatic bit rng_percent(int unsigned percent);
    return rng_below(100) < percent;
  endfunction

  function automatic data_t rng_data();
    data_t d;
    for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_W+:WORD_W] = rng64();
    return d;
  endfunction

  // contents of memory before anything was written back
  function automatic data_t mem_init(line_t line);
    data_t           d;
    longint unsigned x;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      x = (64'(line) << 3 | 64'(w)) * 64'h9E3779B97F4A7C15 + 64'h632BE59BD9B4E019;
      x ^= x >> 29;
      x *= 64'hBF58476D1CE4E5B9;
      x ^= x >> 32;
      d[w*WORD_W+:WORD_W] = x;
    end
    return d;
  endfunction

  function automatic data_t merge_bytes(data_t base, data_t update, strb_t strb);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) base[b*8+:8] = update[b*8+:8];
    end
    return base;
  endfunction

  function automatic poison_t full_words(strb_t strb);
    poison_t p;
    for (int w = 0; w < WORDS_PER_LINE; w++) p[w] = &strb[w*8+:8];
    return p;
  endfunction

  function automatic poison_t touched_words(strb_t strb);
    poison_t p;
    for (int w = 0; w < WORDS_PER_LINE; w++) p[w] = |strb[w*8+:8];
    return p;
  endfunction

  function automatic beats_t beats_of(poison_t p);
    beats_t b;
    for (int i = 0; i < BEATS_PER_LINE; i++) b[i] = p[2*i] | p[2*i+1];
    return b;
  endfunction

  function automatic data_t word_mask(poison_t p);
    data_t m;
    for (int w = 0; w < WORDS_PER_LINE; w++) m[w*WORD_W+:WORD_W] = {WORD_W{p[w]}};
    return m;
  endfunction

  function automatic strb_t byte_mask_words(poison_t p);
    strb_t s;
    for (int w = 0; w < WORDS_PER_LINE; w++) s[w*8+:8] = {8{p[w]}};
    return s;
  endfunction

  function automatic data_t byte_mask(strb_t s);
    data_t m;
    for (int b = 0; b < LINE_BYTES; b++) m[b*8+:8] = {8{s[b]}};
    return m;
  endfunction

  function automatic string reason_name(reason_e r);
    case (r)
      RSN_NONE: return "NONE";
      RSN_MSHR_FULL: return "MSHR_FULL";
      RSN_QUOTA: return "QUOTA";
      RSN_TARGETS_FULL: return "TARGETS_FULL";
      RSN_LINE_BUSY: return "LINE_BUSY";
      RSN_CORRECT_BUSY: return "CORRECT_BUSY";
      RSN_EB_FULL: return "EB_FULL";
      default: return "UNKNOWN";
    endcase
  endfunction

  // level that lets a blocked source go again
  function automatic logic wake_ok(reason_e reason, logic [MSHR_W-1:0] mshr, logic [PART_W-1:0] part,
                                   sbk_wake_t wake);
    case (reason)
      RSN_MSHR_FULL: return wake.mshr_free;
      RSN_QUOTA: return wake.quota_free[part];
      RSN_TARGETS_FULL, RSN_LINE_BUSY: return !wake.mshr_busy[mshr];
      RSN_EB_FULL: return wake.eb_free;
      RSN_CORRECT_BUSY: return wake.correct_free;
      default: return 1'b1;
    endcase
  endfunction

  // memory as the downstream side keeps it: a poisoned word is never written, only marked, and a
  // word loses its mark when a write covers all of its bytes with good data.
  class mem_image;
    data_t   data  [line_t];
    poison_t poison[line_t];

    function data_t read_data(line_t line);
      if (data.exists(line)) return data[line];
      return mem_init(line);
    endfunction

    function poison_t read_poison(line_t line);
      if (poison.exists(line)) return poison[line];
      return '0;
    endfunction

    function void write(line_t line, data_t wdata, strb_t strb, poison_t wpoison);
      data_t   d;
      poison_t p;
      strb_t   s;
      d = read_data(line);
      p = read_poison(line);
      s = strb;
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (wpoison[w] && |strb[w*8+:8]) begin
          s[w*8+:8] = '0;
          p[w] = 1'b1;
        end else if (&strb[w*8+:8]) begin
          p[w] = 1'b0;
        end
      end
      d = merge_bytes(d, wdata, s);
      data[line] = d;
      poison[line] = p;
    endfunction

    function void set_poison(line_t line, poison_t p);
      poison[line] = read_poison(line) | p;
    endfunction
  endclass

  // one line of the modelled cache
  typedef struct packed {
    logic              valid;
    logic              dirty;
    logic              lock;
    logic [PART_W-1:0] owner;
    line_t             line;
    data_t             data;
    poison_t           poison;
    logic [WAY_W-1:0]  rank;
    logic [1:0]        tag_err;
    poison_t           flip1;
    // prefetched flag
    logic              pf;
  } way_t;

  typedef enum int {
    M_ACTIVE,
    M_RESPOND
  } mshr_state_e;

  class exp_c;
    function new();
      data = '0;
      poison = '0;
      resp = RESP_OKAY;
    endfunction

    int          key;
    int unsigned uid;
    bit          is_write;
    bit          due;
    bit          via_eb;
    resp_e       resp;
    data_t       data;
    poison_t     poison;
    int          accept_cycle;
    int          mshr_ref;
  endclass

  class mshr_c;
    function new();
      base = '0;
      base_poison = '0;
      got = '0;
      got_poison = '0;
      wdata = '0;
      wmask = '0;
      whole = '0;
    endfunction

    int          ref_id;
    line_t       line;
    int          part;
    int          dut_idx = -1;
    mshr_state_e state = M_ACTIVE;
    bit          need_fill;
    bit          ar_seen;
    bit          claimed;
    int          claim_eb = -1;
    bit          wait_partial;
    int          partial_eb = -1;
    data_t       base;
    poison_t     base_poison;
    data_t       got;
    poison_t     got_poison;
    int          beats_seen;
    bit          err;
    bit          data_ready;
    data_t       wdata;
    strb_t       wmask;
    // words written whole so far, and per target the words it wrote only in part before that
    poison_t     whole;
    poison_t     tgt_partial[$];
    int          ntargets;
    bit          has_read;
    int          tgt_key[$];
    bit          tgt_write[$];
    bit          tgt_excl[$];
    int          rsp_left;
    int          retire_after = -1;
    int          alloc_cycle;
    int          data_cycle = -1;
    bit          preload;
    // allocated by a prefetch and not yet merged into by a demand
    bit          prefetch;
  endclass

  // MSHRs as the prefetch terms at C saw them: the surely and possibly held entries, and per
  // partition the surely and possibly held prefetch entries
  typedef struct packed {
    int                        busy_min;
    int                        busy_max;
    logic [MAX_PARTS-1:0][7:0] pf_min;
    logic [MAX_PARTS-1:0][7:0] pf_max;
  } pf_snap_t;

  // expected contents of one eviction buffer entry, known when it is reserved
  class eb_exp_c;
    line_t       line;
    eb_kind_e    kind;
    data_t       data;
    strb_t       strb;
    poison_t     poison;
    poison_t     poison_dc;
  endclass

  // The bank's two correction slots as the architecture manual describes them, kept from the
  // outcomes at D. A read or scrub decided at D meets its slot at E two cycles later. Reads hold
  // at most one slot, and a scrub holds the patrol slot from D until E and then until its pass
  // leaves D, so a scrub is refused at D exactly while that slot is held.
  class corr_ref;
    bit          slot_valid [2];
    bit          slot_patrol[2];
    int          slot_set   [2];
    int          slot_way   [2];
    bit          held;
    bit          in_flight;
    // reads and scrubs on their way to E
    int unsigned e_cycle    [$];
    bit          e_patrol   [$];
    int          e_set      [$];
    int          e_way      [$];
    bit          e_found    [$];
    // events of the cycle being stepped
    bit          done_now;
    bit          reserve_now;
    bit          issue_now;
    // statistics
    int unsigned reads_dropped, duplicates, patrol_queued, refusals;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < 2; i++) begin
        slot_valid[i] = 0;
        slot_patrol[i] = 0;
        slot_set[i] = 0;
        slot_way[i] = 0;
      end
      held = 0;
      in_flight = 0;
      e_cycle.delete();
      e_patrol.delete();
      e_set.delete();
      e_way.delete();
      e_found.delete();
      done_now = 0;
      reserve_now = 0;
      issue_now = 0;
    endfunction

    function bit patrol_free();
      for (int i = 0; i < 2; i++) if (slot_valid[i] && slot_patrol[i]) return 0;
      return !held;
    endfunction

    function bit requester_valid();
      return slot_valid[0] && !in_flight;
    endfunction

    function bit idle();
      return !slot_valid[0] && !slot_valid[1] && !held && e_cycle.size() == 0;
    endfunction

    // a port read hit or a scrub of a valid way decided at D, and whether it finds a single error
    function void decided(int s, int w, bit patrol, bit found);
      if (patrol) begin
        if (!patrol_free()) fail($sformatf("scrub of set %0d way %0d accepted while the patrol slot is held", s, w));
        reserve_now = 1;
      end
      e_cycle.push_back(cycle + 2);
      e_patrol.push_back(patrol);
      e_set.push_back(s);
      e_way.push_back(w);
      e_found.push_back(found);
    endfunction

    // a correction pass accepted at D, which must be the head slot's
    function void pass_done(int s, int w);
      if (!slot_valid[0] || !in_flight) fail($sformatf("correction pass for set %0d way %0d with no slot in flight", s, w));
      else if (slot_set[0] != s || slot_way[0] != w)
        fail($sformatf("correction pass for set %0d way %0d, the head slot holds set %0d way %0d", s, w, slot_set[0],
                       slot_way[0]));
      done_now = 1;
    endfunction

    function void issued(int s, int w);
      if (!requester_valid()) fail($sformatf("correction pass for set %0d way %0d issued with no slot waiting", s, w));
      else if (slot_set[0] != s || slot_way[0] != w)
        fail($sformatf("correction pass issued for set %0d way %0d, the head slot holds set %0d way %0d", s, w,
                       slot_set[0], slot_way[0]));
      issue_now = 1;
    endfunction

    // the updates of the cycle being stepped, in the bank's order: the pass leaving D frees the head
    // slot, the request at E takes a slot or ends its hold, and a scrub leaving D holds the slot
    function void cycle_end();
      bit have, dup, read_held;
      int k;
      have = e_cycle.size() != 0 && e_cycle[0] == cycle;
      dup = 0;
      if (have) begin
        for (int i = 0; i < 2; i++) if (slot_valid[i] && slot_set[i] == e_set[0] && slot_way[i] == e_way[0]) dup = 1;
      end
      if (done_now) begin
        slot_valid[0] = slot_valid[1];
        slot_patrol[0] = slot_patrol[1];
        slot_set[0] = slot_set[1];
        slot_way[0] = slot_way[1];
        slot_valid[1] = 0;
        in_flight = 0;
      end
      if (issue_now) in_flight = 1;
      if (have) begin
        trace($sformatf("slots: %s of set %0d way %0d at E, found %0d, duplicate %0d", e_patrol[0] ? "scrub" : "read",
                        e_set[0], e_way[0], e_found[0], dup));
        read_held = 0;
        for (int i = 0; i < 2; i++) if (slot_valid[i] && !slot_patrol[i]) read_held = 1;
        if (e_found[0] && dup) begin
          duplicates++;
        end else if (e_found[0] && !e_patrol[0] && read_held) begin
          reads_dropped++;
        end else if (e_found[0]) begin
          k = slot_valid[0] ? 1 : 0;
          if (slot_valid[k]) begin
            fail($sformatf("no correction slot left for set %0d way %0d", e_set[0], e_way[0]));
          end else begin
            slot_valid[k] = 1;
            slot_patrol[k] = e_patrol[0];
            slot_set[k] = e_set[0];
            slot_way[k] = e_way[0];
            if (e_patrol[0]) patrol_queued++;
          end
        end
        if (e_patrol[0]) held = 0;
        void'(e_cycle.pop_front());
        void'(e_patrol.pop_front());
        void'(e_set.pop_front());
        void'(e_way.pop_front());
        void'(e_found.pop_front());
      end
      if (e_cycle.size() != 0 && e_cycle[0] <= cycle) fail("two reads or scrubs at E in one cycle");
      if (reserve_now) held = 1;
      done_now = 0;
      reserve_now = 0;
      issue_now = 0;
    endfunction
  endclass

  class bank_ref;
    int      bank_bits;
    int      bank_index;
    int      num_ways;
    int      num_mshrs;
    int      num_parts;

    way_t    ways   [SETS_PER_BANK][MAX_WAYS];
    bit      tag_stuck[SETS_PER_BANK];
    mshr_c   mshrs[$];
    exp_c    pending[int];
    mem_image backing;
    eb_exp_c eb_expect[EB_ENTRIES];

    logic [MAX_WAYS-1:0] mask[MAX_PARTS];
    int      quota[MAX_PARTS];

    int      next_ref = 1;
    int      stat_hits, stat_misses, stat_merges, stat_installs, stat_evictions;
    int      stat_bypass_fills, stat_bypass_writes, stat_rejects, stat_failed_excl;
    int      stat_fill_errors, stat_forwards;
    int      stat_poisoned_merges;
    // counter events the bank owes, per partition, per the counter rules of the specification
    int      cnt_hit[MAX_PARTS], cnt_miss[MAX_PARTS], cnt_writeback[MAX_PARTS];
    int      cnt_occ_inc[MAX_PARTS], cnt_occ_dec[MAX_PARTS];
    int      cnt_pf_issued[MAX_PARTS], cnt_pf_useful[MAX_PARTS];
    // prefetch limits as written, the decision awaiting its event, and what became of prefetches
    int      pf_reserve;
    int      pf_mshr_max[MAX_PARTS];
    // a prefetch decided at D, whose allocation the bank reports with its event a cycle later,
    // with the rules that make it drop and those that may
    bit       pf_pending;
    sbk_req_t pf_req;
    int       pf_cycle;
    string    pf_must;
    string    pf_may;
    // bounds of the room that the last prefetch found at C, which makes the one behind it tighter
    bit      pf_room_min, pf_room_max;
    int      stat_pf_issued, stat_pf_dropped, stat_pf_installs, stat_pf_bypass, stat_pf_fill_drops;
    int      stat_pf_useful_merges, stat_pf_useful_hits;
    // the rules that could have dropped the last dropped prefetch
    string   pf_last_drop;
    // engine results the bank owes, in order, each due in the cycle after its decision
    int      eng_due[$];
    int      eng_engine[$];
    bit      eng_pending[$];
    bit      eng_fail[$];
    int      stat_preload_locks, stat_relocations, stat_preload_fails, stat_preload_misses;
    int      stat_releases, stat_cleans, stat_invalidations, stat_scrubs;
    int      stat_engine_rejects[8];
    // set and way of a relocation victim written back while its preload held D
    int      evicted_set = -1;
    int      evicted_way = -1;
    // the mask of the preload's partition at that write-back; a preload whose mask changes at D
    // decides again, and the line written back stays cached and dirty, as the tag row was not written
    logic [MAX_WAYS-1:0] evicted_mask;
    int      reject_count[8];
    // each install: set, way, line; read by the victim tests
    int      install_set[$];
    int      install_way[$];
    line_t   install_line[$];
    line_t   evicted_line[$];

    // wait order, and per partition the last cycles in which its quota was surely free (bit 0 this
    // cycle) and surely held by MSHRs still waiting for their data
    order_ref order;
    corr_ref corr;
    logic [3:0] quota_free_seen[MAX_PARTS];
    logic [3:0] quota_held_seen[MAX_PARTS];

    function new(int num_banks, int bank_index, int num_ways, int num_mshrs, int num_parts);
      this.bank_bits  = $clog2(num_banks);
      this.bank_index = bank_index;
      this.num_ways   = num_ways;
      this.num_mshrs  = num_mshrs;
      this.num_parts  = num_parts;
      backing = new();
      order = new();
      corr = new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        tag_stuck[s]  = 0;
        for (int w = 0; w < MAX_WAYS; w++) begin
          ways[s][w] = '0;
          ways[s][w].rank = WAY_W'(w);
        end
      end
      mshrs.delete();
      pending.delete();
      for (int i = 0; i < EB_ENTRIES; i++) eb_expect[i] = null;
      for (int p = 0; p < MAX_PARTS; p++) begin
        mask[p]  = '1;
        quota[p] = num_mshrs;
        pf_mshr_max[p] = num_mshrs;
      end
      pf_reserve = 0;
      pf_pending = 0;
      order_reset();
      corr.reset();
    endfunction

    function void order_reset();
      order.reset();
      for (int p = 0; p < MAX_PARTS; p++) begin
        quota_free_seen[p] = '1;
        quota_held_seen[p] = '0;
      end
    endfunction

    // Quota levels for the MSHR order, once a cycle before the decision at D. The bank's quota wake
    // level is registered and may rise early for a fill pass on its way to D, so a quota counts as
    // surely free only after three cycles below it counting every MSHR that may still be held, and
    // as surely not free only after four cycles in which MSHRs still waiting for their data fill it.
    function void order_tick();
      int held, waiting_data;
      for (int p = 0; p < MAX_PARTS; p++) begin
        held = count_busy(p, 0);
        waiting_data = 0;
        foreach (mshrs[i]) if (mshrs[i].part == p && mshrs[i].state == M_ACTIVE && !mshrs[i].data_ready) waiting_data++;
        quota_free_seen[p] = {quota_free_seen[p][2:0], held < eff_quota(p)};
        quota_held_seen[p] = {quota_held_seen[p][2:0], waiting_data >= eff_quota(p)};
        order.quota_must[p] = &quota_free_seen[p][2:0];
        order.quota_may[p] = !(&quota_held_seen[p]);
      end
    endfunction

    // address helpers
    function int set_of(line_t line);
      return int'((line >> bank_bits) & 34'hFF);
    endfunction

    function line_t make_line(int unsigned tag, int set);
      return (line_t'(tag) << (bank_bits + SET_W)) | (line_t'(set) << bank_bits) | line_t'(bank_index);
    endfunction

    function logic [MAX_WAYS-1:0] way_bits();
      return MAX_WAYS'((32'h1 << num_ways) - 1);
    endfunction

    function int eff_quota(int part);
      return (quota[part] == 0) ? 1 : quota[part];
    endfunction

    function int find_way(line_t line);
      int s;
      s = set_of(line);
      for (int w = 0; w < num_ways; w++) begin
        if (ways[s][w].valid && ways[s][w].line == line) return w;
      end
      return -1;
    endfunction

    function mshr_c find_active(line_t line);
      foreach (mshrs[i]) begin
        if (mshrs[i].state == M_ACTIVE && mshrs[i].line == line) return mshrs[i];
      end
      return null;
    endfunction

    function mshr_c find_idx(int idx, bit active_only);
      foreach (mshrs[i]) begin
        if (mshrs[i].dut_idx == idx && (!active_only || mshrs[i].state == M_ACTIVE)) begin
          if (mshrs[i].retire_after < 0 || cycle <= mshrs[i].retire_after) return mshrs[i];
        end
      end
      return null;
    endfunction

    function mshr_c find_ref(int ref_id);
      foreach (mshrs[i]) if (mshrs[i].ref_id == ref_id) return mshrs[i];
      return null;
    endfunction

    // an MSHR is surely held until its fill pass; it may still be held until shortly after its
    // last response leaves the bank
    function bit possibly_busy(mshr_c m);
      return m.retire_after < 0 || cycle <= m.retire_after + RETIRE_SLACK;
    endfunction

    function int count_busy(int part, bit surely);
      int n;
      n = 0;
      foreach (mshrs[i]) begin
        if (part >= 0 && mshrs[i].part != part) continue;
        if (surely ? (mshrs[i].state == M_ACTIVE) : possibly_busy(mshrs[i])) n++;
      end
      return n;
    endfunction

    function void bind_idx(mshr_c m, int idx, string where);
      mshr_c other;
      if (m.dut_idx == idx) return;
      if (m.dut_idx >= 0) begin
        fail($sformatf("%s: MSHR of line %h was index %0d, now %0d", where, m.line, m.dut_idx, idx));
        return;
      end
      if (idx >= num_mshrs) fail($sformatf("%s: MSHR index %0d out of range", where, idx));
      // an entry past its fill pass may free before its responses leave the bank's output queue
      foreach (mshrs[i]) begin
        other = mshrs[i];
        if (other != m && other.dut_idx == idx && other.state == M_ACTIVE) begin
          fail($sformatf("%s: MSHR index %0d given to line %h while line %h still waits for its fill pass", where,
                         idx, m.line, other.line));
        end
      end
      foreach (mshrs[i]) begin
        if (mshrs[i] != m && mshrs[i].dut_idx == idx && mshrs[i].state != M_ACTIVE) mshrs[i].dut_idx = -2;
      end
      m.dut_idx = idx;
    endfunction

    function void garbage();
      for (int i = mshrs.size() - 1; i >= 0; i--) begin
        if (mshrs[i].retire_after >= 0 && cycle > mshrs[i].retire_after + 64) mshrs.delete(i);
      end
    endfunction

    // true LRU, rank 0 most recent
    function void touch(int s, int w);
      logic [WAY_W-1:0] r;
      r = ways[s][w].rank;
      for (int x = 0; x < num_ways; x++) begin
        if (ways[s][x].rank < r) ways[s][x].rank++;
      end
      ways[s][w].rank = '0;
    endfunction

    // a prefetch install takes the oldest rank, and the ways older than it move up by one
    function void demote(int s, int w);
      logic [WAY_W-1:0] r;
      r = ways[s][w].rank;
      for (int x = 0; x < num_ways; x++) begin
        if (ways[s][x].rank > r) ways[s][x].rank--;
      end
      ways[s][w].rank = WAY_W'(num_ways - 1);
    endfunction

    // victim of a fill pass, -1 for a bypass
    function int choose_victim(int s, int part);
      logic [MAX_WAYS-1:0] m;
      int best;
      m = mask[part] & way_bits();
      if (m == '0) return -1;
      for (int w = 0; w < num_ways; w++) begin
        if (m[w] && !ways[s][w].valid) return w;
      end
      best = -1;
      for (int w = 0; w < num_ways; w++) begin
        if (m[w] && !ways[s][w].lock) begin
          if (best < 0 || ways[s][w].rank > ways[s][best].rank) best = w;
        end
      end
      return best;
    endfunction

    // a set with an uncorrectable tag entry; single-bit errors are corrected in flight
    function bit set_tag_uncorrectable(int s);
      for (int w = 0; w < num_ways; w++) if (ways[s][w].tag_err == 2) return 1;
      return 0;
    endfunction

    function void drop_uncorrectable(int s, string where);
      for (int w = 0; w < num_ways; w++) begin
        if (ways[s][w].tag_err == 2) begin
          note($sformatf("%s: way %0d of set %0d dropped for its uncorrectable tag (line %h)", where, w, s,
                         ways[s][w].line));
          if (ways[s][w].valid) cnt_occ_dec[ways[s][w].owner]++;
          ways[s][w].valid = 0;
          ways[s][w].lock = 0;
          ways[s][w].tag_err = 0;
        end
      end
    endfunction

    function bit mask_empty(int part);
      return (mask[part] & way_bits()) == '0;
    endfunction

    // expectation helpers
    function exp_c new_expect(tb_req_t t, bit is_write);
      exp_c e;
      int   key;
      key = int'(t.req.port) * RTAGS + int'(t.req.rtag);
      if (pending.exists(key)) fail($sformatf("port %0d rtag %0d accepted twice", t.req.port, t.req.rtag));
      e = new();
      e.key = key;
      e.uid = t.uid;
      e.is_write = is_write;
      e.accept_cycle = cycle;
      e.mshr_ref = -1;
      pending[key] = e;
      return e;
    endfunction

    function resp_e read_resp(bit excl, poison_t p);
      if (&beats_of(p)) return RESP_SLVERR;
      return excl ? RESP_EXOKAY : RESP_OKAY;
    endfunction

    function void expect_no_eb(d_obs_t o, string where);
      if (o.alloc) fail($sformatf("%s: unexpected eviction buffer reservation for line %h", where, o.rec.line));
      if (o.claim) fail($sformatf("%s: unexpected eviction buffer claim of entry %0d", where, o.claim_idx));
    endfunction

    function void reserve_eb(d_obs_t o, line_t line, eb_kind_e kind, bit full, data_t data, strb_t strb,
                             poison_t poison, poison_t poison_dc, string where);
      eb_exp_c x;
      if (!o.alloc) begin
        fail($sformatf("%s: no eviction buffer reservation for line %h", where, line));
        return;
      end
      if (!o.grant_valid) fail($sformatf("%s: reservation without a granted entry", where));
      if (o.rec.line != line) fail($sformatf("%s: reservation for line %h, expected %h", where, o.rec.line, line));
      if (o.rec.kind != kind) fail($sformatf("%s: reservation kind %0d, expected %0d", where, o.rec.kind, kind));
      if (o.rec.full != full) fail($sformatf("%s: reservation full=%0d, expected %0d", where, o.rec.full, full));
      if (eb_expect[o.grant_idx] != null) fail($sformatf("%s: entry %0d reserved twice", where, o.grant_idx));
      x = new();
      x.line = line;
      x.kind = kind;
      x.data = data;
      x.strb = strb;
      x.poison = poison;
      x.poison_dc = poison_dc;
      eb_expect[o.grant_idx] = x;
    endfunction

    // port request accepted at D; returns 0 when it is answered without being performed
    function bit port_accept(tb_req_t t, d_obs_t o);
      sbk_req_t r;
      int       s, w, key;
      bit       is_write;
      mshr_c    m;
      exp_c     e;
      string    where;
      r = t.req;
      s = set_of(r.line);
      w = find_way(r.line);
      m = find_active(r.line);
      is_write = (r.op == OP_WRITE);
      where = $sformatf("port %0d rtag %0d %s line %h", r.port, r.rtag, is_write ? "write" : "read", r.line);
      trace($sformatf("D accept %s part %0d (way %0d, mshr %s)", where, r.part, w, m == null ? "none" : "active"));
      if (r.op != OP_READ && r.op != OP_WRITE) begin
        fail($sformatf("%s: unexpected opcode", where));
        return 1;
      end

      // an uncorrectable tag entry in the set: dropped, and the request answered SLVERR unperformed
      if (set_tag_uncorrectable(s)) begin
        e = new_expect(t, is_write);
        e.due = 1;
        e.resp = RESP_SLVERR;
        e.poison = '1;
        expect_no_eb(o, where);
        drop_uncorrectable(s, where);
        return 0;
      end

      if (w >= 0) cnt_hit[r.part]++;
      else cnt_miss[r.part]++;

      // failed exclusive write: nothing is performed
      if (is_write && r.excl && !o.xmon_hit) begin
        e = new_expect(t, 1);
        e.due = 1;
        e.resp = RESP_OKAY;
        expect_no_eb(o, where);
        stat_failed_excl++;
        return 1;
      end

      if (w >= 0) begin
        stat_hits++;
        expect_no_eb(o, where);
        e = new_expect(t, is_write);
        e.due = 1;
        if (is_write) begin
          // a partial write into a poisoned word is merged, keeps the poison and fails
          bit poisoned_part;
          poisoned_part = |(ways[s][w].poison & touched_words(t.wstrb) & ~full_words(t.wstrb));
          ways[s][w].data = merge_bytes(ways[s][w].data, t.wdata, t.wstrb);
          ways[s][w].poison &= ~full_words(t.wstrb);
          // a partial write rewrites the whole line at E with every single error corrected
          if (|(touched_words(t.wstrb) & ~full_words(t.wstrb))) ways[s][w].flip1 = '0;
          else ways[s][w].flip1 &= ~full_words(t.wstrb);
          ways[s][w].dirty = 1;
          e.resp = poisoned_part ? RESP_SLVERR : r.excl ? RESP_EXOKAY : RESP_OKAY;
        end else begin
          e.data = ways[s][w].data;
          e.poison = ways[s][w].poison;
          e.resp = read_resp(r.excl, e.poison);
          corr.decided(s, w, 0, |ways[s][w].flip1);
        end
        if (ways[s][w].pf) begin
          cnt_pf_useful[ways[s][w].owner]++;
          stat_pf_useful_hits++;
          ways[s][w].pf = 0;
        end
        touch(s, w);
        return 1;
      end

      if (m != null) begin
        stat_merges++;
        expect_no_eb(o, where);
        if (m.prefetch) begin
          cnt_pf_useful[m.part]++;
          stat_pf_useful_merges++;
          m.prefetch = 0;
        end
        if (m.ntargets >= MAX_TARGETS) fail($sformatf("%s: merged into a full target list", where));
        if (is_write && m.has_read) fail($sformatf("%s: write merged behind a read target", where));
        e = new_expect(t, is_write);
        e.mshr_ref = m.ref_id;
        m.ntargets++;
        m.tgt_key.push_back(e.key);
        m.tgt_write.push_back(is_write);
        m.tgt_excl.push_back(r.excl);
        m.rsp_left++;
        if (is_write) begin
          m.tgt_partial.push_back(touched_words(t.wstrb) & ~full_words(t.wstrb) & ~m.whole);
          m.whole |= full_words(t.wstrb);
          m.wdata = merge_bytes(m.wdata, t.wdata, t.wstrb);
          m.wmask |= t.wstrb;
        end else begin
          m.tgt_partial.push_back('0);
          m.has_read = 1;
        end
        return 1;
      end

      // write miss under an empty mask goes downstream on its own
      if (is_write && mask_empty(r.part)) begin
        stat_bypass_writes++;
        if (o.claim) fail($sformatf("%s: bypass write claimed entry %0d", where, o.claim_idx));
        reserve_eb(o, r.line, EB_BYPASS, &t.wstrb, t.wdata, t.wstrb, '0, '0, where);
        if (o.alloc) begin
          if (o.rec.target_valid != 8'h01 || o.rec.targets[0].port != r.port || o.rec.targets[0].rtag != r.rtag)
            fail($sformatf("%s: bypass targets %b port %0d rtag %0d", where, o.rec.target_valid,
                           o.rec.targets[0].port, o.rec.targets[0].rtag));
        end
        backing.write(r.line, t.wdata, t.wstrb, '0);
        e = new_expect(t, 1);
        e.due = 1;
        e.via_eb = 1;
        e.resp = RESP_OKAY;
        return 1;
      end

      // primary miss
      stat_misses++;
      if (count_busy(-1, 1) >= num_mshrs) fail($sformatf("%s: MSHR allocated while all %0d are held", where, num_mshrs));
      if (count_busy(int'(r.part), 1) >= eff_quota(int'(r.part)))
        fail($sformatf("%s: MSHR allocated with partition %0d at its quota %0d", where, r.part, eff_quota(int'(r.part))));
      if (o.alloc) fail($sformatf("%s: primary miss reserved an eviction buffer entry", where));
      m = new();
      m.ref_id = next_ref++;
      m.line = r.line;
      m.part = int'(r.part);
      m.alloc_cycle = cycle;
      m.need_fill = !(is_write && (&t.wstrb));
      m.base = backing.read_data(r.line);
      m.base_poison = backing.read_poison(r.line);
      if (o.eb_hit && o.eb_full) begin
        if (o.claim) begin
          if (o.claim_idx != o.eb_idx) fail($sformatf("%s: claimed entry %0d, newest is %0d", where, o.claim_idx, o.eb_idx));
          m.claimed = 1;
          m.claim_eb = int'(o.claim_idx);
          bind_idx(m, int'(o.claim_mshr), where);
        end else if (m.need_fill) begin
          fail($sformatf("%s: full eviction buffer entry %0d not claimed", where, o.eb_idx));
        end
      end else begin
        if (o.claim) fail($sformatf("%s: claim of entry %0d without a full newest entry", where, o.claim_idx));
        if (o.eb_hit) begin
          m.wait_partial = 1;
          m.partial_eb = int'(o.eb_idx);
        end
      end
      if (!m.need_fill && !m.claimed) begin
        m.data_ready = 1;
        m.data_cycle = cycle;
      end
      e = new_expect(t, is_write);
      e.mshr_ref = m.ref_id;
      m.ntargets = 1;
      m.tgt_key.push_back(e.key);
      m.tgt_write.push_back(is_write);
      m.tgt_excl.push_back(r.excl);
      m.rsp_left = 1;
      if (is_write) begin
        m.tgt_partial.push_back(touched_words(t.wstrb) & ~full_words(t.wstrb));
        m.whole = full_words(t.wstrb);
        m.wdata = t.wdata;
        m.wmask = t.wstrb;
      end else begin
        m.tgt_partial.push_back('0);
        m.has_read = 1;
      end
      mshrs.push_back(m);
      return 1;
    endfunction

    // port request rejected at D: the reason must hold in the model
    function void port_reject(tb_req_t t, reason_e reason, int idx, d_obs_t o);
      sbk_req_t r;
      int       s, w;
      bit       is_write, allocating, ok;
      mshr_c    m;
      r = t.req;
      s = set_of(r.line);
      w = find_way(r.line);
      m = find_active(r.line);
      is_write = (r.op == OP_WRITE);
      stat_rejects++;
      reject_count[reason]++;
      expect_no_eb(o, "rejected request");
      allocating = (w < 0) && (m == null) && !(is_write && mask_empty(r.part)) && !(is_write && r.excl && !o.xmon_hit);
      case (reason)
        RSN_MSHR_FULL: ok = allocating && (count_busy(-1, 0) >= num_mshrs || o.mshr_hidden_may);
        RSN_QUOTA:
        ok = allocating && (count_busy(int'(r.part), 0) >= eff_quota(int'(r.part)) || o.quota_hidden);
        RSN_TARGETS_FULL: ok = (m != null) && m.ntargets >= MAX_TARGETS;
        RSN_LINE_BUSY: ok = (m != null) && ((is_write && m.has_read) || m.data_ready);
        RSN_EB_FULL:
        ok = (w < 0) && (m == null) && is_write && mask_empty(r.part) && (o.eb_busy_may || o.eb_hidden);
        default: ok = 0;
      endcase
      if ((reason == RSN_TARGETS_FULL || reason == RSN_LINE_BUSY) && m != null) begin
        if (m.dut_idx < 0) bind_idx(m, idx, "reject");
        else if (m.dut_idx != idx)
          fail($sformatf("reject %s names MSHR %0d, line %h is in MSHR %0d", reason_name(reason), idx, r.line, m.dut_idx));
      end
      if (!ok) begin
        fail($sformatf("port %0d rtag %0d %s line %h rejected %s, which does not hold (way %0d, mshr %s, targets %0d, busy %0d/%0d, part %0d busy %0d quota %0d)",
                       r.port, r.rtag, is_write ? "write" : "read", r.line, reason_name(reason), w,
                       m == null ? "none" : "active", m == null ? 0 : m.ntargets, count_busy(-1, 0),
                       num_mshrs, r.part, count_busy(int'(r.part), 0), eff_quota(int'(r.part))));
      end else begin
        trace($sformatf("D reject port %0d rtag %0d line %h %s", r.port, r.rtag, r.line, reason_name(reason)));
      end
    endfunction

    function mshr_c fill_entry(sbk_req_t fr, string where);
      mshr_c m;
      m = find_idx(int'(fr.mshr), 1);
      if (m == null) begin
        m = find_active(fr.line);
        if (m != null) bind_idx(m, int'(fr.mshr), where);
      end
      if (m == null) m = find_idx(int'(fr.mshr), 0);
      if (m == null) begin
        fail($sformatf("%s: no MSHR for index %0d line %h", where, fr.mshr, fr.line));
        return null;
      end
      if (m.line != fr.line) fail($sformatf("%s: pass line %h, MSHR %0d holds line %h", where, fr.line, fr.mshr, m.line));
      return m;
    endfunction

    function void final_line(mshr_c m, output data_t d, output poison_t p);
      data_t   base;
      poison_t bp;
      base = m.need_fill ? m.base : '0;
      bp = m.need_fill ? m.base_poison : '0;
      d = merge_bytes(base, m.wdata, m.wmask);
      p = bp & ~m.whole;
    endfunction

    function void respond_all(mshr_c m, data_t d, poison_t p, bit failed, bit writes_via_eb);
      exp_c e;
      for (int i = 0; i < m.tgt_key.size(); i++) begin
        e = pending[m.tgt_key[i]];
        if (e == null) continue;
        e.due = 1;
        if (failed) begin
          e.resp = RESP_SLVERR;
          e.poison = '1;
        end else if (m.tgt_write[i]) begin
          // a partial write into a word the fill brought poisoned fails, unless a write before it
          // in merge order covered the whole word
          if (|(m.tgt_partial[i] & (m.need_fill ? m.base_poison : '0))) begin
            e.resp = RESP_SLVERR;
            stat_poisoned_merges++;
          end else begin
            e.resp = m.tgt_excl[i] ? RESP_EXOKAY : RESP_OKAY;
          end
          // the bench's buffer answers OKAY, or SLVERR for a target marked poisoned
          if (writes_via_eb) begin
            e.via_eb = 1;
            if (e.resp != RESP_SLVERR) e.resp = RESP_OKAY;
            m.rsp_left--;
          end
        end else begin
          e.data = d;
          e.poison = p;
          e.resp = read_resp(m.tgt_excl[i], p);
        end
      end
      if (m.rsp_left == 0) m.retire_after = cycle;
    endfunction

    // A write with every strobe clear still counts, so this looks at the targets, not the strobes.
    function bit has_write(mshr_c m);
      foreach (m.tgt_write[i]) if (m.tgt_write[i]) return 1;
      return 0;
    endfunction

    // fill pass accepted at D
    function void fill_accept(sbk_req_t fr, d_obs_t o);
      mshr_c   m;
      int      s, v;
      data_t   d;
      poison_t p;
      way_t    old;
      string   where;
      where = $sformatf("fill pass MSHR %0d line %h", fr.mshr, fr.line);
      trace($sformatf("%s: request part %0d", where, fr.part));
      m = fill_entry(fr, where);
      if (m == null) return;
      if (m.state != M_ACTIVE) begin
        if (!m.err) fail($sformatf("%s: second fill pass", where));
        expect_no_eb(o, where);
        return;
      end
      if (!m.data_ready) fail($sformatf("%s: pass before the line data arrived", where));
      if (o.claim) fail($sformatf("%s: claim at a fill pass", where));
      s = set_of(m.line);
      final_line(m, d, p);
      drop_uncorrectable(s, where);
      v = choose_victim(s, m.part);
      m.state = M_RESPOND;
      if (m.preload) begin
        expect_result(ENG_LOCK, 0, m.err || v < 0);
        if (m.err || v < 0) stat_preload_fails++;
      end
      if (m.err) begin
        // a preload whose fill failed: nothing installed, merged requests answered SLVERR
        expect_no_eb(o, where);
        respond_all(m, '0, '1, 1, 0);
        return;
      end
      if (v < 0) begin
        stat_bypass_fills++;
        if (m.prefetch) stat_pf_bypass++;
        trace($sformatf("%s: bypass", where));
        if (has_write(m)) begin
          reserve_eb(o, m.line, EB_BYPASS, &m.wmask, d, m.wmask, p & touched_words(m.wmask), '0, where);
          if (o.alloc) check_targets(m, o.rec, where);
          backing.write(m.line, d, m.wmask, p & touched_words(m.wmask));
        end else begin
          expect_no_eb(o, where);
        end
        respond_all(m, d, p, 0, 1);
        return;
      end
      old = ways[s][v];
      if (find_way(m.line) >= 0) fail($sformatf("%s: line already present in way %0d", where, find_way(m.line)));
      cnt_occ_inc[m.part]++;
      if (old.valid) cnt_occ_dec[old.owner]++;
      if (old.valid && old.dirty) begin
        cnt_writeback[old.owner]++;
        reserve_eb(o, old.line, EB_VICTIM, 1, old.data, '1, old.poison, '0, where);
        backing.write(old.line, old.data, '1, old.poison);
        stat_evictions++;
      end else begin
        expect_no_eb(o, where);
      end
      if (old.valid) evicted_line.push_back(old.line);
      if (verbose) begin
        trace($sformatf("%s: way %0d, valid %0d dirty %0d line %h", where, v, old.valid, old.dirty, old.line));
        dump_set(s);
      end
      ways[s][v].valid = 1;
      ways[s][v].dirty = has_write(m);
      ways[s][v].lock = m.preload;
      ways[s][v].owner = PART_W'(m.part);
      ways[s][v].line = m.line;
      ways[s][v].data = d;
      ways[s][v].poison = p;
      ways[s][v].tag_err = '0;
      ways[s][v].flip1 = '0;
      ways[s][v].pf = m.prefetch;
      if (m.prefetch) begin
        demote(s, v);
        stat_pf_installs++;
      end else begin
        touch(s, v);
      end
      stat_installs++;
      install_set.push_back(s);
      install_way.push_back(v);
      install_line.push_back(m.line);
      respond_all(m, d, p, 0, 0);
    endfunction

    function void check_targets(mshr_c m, sbk_eb_alloc_t rec, string where);
      int n;
      n = 0;
      for (int i = 0; i < m.tgt_key.size(); i++) begin
        if (!m.tgt_write[i]) continue;
        if (!rec.target_valid[n] || int'(rec.targets[n].port) * RTAGS + int'(rec.targets[n].rtag) != m.tgt_key[i])
          fail($sformatf("%s: bypass target %0d is port %0d rtag %0d valid %0d", where, n, rec.targets[n].port,
                         rec.targets[n].rtag, rec.target_valid[n]));
        n++;
      end
      for (int i = n; i < MAX_TARGETS; i++) begin
        if (rec.target_valid[i]) fail($sformatf("%s: extra bypass target %0d", where, i));
      end
    endfunction

    function void fill_reject(sbk_req_t fr, reason_e reason, d_obs_t o);
      mshr_c m;
      int    s, v;
      bit    ok;
      m = fill_entry(fr, "fill pass reject");
      stat_rejects++;
      reject_count[reason]++;
      expect_no_eb(o, "rejected fill pass");
      if (m == null) return;
      s = set_of(m.line);
      drop_uncorrectable(s, "rejected fill pass");
      v = choose_victim(s, m.part);
      case (reason)
        RSN_EB_FULL: ok = ((v < 0) ? has_write(m) : (ways[s][v].valid && ways[s][v].dirty)) && (o.eb_busy_may || o.eb_hidden);
        default: ok = 0;
      endcase
      if (!ok) fail($sformatf("fill pass MSHR %0d line %h rejected %s, which does not hold", fr.mshr, m.line,
                              reason_name(reason)));
    endfunction

    // correction pass: the set's tag entries are rewritten, an uncorrectable entry is dropped
    function void correct_accept(sbk_req_t cr, d_obs_t o);
      int s;
      s = set_of(cr.line);
      expect_no_eb(o, "correction pass");
      drop_uncorrectable(s, "correction pass");
      corr.pass_done(s, int'(cr.way));
      for (int w = 0; w < num_ways; w++) ways[s][w].tag_err = 0;
      // the pass rewrites whatever line its way holds at D, so every single error there is gone
      if (int'(cr.way) < num_ways) ways[s][cr.way].flip1 = stuck_words(s, int'(cr.way));
    endfunction

    function void fill_ar(line_t line, int idx);
      mshr_c m;
      m = find_active(line);
      if (m == null) begin
        fail($sformatf("fill read of line %h with no miss outstanding", line));
        return;
      end
      if (m.ar_seen) fail($sformatf("second fill read of line %h", line));
      if (!m.need_fill) fail($sformatf("fill read of line %h after a full-line write miss", line));
      if (m.claimed) fail($sformatf("fill read of line %h after it claimed eviction buffer entry %0d", line, m.claim_eb));
      bind_idx(m, idx, "fill read");
      m.ar_seen = 1;
    endfunction

    function void fill_beat(int idx, int beat, logic [AXI_DATA_W-1:0] data, bit err, logic [1:0] poison, bit last);
      mshr_c m;
      m = null;
      foreach (mshrs[i]) begin
        if (mshrs[i].dut_idx == idx && mshrs[i].state == M_ACTIVE && mshrs[i].ar_seen && !mshrs[i].data_ready)
          m = mshrs[i];
      end
      if (m == null) begin
        fail($sformatf("fill beat for MSHR %0d with no read outstanding", idx));
        return;
      end
      m.got[beat*AXI_DATA_W+:AXI_DATA_W] = data;
      m.got_poison[2*beat+:2] = poison;
      m.err |= err;
      m.beats_seen++;
      if (!last) return;
      m.data_ready = 1;
      m.data_cycle = cycle;
      if (m.err && m.prefetch) begin
        // nothing asked for the line: the entry is freed at once, with no pass and no log
        stat_pf_fill_drops++;
        m.state = M_RESPOND;
        m.retire_after = cycle;
        trace($sformatf("prefetch fill of line %h failed, MSHR %0d freed", m.line, idx));
        return;
      end
      if (m.err && m.preload) begin
        stat_fill_errors++;
        return;
      end
      if (m.err) begin
        stat_fill_errors++;
        m.state = M_RESPOND;
        respond_all(m, '0, '1, 1, 0);
        return;
      end
      if (m.got_poison != m.base_poison)
        fail($sformatf("fill of line %h: poison %b, newest copy has %b", m.line, m.got_poison, m.base_poison));
      if ((m.got & ~word_mask(m.base_poison)) != (m.base & ~word_mask(m.base_poison)))
        fail($sformatf("fill of line %h returned data older than its newest copy (read overtook a write-back)", m.line));
    endfunction

    function void forward(int idx, data_t data, poison_t poison);
      mshr_c m;
      m = null;
      foreach (mshrs[i]) begin
        if (mshrs[i].dut_idx == idx && mshrs[i].state == M_ACTIVE && mshrs[i].claimed && !mshrs[i].data_ready)
          m = mshrs[i];
      end
      if (m == null) begin
        fail($sformatf("forward to MSHR %0d with no claim outstanding", idx));
        return;
      end
      stat_forwards++;
      m.got = data;
      m.got_poison = poison;
      m.data_ready = 1;
      m.data_cycle = cycle;
      if (poison != m.base_poison || (data & ~word_mask(poison)) != (m.base & ~word_mask(poison)))
        fail($sformatf("forward of line %h differs from its newest copy", m.line));
    endfunction

    function void eb_data(int idx, data_t data, strb_t strb, poison_t poison);
      eb_exp_c x;
      data_t   care;
      x = eb_expect[idx];
      if (x == null) begin
        fail($sformatf("eviction buffer data for entry %0d, which expects none", idx));
        return;
      end
      eb_expect[idx] = null;
      // the strobes of a poisoned word may be cleared by the bank or by the master
      if ((strb & ~strb_t'(byte_mask_words(x.poison | x.poison_dc))) != (x.strb & ~strb_t'(byte_mask_words(x.poison | x.poison_dc))))
        fail($sformatf("entry %0d line %h: strobes %h, expected %h", idx, x.line, strb, x.strb));
      if ((poison & ~x.poison_dc) != (x.poison & ~x.poison_dc))
        fail($sformatf("entry %0d line %h: poison %b, expected %b", idx, x.line, poison, x.poison));
      care = byte_mask(x.strb) & ~word_mask(x.poison | x.poison_dc);
      if ((data & care) != (x.data & care)) begin
        for (int w = 0; w < WORDS_PER_LINE; w++) begin
          if ((data[w*64+:64] & care[w*64+:64]) != (x.data[w*64+:64] & care[w*64+:64]))
            fail($sformatf("entry %0d line %h word %0d: %h, expected %h", idx, x.line, w, data[w*64+:64],
                           x.data[w*64+:64]));
        end
      end
    endfunction

    function void eb_complete(int port, int rtag, resp_e resp);
      int   key;
      exp_c e;
      key = port * RTAGS + rtag;
      if (!pending.exists(key)) begin
        fail($sformatf("bypass completion for port %0d rtag %0d, which is not outstanding", port, rtag));
        return;
      end
      e = pending[key];
      if (!e.via_eb || !e.due) fail($sformatf("port %0d rtag %0d completed by the eviction buffer, not expected there", port, rtag));
      if (resp != e.resp) fail($sformatf("bypass completion for port %0d rtag %0d resp %0d, expected %0d", port, rtag, resp, e.resp));
      pending.delete(key);
    endfunction

    // whole-line response from the bank
    function int response(sbk_rsp_t r);
      int      key;
      exp_c    e;
      mshr_c   m;
      data_t   care;
      beats_t  be;
      key = int'(r.port) * RTAGS + int'(r.rtag);
      if (!pending.exists(key)) begin
        fail($sformatf("response port %0d rtag %0d not outstanding", r.port, r.rtag));
        return -1;
      end
      e = pending[key];
      if (!e.due) begin
        fail($sformatf("response port %0d rtag %0d before its line was installed", r.port, r.rtag));
      end
      if (e.via_eb) fail($sformatf("response port %0d rtag %0d from the bank, expected from the eviction buffer", r.port, r.rtag));
      if (r.is_write != e.is_write) fail($sformatf("response port %0d rtag %0d is_write %0d, expected %0d", r.port, r.rtag, r.is_write, e.is_write));
      if (r.resp != e.resp) fail($sformatf("response port %0d rtag %0d resp %0d, expected %0d", r.port, r.rtag, r.resp, e.resp));
      if (!e.is_write) begin
        be = (e.resp == RESP_SLVERR) ? '1 : beats_of(e.poison);
        if (r.beat_err != be) fail($sformatf("response port %0d rtag %0d beat_err %b, expected %b", r.port, r.rtag, r.beat_err, be));
        if (e.resp != RESP_SLVERR) begin
          care = ~word_mask(e.poison);
          for (int w = 0; w < WORDS_PER_LINE; w++) begin
            if ((r.data[w*64+:64] & care[w*64+:64]) != (e.data[w*64+:64] & care[w*64+:64]))
              fail($sformatf("response port %0d rtag %0d word %0d: %h, expected %h", r.port, r.rtag, w,
                             r.data[w*64+:64], e.data[w*64+:64]));
          end
        end
      end
      if (e.mshr_ref >= 0) begin
        m = find_ref(e.mshr_ref);
        if (m != null) begin
          m.rsp_left--;
          if (m.rsp_left == 0 && m.state == M_RESPOND) m.retire_after = cycle;
        end
      end
      pending.delete(key);
      return e.accept_cycle;
    endfunction

    // engine results, each due in the cycle after its decision at D
    function void expect_result(logic [PORT_W-1:0] engine, bit pending, bit failed);
      eng_due.push_back(cycle + 1);
      eng_engine.push_back(int'(engine));
      eng_pending.push_back(pending);
      eng_fail.push_back(failed);
    endfunction

    function void check_result(sbk_eng_rsp_t r);
      if (!r.valid) begin
        if (eng_due.size() != 0 && eng_due[0] < cycle)
          fail($sformatf("engine result due @%0d never came", eng_due[0]));
        while (eng_due.size() != 0 && eng_due[0] < cycle) begin
          void'(eng_due.pop_front());
          void'(eng_engine.pop_front());
          void'(eng_pending.pop_front());
          void'(eng_fail.pop_front());
        end
        return;
      end
      if (eng_due.size() == 0 || eng_due[0] != cycle) begin
        fail($sformatf("engine result (engine %0d pending %0d fail %0d) not expected", r.engine, r.pending, r.fail));
        return;
      end
      if (int'(r.engine) != eng_engine[0] || r.pending != eng_pending[0] || r.fail != eng_fail[0])
        fail($sformatf("engine result engine %0d pending %0d fail %0d, expected %0d %0d %0d", r.engine, r.pending,
                       r.fail, eng_engine[0], eng_pending[0], eng_fail[0]));
      void'(eng_due.pop_front());
      void'(eng_engine.pop_front());
      void'(eng_pending.pop_front());
      void'(eng_fail.pop_front());
    endfunction

    function int preloads_waiting();
      int n;
      n = 0;
      foreach (mshrs[i]) if (mshrs[i].preload && mshrs[i].state == M_ACTIVE) n++;
      return n;
    endfunction

    // miss entry of a preload: fetched like a read miss, with no target
    function void preload_miss(sbk_req_t r, d_obs_t o, string where);
      mshr_c m;
      if (count_busy(-1, 1) >= num_mshrs) fail($sformatf("%s: MSHR allocated while all %0d are held", where, num_mshrs));
      if (count_busy(int'(r.part), 1) >= eff_quota(int'(r.part)))
        fail($sformatf("%s: MSHR allocated with partition %0d at its quota", where, r.part));
      if (o.alloc) fail($sformatf("%s: preload miss reserved an eviction buffer entry", where));
      m = new();
      m.ref_id = next_ref++;
      m.line = r.line;
      m.part = int'(r.part);
      m.alloc_cycle = cycle;
      m.need_fill = 1;
      m.preload = 1;
      m.base = backing.read_data(r.line);
      m.base_poison = backing.read_poison(r.line);
      if (o.eb_hit && o.eb_full) begin
        if (!o.claim) fail($sformatf("%s: full eviction buffer entry %0d not claimed", where, o.eb_idx));
        else begin
          if (o.claim_idx != o.eb_idx) fail($sformatf("%s: claimed entry %0d, newest is %0d", where, o.claim_idx, o.eb_idx));
          m.claimed = 1;
          m.claim_eb = int'(o.claim_idx);
          bind_idx(m, int'(o.claim_mshr), where);
        end
      end else begin
        if (o.claim) fail($sformatf("%s: claim of entry %0d without a full newest entry", where, o.claim_idx));
        if (o.eb_hit) begin
          m.wait_partial = 1;
          m.partial_eb = int'(o.eb_idx);
        end
      end
      m.ntargets = 0;
      m.rsp_left = 0;
      mshrs.push_back(m);
      stat_preload_misses++;
    endfunction

    // prefetches

    function pf_snap_t pf_snapshot();
      pf_snap_t snap;
      snap.busy_min = count_busy(-1, 1);
      snap.busy_max = count_busy(-1, 0);
      snap.pf_min = '0;
      snap.pf_max = '0;
      foreach (mshrs[i]) begin
        if (!mshrs[i].prefetch) continue;
        if (mshrs[i].state == M_ACTIVE) snap.pf_min[mshrs[i].part] += 8'd1;
        if (possibly_busy(mshrs[i])) snap.pf_max[mshrs[i].part] += 8'd1;
      end
      return snap;
    endfunction

    function string pf_why(string list, string reason);
      return (list == "") ? reason : {list, ", ", reason};
    endfunction

    // A prefetch at D, against the rules of the specification. The terms formed at C saw the MSHRs
    // of the cycle before (snap), tested one entry tighter when the request decided then could
    // allocate (tight_min and tight_max bound that flag), and the bench cannot see every hold of
    // the set, so some drops are only possible ones. near_set tells that a decision of the last
    // few cycles was on the same set.
    function void pf_decide(sbk_req_t r, d_obs_t o, pf_snap_t snap, int tight_min, int tight_max, bit near_set);
      int s, w, part, limit, pf_low, pf_high;
      bit bad, corr;
      mshr_c m;
      string where, must, may, held;
      s = set_of(r.line);
      part = int'(r.part);
      where = $sformatf("prefetch line %h part %0d", r.line, part);
      if (pf_pending) fail($sformatf("%s: decided while the prefetch of line %h awaits its event", where,
                                           pf_req.line));
      pf_pending = 1;
      pf_req = r;
      pf_cycle = cycle;
      if (r.op != OP_PREFETCH) fail($sformatf("%s: opcode %0d", where, r.op));
      expect_no_eb(o, where);

      must = "";
      may = "";
      bad = set_tag_uncorrectable(s);
      corr = 0;
      for (int x = 0; x < num_ways; x++) if (ways[s][x].tag_err == 1) corr = 1;
      if (bad) must = pf_why(must, "uncorrectable tag");
      if (corr) may = pf_why(may, "tag syndrome");
      drop_uncorrectable(s, where);
      w = find_way(r.line);
      m = find_active(r.line);
      if (w >= 0) must = pf_why(must, $sformatf("line in way %0d", w));
      if (m != null) must = pf_why(must, "miss entry of the line");
      if (o.eb_hit) must = pf_why(must, "eviction buffer entry of the line");
      if (choose_victim(s, part) < 0) begin
        if (near_set) may = pf_why(may, "no victim candidate");
        else must = pf_why(must, "no victim candidate");
      end
      if (near_set) may = pf_why(may, "set held");

      // more than PF_RESERVE free entries, after the request ahead may have taken one
      held = $sformatf("(held %0d..%0d)", snap.busy_min, snap.busy_max);
      if (num_mshrs - snap.busy_min - tight_min <= pf_reserve || num_mshrs - count_busy(-1, 1) - 1 < pf_reserve)
        must = pf_why(must, $sformatf("reserve %0d %s", pf_reserve, held));
      if (num_mshrs - snap.busy_max - tight_max <= pf_reserve)
        may = pf_why(may, $sformatf("reserve %0d %s", pf_reserve, held));
      limit = pf_mshr_max[part];
      pf_low = int'(snap.pf_min[part]);
      pf_high = int'(snap.pf_max[part]);
      held = $sformatf("(prefetch entries %0d..%0d)", pf_low, pf_high);
      if (pf_low + tight_min >= limit || count_pf(part) + 1 > limit)
        must = pf_why(must, $sformatf("prefetch limit %0d %s", limit, held));
      if (pf_high + tight_max >= limit) may = pf_why(may, $sformatf("prefetch limit %0d %s", limit, held));

      // waiters and the quota, as the wait order gates them
      if (order.mshr_hidden_must(int'(SRC_PREFETCH))) must = pf_why(must, "MSHR waiter");
      if (order.mshr_hidden_may(int'(SRC_PREFETCH))) may = pf_why(may, "MSHR waiter");
      if (order.quota_hidden(int'(SRC_PREFETCH), part)) must = pf_why(must, "quota waiter");
      if (count_busy(part, 1) >= eff_quota(part)) must = pf_why(must, "quota");
      if (count_busy(part, 0) >= eff_quota(part)) may = pf_why(may, "quota");
      if (count_busy(-1, 1) >= num_mshrs) must = pf_why(must, "no free MSHR");
      if (count_busy(-1, 0) >= num_mshrs) may = pf_why(may, "no free MSHR");
      pf_must = must;
      pf_may = may;
      pf_room_min = num_mshrs - snap.busy_max - tight_max > pf_reserve && pf_high + tight_max < limit;
      pf_room_max = num_mshrs - snap.busy_min - tight_min > pf_reserve && pf_low + tight_min < limit;
    endfunction

    function int count_pf(int part);
      int n;
      n = 0;
      foreach (mshrs[i]) if (mshrs[i].prefetch && mshrs[i].part == part && mshrs[i].state == M_ACTIVE) n++;
      return n;
    endfunction

    // the event of the prefetch decided a cycle ago: an allocation becomes a miss entry with no target
    function void pf_resolve(bit issued, logic [PART_W-1:0] issued_part);
      mshr_c m;
      string where;
      if (!pf_pending) begin
        if (issued) fail($sformatf("prefetch issued event for partition %0d with no prefetch decided", issued_part));
        return;
      end
      pf_pending = 0;
      where = $sformatf("prefetch line %h part %0d decided @%0d", pf_req.line, pf_req.part,
                        pf_cycle);
      if (!issued) begin
        stat_pf_dropped++;
        pf_last_drop = (pf_must != "") ? pf_must : (pf_may != "") ? {"possibly ", pf_may} : "";
        if (pf_last_drop == "") fail($sformatf("%s: dropped, with none of the drop rules holding", where));
        else trace($sformatf("%s: dropped (%s)", where, pf_last_drop));
        return;
      end
      if (pf_must != "") fail($sformatf("%s: allocated an MSHR although %s", where, pf_must));
      if (issued_part != pf_req.part)
        fail($sformatf("%s: issued event for partition %0d", where, issued_part));
      stat_pf_issued++;
      cnt_pf_issued[pf_req.part]++;
      m = new();
      m.ref_id = next_ref++;
      m.line = pf_req.line;
      m.part = int'(pf_req.part);
      m.alloc_cycle = pf_cycle;
      m.need_fill = 1;
      m.prefetch = 1;
      m.base = backing.read_data(m.line);
      m.base_poison = backing.read_poison(m.line);
      m.ntargets = 0;
      m.rsp_left = 0;
      mshrs.push_back(m);
      trace($sformatf("%s: allocated", where));
    endfunction

    function int prefetches_waiting();
      int n;
      n = 0;
      foreach (mshrs[i]) if (mshrs[i].prefetch && mshrs[i].state == M_ACTIVE) n++;
      return n;
    endfunction

    // the way a maintenance or scrub request acts on, -1 for none
    function int engine_way(sbk_req_t r);
      int s, w;
      s = set_of(r.line);
      if (r.op == OP_SCRUB || r.scope != SCOPE_LINE) begin
        w = int'(r.way);
        if (w >= num_ways || !ways[s][w].valid) return -1;
        if (r.op != OP_SCRUB && r.scope == SCOPE_PART && ways[s][w].owner != r.part) return -1;
        return w;
      end
      return find_way(r.line);
    endfunction

    // release: the released ways take the oldest ranks, both groups keep their order
    function void release_ranks(int s, logic [MAX_WAYS-1:0] rel);
      logic [WAY_W-1:0] old_rank[MAX_WAYS];
      int kept, n;
      kept = 0;
      for (int w = 0; w < num_ways; w++) begin
        old_rank[w] = ways[s][w].rank;
        if (!rel[w]) kept++;
      end
      for (int w = 0; w < num_ways; w++) begin
        n = 0;
        for (int x = 0; x < num_ways; x++) if (rel[x] == rel[w] && old_rank[x] < old_rank[w]) n++;
        ways[s][w].rank = WAY_W'(rel[w] ? kept + n : n);
      end
    endfunction

    // relocation victim written back while the preload holds D
    function void reloc_evict(sbk_req_t r, d_obs_t o);
      int s, w, v;
      way_t old;
      string where;
      where = $sformatf("preload line %h relocation victim", r.line);
      if (evicted_set >= 0) ways[evicted_set][evicted_way].dirty = 1;
      s = set_of(r.line);
      drop_uncorrectable(s, where);
      w = find_way(r.line);
      v = choose_victim(s, int'(r.part));
      if (r.op != OP_PRELOAD || w < 0 || mask[r.part][w] || (ways[s][w].lock && ways[s][w].owner != r.part) ||
          v < 0 || !ways[s][v].valid || !ways[s][v].dirty) begin
        fail($sformatf("%s: write-back at D, which is not a relocation with a dirty victim (way %0d victim %0d)", where,
                       w, v));
        expect_no_eb(o, where);
        return;
      end
      old = ways[s][v];
      cnt_writeback[old.owner]++;
      reserve_eb(o, old.line, EB_VICTIM, 1, old.data, '1, old.poison, '0, where);
      backing.write(old.line, old.data, '1, old.poison);
      stat_evictions++;
      ways[s][v].dirty = 0;
      evicted_set = s;
      evicted_way = v;
      evicted_mask = mask[r.part];
    endfunction

    function void eng_accept(sbk_req_t r, d_obs_t o);
      int s, w, v;
      logic [WAY_W-1:0] victim_rank;
      mshr_c m;
      bit failed;
      logic [MAX_WAYS-1:0] rel;
      string where;
      where = $sformatf("engine %0d op %0d line %h part %0d way %0d", r.port, r.op, r.line, r.part, r.way);
      s = set_of(r.line);
      drop_uncorrectable(s, where);
      failed = 0;
      case (r.op)
        OP_PRELOAD: begin
          w = find_way(r.line);
          m = find_active(r.line);
          if (w < 0) begin
            if (m != null) fail($sformatf("%s: accepted with a miss entry in flight", where));
            preload_miss(r, o, where);
            expect_result(r.port, 1, 0);
            evicted_set = -1;
            return;
          end
          if (evicted_set >= 0 && evicted_mask != mask[r.part]) begin
            ways[evicted_set][evicted_way].dirty = 1;
            evicted_set = -1;
          end
          if (ways[s][w].lock && ways[s][w].owner != r.part) begin
            failed = 1;
          end else if (mask[r.part][w]) begin
            if (ways[s][w].owner != r.part) begin
              cnt_occ_inc[r.part]++;
              cnt_occ_dec[ways[s][w].owner]++;
            end
            ways[s][w].lock = 1;
            ways[s][w].owner = r.part;
            touch(s, w);
            stat_preload_locks++;
          end else begin
            v = choose_victim(s, int'(r.part));
            if (v < 0) begin
              failed = 1;
            end else begin
              if (ways[s][v].valid && ways[s][v].dirty)
                fail($sformatf("%s: relocation over dirty way %0d without its write-back", where, v));
              if (evicted_set >= 0 && evicted_mask == mask[r.part] && (evicted_set != s || evicted_way != v))
                fail($sformatf("%s: relocation into way %0d, the victim written back was way %0d", where, v, evicted_way));
              cnt_occ_dec[ways[s][w].owner]++;
              if (ways[s][v].valid) cnt_occ_dec[ways[s][v].owner]++;
              cnt_occ_inc[r.part]++;
              victim_rank = ways[s][v].rank;
              ways[s][v] = ways[s][w];
              ways[s][v].lock = 1;
              ways[s][v].owner = r.part;
              ways[s][v].flip1 = '0;
              ways[s][v].tag_err = 0;
              ways[s][v].rank = victim_rank;
              ways[s][w].valid = 0;
              ways[s][w].dirty = 0;
              ways[s][w].lock = 0;
              ways[s][w].flip1 = '0;
              ways[s][w].poison = '0;
              touch(s, v);
              stat_relocations++;
            end
          end
          if (failed) stat_preload_fails++;
          if (evicted_set >= 0 && evicted_mask == mask[r.part] && failed) fail($sformatf("%s: victim written back, then the preload failed", where));
          evicted_set = -1;
          expect_no_eb(o, where);
          expect_result(r.port, 0, failed);
        end
        OP_RELEASE: begin
          rel = '0;
          for (int x = 0; x < num_ways; x++) begin
            if (ways[s][x].valid && ways[s][x].lock && ways[s][x].owner == r.part) begin
              rel[x] = 1;
              ways[s][x].lock = 0;
            end
          end
          if (rel != '0) release_ranks(s, rel);
          stat_releases++;
          expect_no_eb(o, where);
          expect_result(r.port, 0, 0);
        end
        OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL: begin
          if (r.scope == SCOPE_LINE && find_active(r.line) != null)
            fail($sformatf("%s: accepted with a miss entry in flight", where));
          w = engine_way(r);
          if (w >= 0 && r.op != OP_INVAL && ways[s][w].dirty) begin
            cnt_writeback[ways[s][w].owner]++;
            reserve_eb(o, ways[s][w].line, EB_CLEAN, 1, ways[s][w].data, '1, ways[s][w].poison, '0, where);
            backing.write(ways[s][w].line, ways[s][w].data, '1, ways[s][w].poison);
            ways[s][w].dirty = 0;
            stat_cleans++;
          end else begin
            expect_no_eb(o, where);
          end
          if (w >= 0 && r.op != OP_CLEAN) begin
            cnt_occ_dec[ways[s][w].owner]++;
            ways[s][w].valid = 0;
            ways[s][w].dirty = 0;
            ways[s][w].lock = 0;
            ways[s][w].flip1 = '0;
            ways[s][w].poison = '0;
            stat_invalidations++;
          end
          expect_result(r.port, 0, 0);
        end
        OP_SCRUB: begin
          expect_no_eb(o, where);
          w = engine_way(r);
          if (w >= 0) corr.decided(s, w, 1, |ways[s][w].flip1);
          else if (!corr.patrol_free()) fail($sformatf("%s: accepted while the patrol slot is held", where));
          stat_scrubs++;
          expect_result(r.port, 0, 0);
        end
        default: fail($sformatf("%s: unexpected engine opcode", where));
      endcase
    endfunction

    function void eng_reject(sbk_req_t r, reason_e reason, int idx, d_obs_t o);
      int s, w, v;
      mshr_c m;
      bit ok;
      string where;
      where = $sformatf("engine %0d op %0d line %h part %0d", r.port, r.op, r.line, r.part);
      s = set_of(r.line);
      stat_rejects++;
      reject_count[reason]++;
      expect_no_eb(o, where);
      drop_uncorrectable(s, where);
      w = find_way(r.line);
      m = find_active(r.line);
      ok = 0;
      case (reason)
        RSN_LINE_BUSY: ok = (r.op == OP_PRELOAD || (r.scope == SCOPE_LINE && r.op inside {OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL}))
                            && w < 0 && m != null;
        RSN_CORRECT_BUSY: begin
          ok = r.op == OP_SCRUB && !corr.patrol_free();
          corr.refusals++;
        end
        RSN_QUOTA: ok = r.op == OP_PRELOAD && w < 0 && m == null
                        && (count_busy(int'(r.part), 0) >= eff_quota(int'(r.part)) || o.quota_hidden);
        RSN_MSHR_FULL: ok = r.op == OP_PRELOAD && w < 0 && m == null && (count_busy(-1, 0) >= num_mshrs || o.mshr_hidden_may);
        RSN_EB_FULL: begin
          if (r.op == OP_PRELOAD) begin
            v = choose_victim(s, int'(r.part));
            ok = w >= 0 && !mask[r.part][w] && !(ways[s][w].lock && ways[s][w].owner != r.part) && v >= 0 &&
                 ways[s][v].valid && ways[s][v].dirty;
          end else begin
            w = engine_way(r);
            ok = r.op inside {OP_CLEAN, OP_CLEAN_INVAL} && w >= 0 && ways[s][w].dirty;
          end
          ok = ok && (o.eb_busy_may || o.eb_hidden);
        end
        default: ok = 0;
      endcase
      if (reason == RSN_LINE_BUSY && m != null) begin
        if (m.dut_idx < 0) bind_idx(m, idx, where);
        else if (m.dut_idx != idx) fail($sformatf("%s: LINE_BUSY names MSHR %0d, the line is in MSHR %0d", where, idx, m.dut_idx));
      end
      if (evicted_set >= 0) fail($sformatf("%s: rejected after its victim was written back", where));
      if (r.op == OP_PRELOAD) stat_engine_rejects[reason]++;
      if (!ok) fail($sformatf("%s: rejected %s, which does not hold", where, reason_name(reason)));
    endfunction

    function void end_check();
      exp_c e;
      foreach (pending[k]) begin
        e = pending[k];
        fail($sformatf("port %0d rtag %0d never answered (%s, accepted @%0d, due %0d)", k / RTAGS, k % RTAGS,
                       e.is_write ? "write" : "read", e.accept_cycle, e.due));
      end
      foreach (mshrs[i]) begin
        if (mshrs[i].state == M_ACTIVE)
          fail($sformatf("MSHR for line %h never made its fill pass (data %0d)", mshrs[i].line, mshrs[i].data_ready));
      end
      if (eng_due.size() != 0) fail($sformatf("%0d engine results never came", eng_due.size()));
      for (int i = 0; i < EB_ENTRIES; i++) begin
        if (eb_expect[i] != null) fail($sformatf("eviction buffer entry %0d never got its data", i));
      end
    endfunction

    // fault injection bookkeeping
    function void inject_tag(int s, int w, int kind);
      ways[s][w].tag_err = 2'(kind);
    endfunction

    // words of a way whose stored bit is stuck against the data, which stay in error whatever a
    // correction pass writes; kept only for a way that is read and never written while stuck
    poison_t stuck1[int];

    function void stick_data(int s, int w, int word);
      poison_t words;
      words = stuck1.exists(s * MAX_WAYS + w) ? stuck1[s * MAX_WAYS + w] : '0;
      words[word] = 1'b1;
      stuck1[s * MAX_WAYS + w] = words;
      ways[s][w].flip1[word] = 1'b1;
    endfunction

    // the stuck bits are released; the words keep their error until a pass rewrites them
    function void unstick_data();
      stuck1.delete();
    endfunction

    function poison_t stuck_words(int s, int w);
      return stuck1.exists(s * MAX_WAYS + w) ? stuck1[s * MAX_WAYS + w] : '0;
    endfunction

    function void inject_data(int s, int w, int word, int nbits);
      if (!ways[s][w].valid) return;
      if (nbits >= 2) ways[s][w].poison[word] = 1'b1;
      else ways[s][w].flip1[word] = 1'b1;
    endfunction

    // a fault can be placed only on a word or tag entry that holds none yet
    function bit data_fault_free(int s, int w, int word);
      return ways[s][w].valid && !ways[s][w].poison[word] && !ways[s][w].flip1[word];
    endfunction

    function bit tag_fault_free(int s);
      for (int w = 0; w < num_ways; w++) if (ways[s][w].tag_err != 0) return 0;
      return 1;
    endfunction

    function void dump_set(int s);
      string txt;
      txt = "";
      for (int w = 0; w < num_ways; w++)
        txt = {txt, $sformatf(" %0d:%s%s%0d", w, ways[s][w].valid ? "" : "-", ways[s][w].dirty ? "*" : "", ways[s][w].rank)};
      $display("      set %0d ways (way:rank, - invalid, * dirty)%s", s, txt);
    endfunction

    function void report();
      $display("model: hits %0d misses %0d merges %0d installs %0d dirty evictions %0d bypass fills %0d bypass writes %0d",
               stat_hits, stat_misses, stat_merges, stat_installs, stat_evictions, stat_bypass_fills, stat_bypass_writes);
      $display("model: forwards %0d fill errors %0d failed exclusive %0d rejects %0d (mshr %0d quota %0d targets %0d busy %0d correction %0d eb %0d)",
               stat_forwards, stat_fill_errors, stat_failed_excl, stat_rejects, reject_count[RSN_MSHR_FULL],
               reject_count[RSN_QUOTA], reject_count[RSN_TARGETS_FULL], reject_count[RSN_LINE_BUSY],
               reject_count[RSN_CORRECT_BUSY], reject_count[RSN_EB_FULL]);
      $display("model: preload locks %0d relocations %0d misses %0d fails %0d; releases %0d cleans %0d invalidations %0d scrubs %0d",
               stat_preload_locks, stat_relocations, stat_preload_misses, stat_preload_fails, stat_releases, stat_cleans,
               stat_invalidations, stat_scrubs);
      $display("model: prefetches issued %0d dropped %0d installed %0d bypassed %0d failed fills %0d; useful merges %0d hits %0d",
               stat_pf_issued, stat_pf_dropped, stat_pf_installs, stat_pf_bypass, stat_pf_fill_drops,
               stat_pf_useful_merges, stat_pf_useful_hits);
    endfunction
  endclass

  // the one model of the run, shared by the neighbour models and the tests
  bank_ref model;

  // RAM wrappers of the design, registered by the bound probes at time zero
  string ram_path[$];
  int    ram_depth[$];
  int    ram_width[$];

  // stored-bit faults, carried out by the probe of RAM ram on the next falling edge
  typedef enum int {
    RAM_FLIP,
    RAM_STICK,
    RAM_UNSTICK,
    RAM_READ
  } ram_op_e;

  typedef struct packed {
    ram_op_e op;
    int      ram;
    int      row;
    int      bit_index;
    int      value;
  } ram_req_t;

  ram_req_t ram_q[$];
  logic [1023:0] ram_row;
  bit ram_row_valid;

endpackage
