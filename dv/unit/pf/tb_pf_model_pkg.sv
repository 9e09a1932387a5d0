package tb_pf_model_pkg;
  import sbk_pkg::*;

  localparam int unsigned COUNT_MAX = 24'hFF_FFFF;

  typedef struct {
    bit              valid;
    longint unsigned page;
    int unsigned     part;
    int              last;
    int              stride;
    int              conf;
    int              furthest;
    longint unsigned trained;
  } entry_t;

  typedef struct {
    longint unsigned line;
    int unsigned     part;
    int unsigned     port;
  } line_t;

  // one cycle of the unit's inputs
  typedef struct {
    bit                            rst_n;
    sbk_pf_train_t [NUM_PORTS-1:0] train;
    sbk_perf_evt_t [MAX_BANKS-1:0] perf;
    bit                            epoch_end;
    bit                            cnt_clear;
    bit                            enable;
    int unsigned                   high;
    int unsigned                   low;
    int unsigned                   min_level[MAX_PARTS];
    int unsigned                   max_level[MAX_PARTS];
    bit                            issue[MAX_BANKS];
  } inputs_t;

  // what one trigger formed, for the directed checks
  typedef struct {
    int unsigned     port;
    int unsigned     part;
    longint unsigned line;
    int unsigned     level;
    int              lines[$];
  } trigger_t;

  function automatic int unsigned distance(int unsigned level);
    case (level)
      1: return 2;
      2: return 4;
      3: return 8;
      4: return 16;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned degree(int unsigned level);
    case (level)
      1, 2: return 1;
      3: return 2;
      4: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned effective_threshold(int unsigned value);
    return value > 16 ? 16 : value;
  endfunction

  // the level after an epoch end, before the range
  function automatic int unsigned epoch_step(int unsigned level, int unsigned triggers,
                                             int unsigned issued, int unsigned useful,
                                             int unsigned high, int unsigned low);
    longint unsigned u16;
    u16 = longint'(useful) * 16;
    if (level == 0) return triggers >= 16 ? 1 : 0;
    if (triggers < 16 || u16 < longint'(issued) * effective_threshold(low)) return level - 1;
    if (issued >= 16 && u16 >= longint'(issued) * effective_threshold(high))
      return level < PF_TOP_LEVEL ? level + 1 : PF_TOP_LEVEL;
    return level;
  endfunction

  function automatic int unsigned clamp_level(int unsigned level, int unsigned min_level,
                                              int unsigned max_level);
    int unsigned top, bottom;
    top = max_level > PF_TOP_LEVEL ? PF_TOP_LEVEL : max_level;
    bottom = min_level > PF_TOP_LEVEL ? PF_TOP_LEVEL : min_level;
    if (bottom > top) bottom = top;
    if (level < bottom) return bottom;
    if (level > top) return top;
    return level;
  endfunction

  class pf_model;
    int unsigned banks;
    int unsigned parts;
    int unsigned streams;
    int unsigned bank_bits;

    // boundary registers
    sbk_pf_train_t   train_r    [NUM_PORTS];
    sbk_perf_evt_t   perf_r     [MAX_BANKS];
    bit              epoch_end_r;
    bit              cnt_clear_r;

    entry_t          entries     [NUM_PORTS] [PF_MAX_STREAMS];
    longint unsigned train_count;
    // lines still owed by each port's last trigger, and the entry that owes them
    line_t           owed       [NUM_PORTS] [$];
    int              owed_entry [NUM_PORTS];
    line_t           candidates [NUM_PORTS] [$];
    int unsigned     pointer    [MAX_BANKS];
    line_t           queue      [MAX_BANKS] [$];
    longint unsigned filter     [MAX_BANKS] [$];

    int unsigned     level      [MAX_PARTS];
    int unsigned     triggers   [MAX_PARTS];
    int unsigned     issued     [MAX_PARTS];
    int unsigned     useful     [MAX_PARTS];
    bit [31:0]       issued_sw  [MAX_PARTS];
    bit [31:0]       useful_sw  [MAX_PARTS];

    // statistics for the tests
    int unsigned     trigger_total;
    int unsigned     sent_total;
    int unsigned     entered_total;
    int unsigned     full_drops;
    int unsigned     filter_drops;
    int unsigned     matched;
    int unsigned     repeats;
    int unsigned     stride_changes;
    int unsigned     takeovers;
    int unsigned     invalid_fills;
    int unsigned     replacements;
    int unsigned     lists_ended;
    int unsigned     lists_replaced;
    int unsigned     lists_kept;
    int unsigned     waits_full;
    int unsigned     ports_into_bank[MAX_BANKS][NUM_PORTS];
    int unsigned     level_rises;
    int unsigned     level_falls;
    int unsigned     level_clamps;
    int unsigned     saturated_adds;
    int unsigned     cleared_events;
    int unsigned     epoch_end_events;
    int unsigned     most_events_in_cycle;
    bit              log_triggers;
    bit              trace;
    trigger_t        trigger_log[$];

    function new(int unsigned banks, int unsigned parts, int unsigned streams);
      this.banks = banks;
      this.parts = parts;
      this.streams = streams;
      bank_bits = $clog2(banks);
      reset();
    endfunction

    function void reset();
      foreach (train_r[p]) train_r[p] = '0;
      foreach (perf_r[b]) perf_r[b] = '0;
      epoch_end_r = 0;
      cnt_clear_r = 0;
      foreach (entries[p, k]) entries[p][k] = '{default: 0};
      train_count = 0;
      foreach (owed[p]) begin
        owed[p].delete();
        owed_entry[p] = -1;
        candidates[p].delete();
      end
      foreach (pointer[b]) begin
        pointer[b] = 0;
        queue[b].delete();
        filter[b].delete();
      end
      foreach (level[q]) begin
        level[q] = 0;
        triggers[q] = 0;
        issued[q] = 0;
        useful[q] = 0;
        issued_sw[q] = 0;
        useful_sw[q] = 0;
      end
    endfunction

    function int unsigned bank_of(longint unsigned line);
      return banks == 1 ? 0 : int'(line % banks);
    endfunction

    // training of one port's registered record, returns the entry
    function int train(int unsigned p, longint unsigned line, int unsigned q, output bit trigger);
      longint unsigned page;
      int index, d, e;
      page = line >> PF_INDEX_W;
      index = int'(line % PF_PAGE_LINES);
      e = -1;
      for (int k = 0; k < streams; k++) begin
        if (e < 0 && entries[p][k].valid && entries[p][k].page == page && entries[p][k].part == q) e = k;
      end
      if (e >= 0) begin
        matched++;
        d = index - entries[p][e].last;
        if (d == 0) begin
          repeats++;
        end else if (d == entries[p][e].stride) begin
          if (entries[p][e].conf < 3) entries[p][e].conf++;
        end else begin
          stride_changes++;
          entries[p][e].stride = d;
          entries[p][e].conf = 0;
          entries[p][e].furthest = index;
        end
        entries[p][e].last = index;
      end else begin
        for (int k = 0; k < streams; k++) begin
          if (e < 0 && entries[p][k].valid && entries[p][k].part == q && entries[p][k].stride != 0 &&
              longint'(entries[p][k].page) * longint'(PF_PAGE_LINES) + longint'(entries[p][k].last) +
              longint'(entries[p][k].stride) == longint'(line)) e = k;
        end
        if (e >= 0) begin
          takeovers++;
          entries[p][e].page = page;
          if (entries[p][e].conf < 3) entries[p][e].conf++;
          entries[p][e].last = index;
          entries[p][e].furthest = index;
        end else begin
          for (int k = 0; k < streams; k++) begin
            if (e < 0 && !entries[p][k].valid) e = k;
          end
          if (e >= 0) begin
            invalid_fills++;
          end else begin
            replacements++;
            e = 0;
            for (int k = 1; k < streams; k++) begin
              if (entries[p][k].trained < entries[p][e].trained) e = k;
            end
          end
          entries[p][e].valid = 1;
          entries[p][e].page = page;
          entries[p][e].part = q;
          entries[p][e].last = index;
          entries[p][e].furthest = index;
          entries[p][e].stride = 0;
          entries[p][e].conf = 0;
        end
      end
      entries[p][e].trained = ++train_count;
      trigger = entries[p][e].conf >= 2;
      return e;
    endfunction

    // the lines of a trigger at level 1 to 4
    function void form_list(int unsigned p, int e, int unsigned lvl);
      int s, i, limit, base, x;
      trigger_t log;
      s = entries[p][e].stride;
      i = entries[p][e].last;
      limit = i + s * int'(distance(lvl) + degree(lvl) - 1);
      base = (s > 0 ? entries[p][e].furthest > i : entries[p][e].furthest < i) ? entries[p][e].furthest : i;
      if (owed[p].size() != 0) lists_replaced++;
      owed[p].delete();
      owed_entry[p] = e;
      for (int k = 1; k <= degree(lvl); k++) begin
        x = base + k * s;
        if (s > 0 ? x > limit : x < limit) break;
        if (x < 0 || x >= PF_PAGE_LINES) break;
        owed[p].push_back('{entries[p][e].page * PF_PAGE_LINES + x, entries[p][e].part, p});
        log.lines.push_back(x);
      end
      if (log_triggers) begin
        log.port = p;
        log.part = entries[p][e].part;
        log.line = entries[p][e].page * PF_PAGE_LINES + i;
        log.level = lvl;
        trigger_log.push_back(log);
      end
    endfunction

    function void step(inputs_t in);
      int unsigned trigger_add[MAX_PARTS];
      int unsigned issued_add [MAX_PARTS];
      int unsigned useful_add [MAX_PARTS];
      int unsigned candidates_start[NUM_PORTS];
      int unsigned queue_start[MAX_BANKS];
      bit          sending[NUM_PORTS];
      bit          taken[NUM_PORTS];
      line_t       sent[NUM_PORTS];
      bit          entering[MAX_BANKS];
      line_t       entered[MAX_BANKS];
      int unsigned events;

      if (!in.rst_n) begin
        reset();
        return;
      end

      foreach (trigger_add[q]) begin
        trigger_add[q] = 0;
        issued_add[q] = 0;
        useful_add[q] = 0;
      end
      foreach (candidates_start[p]) candidates_start[p] = candidates[p].size();
      foreach (queue_start[b]) queue_start[b] = queue[b].size();

      // training
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (train_r[p].valid) begin
          bit trigger;
          int e;
          int unsigned q;
          q = train_r[p].part;
          e = train(p, train_r[p].line, q, trigger);
          if (owed_entry[p] == e) begin
            if (owed[p].size() != 0) lists_ended++;
            owed[p].delete();
            owed_entry[p] = -1;
          end
          if (trace)
            $display("  model: port %0d trains %0h:%0d part %0d, entry %0d stride %0d confidence %0d%s",
                     p, train_r[p].line >> PF_INDEX_W, train_r[p].line % PF_PAGE_LINES, q, e,
                     entries[p][e].stride, entries[p][e].conf, trigger ? " trigger" : "");
          if (trigger) begin
            trigger_total++;
            trigger_add[q]++;
            if (level[q] > 0) form_list(p, e, level[q]);
            else if (owed[p].size() != 0) lists_kept++;
          end
        end
      end

      // sending
      for (int p = 0; p < NUM_PORTS; p++) begin
        sending[p] = 0;
        if (owed[p].size() != 0) begin
          if (candidates_start[p] < PF_CANDIDATES) begin
            sending[p] = 1;
            sent[p] = owed[p].pop_front();
            if (trace)
              $display("  model: port %0d sends %0h:%0d", p, sent[p].line >> PF_INDEX_W,
                       sent[p].line % PF_PAGE_LINES);
            entries[p][owed_entry[p]].furthest = int'(sent[p].line % PF_PAGE_LINES);
            sent_total++;
          end else begin
            waits_full++;
          end
        end
      end

      // queueing, from the candidate buffer heads at the start of the cycle
      foreach (taken[p]) taken[p] = 0;
      for (int b = 0; b < banks; b++) begin
        int picked;
        picked = -1;
        entering[b] = 0;
        for (int k = 0; k < NUM_PORTS; k++) begin
          int unsigned p;
          p = (pointer[b] + k) % NUM_PORTS;
          if (picked < 0 && candidates_start[p] != 0 && !taken[p] &&
              bank_of(candidates[p][0].line) == b)
            picked = p;
        end
        if (picked >= 0) begin
          line_t head;
          bit hit;
          head = candidates[picked].pop_front();
          taken[picked] = 1;
          hit = 0;
          for (int k = 0; k < filter[b].size(); k++) if (filter[b][k] == head.line) hit = 1;
          if (queue_start[b] >= PF_QUEUE_DEPTH) begin
            full_drops++;
          end else if (hit) begin
            filter_drops++;
          end else begin
            entering[b] = 1;
            entered[b] = head;
            entered_total++;
            ports_into_bank[b][picked]++;
          end
          if (trace)
            $display("  model: bank %0d pointer %0d picks port %0d head %0h:%0d part %0d, %s", b,
                     pointer[b], picked, head.line >> PF_INDEX_W, head.line % PF_PAGE_LINES,
                     head.part, queue_start[b] >= PF_QUEUE_DEPTH ? "dropped on a full queue" :
                     hit ? "dropped on the filter" : "queued");
          pointer[b] = (picked + 1) % NUM_PORTS;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) if (sending[p]) candidates[p].push_back(sent[p]);

      // counting
      events = 0;
      for (int b = 0; b < banks; b++) begin
        if (perf_r[b].pf_issued) begin
          issued_add[perf_r[b].pf_part]++;
          events++;
        end
        if (perf_r[b].pf_useful) begin
          useful_add[perf_r[b].pf_part]++;
          events++;
        end
      end
      if (events > most_events_in_cycle) most_events_in_cycle = events;
      if (cnt_clear_r && events != 0) cleared_events++;
      foreach (issued_sw[q]) begin
        if (cnt_clear_r) begin
          issued_sw[q] = 0;
          useful_sw[q] = 0;
        end else begin
          issued_sw[q] += issued_add[q];
          useful_sw[q] += useful_add[q];
        end
      end

      // levels
      if (epoch_end_r) begin
        foreach (trigger_add[q]) events += trigger_add[q];
        if (events != 0) epoch_end_events++;
      end
      foreach (level[q]) begin
        int unsigned next;
        next = level[q];
        if (epoch_end_r) begin
          next = epoch_step(level[q], triggers[q], issued[q], useful[q], in.high, in.low);
          triggers[q] = 0;
          issued[q] = 0;
          useful[q] = 0;
        end
        triggers[q] = saturate(triggers[q], trigger_add[q]);
        issued[q] = saturate(issued[q], issued_add[q]);
        useful[q] = saturate(useful[q], useful_add[q]);
        next = clamp_level(next, in.min_level[q], in.max_level[q]);
        if (epoch_end_r && next > level[q]) level_rises++;
        if (epoch_end_r && next < level[q]) level_falls++;
        if (!epoch_end_r && next != level[q]) level_clamps++;
        level[q] = next;
      end

      // offering
      for (int b = 0; b < banks; b++) begin
        if (in.issue[b] && queue_start[b] != 0) void'(queue[b].pop_front());
        if (entering[b]) begin
          queue[b].push_back(entered[b]);
          filter[b].push_back(entered[b].line);
          if (filter[b].size() > PF_FILTER_LINES) void'(filter[b].pop_front());
        end
      end

      // boundary registers
      for (int p = 0; p < NUM_PORTS; p++) begin
        train_r[p] = in.train[p];
        train_r[p].valid = in.train[p].valid && in.enable;
      end
      for (int b = 0; b < MAX_BANKS; b++) perf_r[b] = b < banks ? in.perf[b] : '0;
      epoch_end_r = in.epoch_end;
      cnt_clear_r = in.cnt_clear;
    endfunction

    function int unsigned saturate(int unsigned count, int unsigned add);
      if (count + add > COUNT_MAX) begin
        saturated_adds++;
        return COUNT_MAX;
      end
      return count + add;
    endfunction

    function bit [31:0] read(int unsigned index);
      int unsigned q;
      q = index % MAX_PARTS;
      if (q >= parts) return 0;
      return index >= MAX_PARTS ? useful_sw[q] : issued_sw[q];
    endfunction

    function bit head(int unsigned b, output line_t line);
      if (queue[b].size() == 0) return 0;
      line = queue[b][0];
      return 1;
    endfunction

    function int unsigned queued();
      int unsigned n;
      n = 0;
      for (int b = 0; b < banks; b++) n += queue[b].size();
      for (int p = 0; p < NUM_PORTS; p++) n += candidates[p].size() + owed[p].size();
      return n;
    endfunction

  endclass

endpackage
