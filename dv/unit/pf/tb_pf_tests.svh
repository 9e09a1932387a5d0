  task automatic run_stream(int unsigned p, int unsigned q, longint unsigned start, int stride,
                            int unsigned count, int unsigned gap);
    longint line;
    line = longint'(start);
    for (int unsigned k = 0; k < count; k++) begin
      access(p, longint'(line), q);
      tick();
      if (gap > 1) idle(gap - 1);
      line += stride;
    end
  endtask

  task automatic require(bit condition, string message);
    if (!condition) fail($sformatf("not reached: %s", message));
  endtask

  task automatic read_value(int unsigned index, output bit [31:0] value);
    ctl.read_index = (PART_W + 1)'(index);
    #1;
    value = ctl.read_data;
  endtask

  function automatic int lines_of_trigger_on(longint unsigned page, output int first_lines[$]);
    foreach (model.trigger_log[k]) begin
      if (model.trigger_log[k].line >> PF_INDEX_W == page) begin
        first_lines = model.trigger_log[k].lines;
        return int'(model.trigger_log[k].line % PF_PAGE_LINES);
      end
    end
    return -1;
  endfunction

  // strides of +1, -1 and +3 from a new stream across a page end into the next page
  task automatic test_stride();
    int strides[3] = '{1, -1, 3};
    issue_percent = 100;
    model.log_triggers = 1;
    for (int unsigned level = 1; level <= 4; level++) begin
      foreach (strides[k]) begin
        int              s;
        int unsigned     q;
        int unsigned     p;
        longint unsigned page;
        longint unsigned next;
        int              first;
        int              on_page;
        int              expected[$];
        int              seen[$];
        int              counts[$];
        int              first_lines[$];
        int              at;
        s = strides[k];
        q = part_of(level * 3 + k);
        p = (level + k) % NUM_PORTS;
        page = new_page();
        next = s > 0 ? page + 1 : page - 1;
        first = s == 1 ? 0 : s == -1 ? 63 : 1;
        on_page = s == 3 ? 21 : 64;
        set_range(q, level, level);
        idle(2);
        model.trigger_log.delete();
        popped.delete();
        run_stream(p, q, page * PF_PAGE_LINES + first, s, on_page + 10, 8);
        drain();

        // catch-up, in lines per trigger
        if (s == 1 || s == -1) begin
          case (level)
            1, 2: counts = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
            3: counts = '{2, 2, 2, 2, 2, 2, 2, 2, 1, 1};
            default: counts = '{4, 4, 4, 4, 4, 4, 1, 1, 1, 1};
          endcase
          foreach (counts[t]) begin
            if (t >= model.trigger_log.size()) begin
              fail($sformatf("stride %0d level %0d: only %0d triggers", s, level, t));
              break;
            end
            if (model.trigger_log[t].lines.size() != counts[t])
              fail($sformatf("stride %0d level %0d: trigger %0d of the model forms %0d lines, expected %0d",
                             s, level, t, model.trigger_log[t].lines.size(), counts[t]));
          end
          if (model.trigger_log.size() != 0 &&
              int'(model.trigger_log[0].line % PF_PAGE_LINES) != first + 3 * s)
            fail($sformatf("stride %0d level %0d: first trigger at index %0d", s, level,
                           model.trigger_log[0].line % PF_PAGE_LINES));
        end

        // every line of the first page ahead of the first trigger, and none outside both pages
        for (int x = first + 4 * s; x >= 0 && x < PF_PAGE_LINES; x += s) expected.push_back(x);
        foreach (popped[n]) begin
          if (popped[n].line >> PF_INDEX_W == page) seen.push_back(popped[n].line % PF_PAGE_LINES);
          else if (popped[n].line >> PF_INDEX_W != next)
            fail($sformatf("stride %0d level %0d: line %s sent outside the stream's pages", s,
                           level, line_text(popped[n].line)));
          if (popped[n].part != q || popped[n].port != p)
            fail($sformatf("stride %0d level %0d: line %s with part %0d port %0d", s, level,
                           line_text(popped[n].line), popped[n].part, popped[n].port));
        end
        if (seen != expected)
          fail($sformatf("stride %0d level %0d: lines of the first page %p, expected %p", s, level,
                         seen, expected));

        // handover: the first access of the next page is a trigger with the stride carried
        at = lines_of_trigger_on(next, first_lines);
        expected.delete();
        for (int g = 1; g <= int'(degree(level)); g++) expected.push_back(at + g * s);
        if (at != (s > 0 ? 0 : 63) || first_lines != expected)
          fail($sformatf("stride %0d level %0d: first trigger on the next page at %0d with %p, expected %0d with %p",
                         s, level, at, first_lines, s > 0 ? 0 : 63, expected));
        set_range(q, 0, 0);
      end
    end

    // runs of three and two accesses up to a page end: the takeover raises the confidence
    for (int unsigned level = 1; level <= 4; level++) begin
      for (int run = 2; run <= 3; run++) begin
        foreach (strides[k]) begin
          longint unsigned page;
          longint unsigned next;
          int unsigned     q;
          int              s;
          int              first_lines[$];
          int              expected[$];
          int              at;
          int              expected_at;
          s = strides[k];
          if (s == 3) continue;
          q = part_of(level + 7);
          page = new_page();
          next = s > 0 ? page + 1 : page - 1;
          set_range(q, level, level);
          idle(2);
          model.trigger_log.delete();
          run_stream(level % NUM_PORTS, q, page * PF_PAGE_LINES + (s > 0 ? 64 - run : run - 1), s,
                     run + 2, 6);
          drain();
          at = lines_of_trigger_on(next, first_lines);
          expected_at = s > 0 ? (run == 3 ? 0 : 1) : (run == 3 ? 63 : 62);
          for (int g = 1; g <= int'(degree(level)); g++) expected.push_back(expected_at + g * s);
          if (model.trigger_log.size() != (run == 3 ? 2 : 1) || at != expected_at ||
              first_lines != expected)
            fail($sformatf("run of %0d with stride %0d to the page end at level %0d: %0d triggers, the first on the next page at %0d with %p, expected %0d with %p",
                           run, s, level, model.trigger_log.size(), at, first_lines, expected_at,
                           expected));
          set_range(q, 0, 0);
        end
      end
    end
    require(model.takeovers >= 28, "a takeover in each case");
  endtask

  // streams that catch up with their limit inside the page at levels 3 and 4, in both directions
  task automatic test_limit();
    int strides[6] = '{-1, -2, -3, 1, 2, 3};
    int limited[5][2];
    issue_percent = 100;
    limited = '{default: 0};
    for (int unsigned level = 3; level <= 4; level++) begin
      foreach (strides[k]) begin
        int              s;
        int unsigned     q;
        int unsigned     p;
        longint unsigned page;
        int              index;
        int              last;
        int              stride;
        int              conf;
        int              furthest;
        int              reach;
        s = strides[k];
        q = part_of(level * 6 + k);
        p = (level + k) % NUM_PORTS;
        page = new_page();
        reach = s * int'(distance(level) + degree(level) - 1);
        set_range(q, level, level);
        idle(2);
        popped.delete();
        index = s > 0 ? 0 : PF_PAGE_LINES - 1;

        for (int n = 0; index >= 0 && index < PF_PAGE_LINES; n++) begin
          int expected[$];
          int seen[$];
          int first_pop;

          // the entry after this access
          if (n == 0) begin
            stride = 0;
            conf = 0;
            furthest = index;
          end else if (index - last == stride) begin
            if (conf < 3) conf++;
          end else begin
            stride = index - last;
            conf = 0;
            furthest = index;
          end
          last = index;

          // lines of the trigger
          if (conf >= 2) begin
            int limit;
            int x;
            limit = index + reach;
            x = (s > 0 ? furthest > index : furthest < index) ? furthest : index;
            for (int g = 0; g < int'(degree(level)); g++) begin
              x += s;
              if (x < 0 || x >= PF_PAGE_LINES) break;
              if (s > 0 ? x > limit : x < limit) begin
                limited[level][s > 0]++;
                break;
              end
              expected.push_back(x);
              furthest = x;
            end
          end

          first_pop = popped.size();
          access(p, page * PF_PAGE_LINES + longint'(index), q);
          tick();
          idle(11);
          for (int m = first_pop; m < popped.size(); m++) begin
            if (popped[m].line >> PF_INDEX_W != page || popped[m].part != q || popped[m].port != p)
              fail($sformatf("stride %0d level %0d: line %s with part %0d port %0d", s, level,
                             line_text(popped[m].line), popped[m].part, popped[m].port));
            seen.push_back(int'(popped[m].line % PF_PAGE_LINES));
          end
          if (seen != expected)
            fail($sformatf("stride %0d level %0d: access at index %0d sent %p, expected %p", s,
                           level, index, seen, expected));
          index += s;
        end
        drain();
        set_range(q, 0, 0);
      end
    end
    for (int unsigned level = 3; level <= 4; level++) begin
      require(limited[level][0] > 0, $sformatf("a descending trigger cut by its limit at level %0d", level));
      require(limited[level][1] > 0, $sformatf("an ascending trigger cut by its limit at level %0d", level));
    end
  endtask

  // repeats of a line and stride changes, with lists ended by the next training
  task automatic test_repeat();
    int unsigned triggers_before;
    issue_percent = 100;
    model.log_triggers = 1;
    for (int unsigned level = 1; level <= 4; level++) begin
      for (int unsigned gap = 1; gap <= 4; gap++) begin
        int unsigned     q;
        int unsigned     p;
        longint unsigned line;
        q = part_of(level + gap);
        p = (level + gap) % NUM_PORTS;
        set_range(q, level, level);
        idle(2);
        line = new_page() * PF_PAGE_LINES + 5;
        run_stream(p, q, line, 1, 6, gap);
        line += 5;
        // d = 0 at confidence 3 is a trigger
        idle(2);
        triggers_before = model.trigger_total;
        run_stream(p, q, line, 0, 3, gap);
        idle(2);
        if (model.trigger_total != triggers_before + 3)
          fail($sformatf("level %0d: repeats at confidence 3 gave %0d triggers", level,
                         model.trigger_total - triggers_before));
        run_stream(p, q, line + 1, 1, 4, gap);
        line += 4;
        // a new stride starts at confidence 0
        idle(2);
        triggers_before = model.trigger_total;
        run_stream(p, q, line + 2, 2, 2, gap);
        idle(2);
        if (model.trigger_total != triggers_before)
          fail($sformatf("level %0d: a stride change triggered", level));
        run_stream(p, q, line + 6, 2, 4, gap);
        line += 12;
        run_stream(p, q, line - 1, -1, 6, gap);
        line -= 6;
        // alternating strides never build confidence
        idle(2);
        triggers_before = model.trigger_total;
        for (int k = 0; k < 8; k++) begin
          line += k % 2 ? 1 : 2;
          access(p, line, q);
          tick();
          if (gap > 1) idle(gap - 1);
        end
        if (model.trigger_total != triggers_before)
          fail($sformatf("level %0d: alternating strides triggered", level));
        // a repeat at confidence 0
        run_stream(p, q, line, 0, 2, gap);
        idle(2);
        if (model.trigger_total != triggers_before)
          fail($sformatf("level %0d: a repeat at confidence 0 triggered", level));
        drain();
        set_range(q, 0, 0);
      end
    end

    // two streams on one port replace each other's lists
    set_range(part_of(2), 4, 4);
    idle(2);
    begin
      longint unsigned first;
      longint unsigned second;
      first = new_page() * PF_PAGE_LINES;
      second = new_page() * PF_PAGE_LINES + 63;
      for (int k = 0; k < 40; k++) begin
        access(0, k % 2 ? second - k / 2 : first + k / 2, part_of(2));
        tick();
      end
      drain();
    end
    // a trigger at level 0 keeps the list of another entry
    set_range(part_of(3), 0, 0);
    idle(2);
    begin
      longint unsigned first;
      longint unsigned second;
      first = new_page() * PF_PAGE_LINES;
      second = new_page() * PF_PAGE_LINES;
      for (int k = 0; k < 40; k++) begin
        access(1, k % 2 ? second + k / 2 : first + k / 2, k % 2 ? part_of(3) : part_of(2));
        tick();
      end
      drain();
    end
    require(model.repeats >= 32, "repeats");
    require(model.lists_kept > 10, "a list kept through a trigger at level 0");
    require(model.stride_changes >= 16, "stride changes");
    require(model.lists_ended > 0, "a list ended by the training of its entry");
    require(model.lists_replaced > 0, "a list replaced by another entry's trigger");
  endtask

  // replacement of the least recently trained entry, and partitions sharing a page
  task automatic test_streams();
    longint unsigned pages[$];
    int unsigned     triggers_before;
    int unsigned     replacements_before;
    int unsigned     takeovers_before;
    int unsigned     q;
    issue_percent = 100;
    model.log_triggers = 1;
    q = part_of(4);
    set_range(q, 2, 2);
    idle(2);

    // as many streams as entries, in turn: every stream trains
    for (int k = 0; k < PF_STREAMS; k++) pages.push_back(new_page());
    triggers_before = model.trigger_total;
    for (int round = 0; round < 8; round++) begin
      foreach (pages[k]) begin
        access(1, pages[k] * PF_PAGE_LINES + round, q);
        tick();
      end
    end
    idle(2);
    if (model.trigger_total - triggers_before != 5 * PF_STREAMS)
      fail($sformatf("%0d streams in turn: %0d triggers, expected %0d", PF_STREAMS,
                     model.trigger_total - triggers_before, 5 * PF_STREAMS));

    // one stream more than entries, in turn: every access replaces the oldest
    pages.delete();
    for (int k = 0; k <= PF_STREAMS; k++) pages.push_back(new_page());
    triggers_before = model.trigger_total;
    replacements_before = model.replacements;
    for (int round = 0; round < 8; round++) begin
      foreach (pages[k]) begin
        access(1, pages[k] * PF_PAGE_LINES + round, q);
        tick();
      end
    end
    idle(2);
    if (model.trigger_total != triggers_before)
      fail($sformatf("%0d streams in turn triggered", PF_STREAMS + 1));
    if (model.replacements - replacements_before != 8 * (PF_STREAMS + 1))
      fail($sformatf("%0d replacements, expected %0d", model.replacements - replacements_before,
                     8 * (PF_STREAMS + 1)));

    // a stream touched again before a new one keeps its entry
    pages.delete();
    for (int k = 0; k < PF_STREAMS; k++) pages.push_back(new_page());
    for (int round = 0; round < 8; round++) begin
      foreach (pages[k]) begin
        access(2, pages[k] * PF_PAGE_LINES + round, q);
        tick();
      end
      access(2, pages[0] * PF_PAGE_LINES + 32 + round, q);
      tick();
      access(2, new_page() * PF_PAGE_LINES, q);
      tick();
    end
    drain();

    // random turns of a few streams more than entries
    pages.delete();
    for (int k = 0; k < PF_STREAMS + 3; k++) pages.push_back(new_page());
    for (int n = 0; n < 3000; n++) begin
      int k;
      k = $urandom_range(PF_STREAMS + 2);
      if (chance(50)) k = k % (PF_STREAMS - 1);
      access(3, pages[k] * PF_PAGE_LINES + (n / 8) % PF_PAGE_LINES, q);
      if (chance(30)) idle(1);
      tick();
    end
    drain();

    // three partitions on one page, each its own entry
    begin
      longint unsigned page;
      int unsigned     per_part[3];
      int unsigned     log_start;
      page = new_page();
      for (int k = 0; k < 3; k++) set_range(part_of(k + 5), 3, 3);
      idle(2);
      log_start = model.trigger_log.size();
      for (int n = 0; n < 20; n++) begin
        access(4, page * PF_PAGE_LINES + n, part_of(5));
        tick();
        access(4, page * PF_PAGE_LINES + 63 - n, part_of(6));
        tick();
        access(4, page * PF_PAGE_LINES + 10 + 2 * n, part_of(7));
        tick();
      end
      idle(2);
      for (int k = log_start; k < model.trigger_log.size(); k++) begin
        for (int j = 0; j < 3; j++) if (model.trigger_log[k].part == part_of(j + 5)) per_part[j]++;
      end
      if (NUM_PARTITIONS >= 8 && (per_part[0] != 17 || per_part[1] != 17 || per_part[2] != 17))
        fail($sformatf("triggers of three partitions on one page: %p, expected 17 each", per_part));
      drain();

      // a stream off its page is taken over only by its own partition
      run_stream(4, part_of(5), page * PF_PAGE_LINES + 40, 1, 24, 2);
      takeovers_before = model.takeovers;
      access(4, (page + 1) * PF_PAGE_LINES, part_of(6));
      tick();
      idle(2);
      if (model.takeovers != takeovers_before)
        fail("another partition took over a stream");
      idle(3);
      access(4, (page + 1) * PF_PAGE_LINES, part_of(5));
      tick();
      idle(2);
      if (model.takeovers != takeovers_before + 1) fail("the stream's own partition did not take over");
      drain();
    end

    // two entries expecting one line, in both allocation orders: the lowest-indexed takes it
    for (int order = 0; order < 2; order++) begin
      longint unsigned low;
      longint unsigned above;
      reset_unit(1);
      set_range(q, 4, 4);
      idle(2);
      low = new_page();
      above = low + 2;
      // from low: index 63 with stride +11; from above: index 0 with stride -54
      for (int n = 0; n < 2; n++) begin
        int unsigned k;
        k = n ^ order;
        if (k == 0) run_stream(0, q, low * PF_PAGE_LINES + 30, 11, 4, 2);
        else run_stream(0, q, above * PF_PAGE_LINES + 54, -54, 2, 2);
      end
      // both now expect (low + 1) x 64 + 10
      takeovers_before = model.takeovers;
      run_stream(0, q, (low + 1) * PF_PAGE_LINES + 10, 11, 4, 4);
      idle(2);
      drain();
      if (model.takeovers != takeovers_before + 1) fail("no takeover of two expecting entries");
    end
    require(model.replacements > 8 * PF_STREAMS, "replacements");
    require(model.invalid_fills >= PF_STREAMS, "invalid entries filled");
  endtask

  // all five ports into one bank: round robin, full queues, filter drops
  task automatic test_ports();
    longint unsigned start[NUM_PORTS];
    longint unsigned shared;
    int              stride;
    stride = NUM_BANKS;
    for (int q = 0; q < NUM_PARTITIONS; q++) set_range(q, 4, 4);
    for (int target = 0; target < NUM_BANKS; target++) begin
      int unsigned count[NUM_PORTS];
      foreach (count[p]) count[p] = 0;
      shared = new_page() * PF_PAGE_LINES + target;
      for (int p = 0; p < NUM_PORTS; p++) start[p] = new_page() * PF_PAGE_LINES + target;
      // ports 0 and 1 run one stream of one partition
      start[1] = shared;
      start[0] = shared;
      for (int n = 0; n < 400; n++) begin
        if (n % 50 == 0) issue_percent = n % 100 ? 30 : 100;
        if (n % 150 == 120) issue_percent = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (n % 3 != 2 || p == 0 || p == 1)
            access(p, start[p] + stride * count[p]++, p == 1 ? part_of(0) : part_of(p));
        end
        tick();
      end
      issue_percent = 100;
      drain();
      // one stream on two ports into a queue that drains
      for (int n = 0; n < 300; n++) begin
        for (int p = 0; p < 3; p++)
          access(p, start[p] + stride * count[p]++, p == 1 ? part_of(0) : part_of(p));
        tick();
      end
      drain();
      if (target == 0 && NUM_BANKS == 4) begin
        // then every bank at once
        for (int n = 0; n < 300; n++) begin
          for (int p = 0; p < NUM_PORTS; p++) access(p, start[p] + 64 * 8 + n, part_of(p));
          issue_percent = 40;
          tick();
        end
        issue_percent = 100;
        drain();
      end
    end
    // One stream on two ports, the second some lines behind, around the filter depth. The
    // second port is served first in its cycle, so it meets the 8 lines before the first port's.
    for (int q = 0; q < NUM_PARTITIONS; q++) set_range(q, 1, 1);
    idle(2);
    for (int behind = 4; behind <= 11; behind++) begin
      int unsigned drops_before;
      int unsigned both;
      // the triggers of accesses 3 to 15 send the next line of the stream, if it is on the page
      both = 0;
      for (int n = 3; n < 16; n++) if ((n + 1) * stride < PF_PAGE_LINES) both++;
      shared = new_page() * PF_PAGE_LINES;
      drops_before = model.filter_drops;
      for (int n = 0; n < 16 + behind; n++) begin
        if (n < 16) access(0, shared + stride * n, part_of(1));
        if (n >= behind) access(1, shared + stride * (n - behind), part_of(2));
        tick();
        idle(2);
      end
      drain();
      if (model.filter_drops - drops_before != (behind <= PF_FILTER_LINES ? both : 0))
        fail($sformatf("second port %0d lines behind: %0d filter drops, expected %0d", behind,
                       model.filter_drops - drops_before, behind <= PF_FILTER_LINES ? both : 0));
    end
    for (int p = 0; p < NUM_PORTS; p++)
      require(model.ports_into_bank[0][p] > 20, $sformatf("port %0d into bank 0", p));
    require(model.full_drops > 50, "drops on a full queue");
    require(model.filter_drops > 10, "drops on the filter");
    require(model.waits_full > 50, "lines waiting on a full candidate buffer");
  endtask

  // one epoch with T triggers, I issued and U useful at the starting level, then the step
  int unsigned throttle_port = 0;
  task automatic throttle_case(int unsigned level, int unsigned t, int unsigned i, int unsigned u,
                               int unsigned high, int unsigned low, int unsigned expected,
                               int unsigned late_t = 0, int unsigned late_i = 0,
                               int unsigned late_u = 0, bit clear = 0);
    int unsigned     q;
    int unsigned     p;
    longint unsigned line;
    int unsigned     t_left;
    int unsigned     i_left;
    int unsigned     u_left;
    q = part_of(3);
    p = throttle_port;
    throttle_port = (throttle_port + 1) % NUM_PORTS;
    line = new_page() * PF_PAGE_LINES;
    set_range(q, level, level);
    run_stream(p, q, line, 1, 3, 2);
    line += 3;
    idle(3);
    epoch_end = 1'b1;
    tick();
    idle(3);
    set_range(q, 0, 4);
    set_thresholds(high, low);
    idle(2);
    if (model.level[q] != level) fail($sformatf("case from level %0d starts at %0d", level, model.level[q]));

    t_left = t;
    i_left = i;
    u_left = u;
    while (t_left != 0 || i_left != 0 || u_left != 0) begin
      if (t_left != 0) begin
        access(p, line++, q);
        t_left--;
      end
      // CNT_CLEAR drops the cycle's events from the software counters only
      if (clear && i_left == i) ctl.cnt_clear = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_event(b, q, i_left != 0, u_left != 0);
        if (i_left != 0) i_left--;
        if (u_left != 0) u_left--;
      end
      tick();
    end
    idle(2);

    // events of the epoch end cycle count in the new epoch
    epoch_end = 1'b1;
    if (late_t != 0) access(p, line++, q);
    bank_event(0, q, late_i != 0, late_u != 0);
    tick();
    idle(3);
    if (model.level[q] != expected)
      fail($sformatf("model: level %0d, T %0d, I %0d, U %0d, HIGH %0d, LOW %0d gives %0d, expected %0d",
                     level, t, i, u, high, low, model.level[q], expected));
    set_thresholds(8, 4);
    drain();
  endtask

  task automatic test_thresholds();
    issue_percent = 100;
    throttle_case(2, 15, 100, 100, 8, 4, 1);
    throttle_case(2, 16, 100, 100, 8, 4, 3);
    throttle_case(2, 16, 15, 15, 8, 4, 2);
    throttle_case(2, 16, 16, 8, 8, 4, 3);
    throttle_case(2, 16, 16, 7, 8, 4, 2);
    throttle_case(2, 16, 16, 4, 8, 4, 2);
    throttle_case(2, 16, 16, 3, 8, 4, 1);
    throttle_case(2, 16, 32, 8, 8, 4, 2);
    throttle_case(2, 16, 32, 7, 8, 4, 1);
    throttle_case(2, 16, 16, 16, 17, 4, 3);
    throttle_case(2, 16, 16, 15, 17, 4, 2);
    throttle_case(2, 16, 20, 20, 31, 4, 3);
    throttle_case(2, 16, 16, 16, 16, 20, 3);
    throttle_case(2, 16, 16, 15, 16, 20, 1);
    throttle_case(2, 16, 17, 16, 16, 16, 1);
    throttle_case(2, 16, 16, 16, 16, 31, 3);
    throttle_case(0, 15, 100, 100, 8, 4, 0);
    throttle_case(0, 16, 0, 0, 8, 4, 1);
    throttle_case(0, 16, 16, 0, 8, 4, 1);
    throttle_case(4, 16, 16, 16, 8, 4, 4);
    throttle_case(4, 16, 16, 3, 8, 4, 3);
    throttle_case(1, 0, 0, 0, 8, 4, 0);
    throttle_case(1, 16, 16, 3, 8, 4, 0);
    throttle_case(3, 16, 16, 0, 0, 0, 4);
    throttle_case(3, 16, 0, 0, 8, 4, 3);
    throttle_case(3, 16, 15, 0, 8, 4, 2);
    throttle_case(1, 20, 16, 100, 16, 4, 2);
    // one more trigger, issued or useful event in the epoch end cycle
    throttle_case(2, 15, 100, 100, 8, 4, 1, 1, 0, 0);
    throttle_case(2, 16, 15, 15, 8, 4, 2, 0, 1, 0);
    throttle_case(2, 16, 16, 7, 8, 4, 2, 0, 0, 1);
    throttle_case(2, 16, 16, 3, 8, 4, 1, 0, 1, 1);
    // a CNT_CLEAR in the epoch
    throttle_case(2, 16, 16, 8, 8, 4, 3, 0, 0, 0, 1);
    throttle_case(2, 16, 16, 4, 8, 4, 2, 0, 0, 0, 1);
    require(model.level_rises >= 8 && model.level_falls >= 8, "rises and falls");
  endtask

  // a bank stand-in: each popped prefetch is issued a few cycles later, and most are used
  int unsigned pending_issued[MAX_BANKS][MAX_PARTS];
  int unsigned pending_useful[MAX_BANKS][MAX_PARTS];
  int unsigned useful_percent = 75;
  task automatic bank_stand_in();
    while (popped.size() != 0) begin
      line_t line;
      line = popped.pop_front();
      pending_issued[model.bank_of(line.line)][line.part]++;
      if (chance(useful_percent)) pending_useful[model.bank_of(line.line)][line.part]++;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int q = 0; q < MAX_PARTS; q++) begin
        if (chance(50) && (pending_issued[b][q] != 0 || pending_useful[b][q] != 0)) begin
          bank_event(b, q, pending_issued[b][q] != 0, pending_useful[b][q] != 0);
          if (pending_issued[b][q] != 0) pending_issued[b][q]--;
          if (pending_useful[b][q] != 0) pending_useful[b][q]--;
          break;
        end
      end
    end
  endtask

  task automatic epoch_with_stream(int unsigned p, int unsigned q, ref longint unsigned line,
                                   input int unsigned cycles, input bit random_lines);
    for (int n = 0; n < cycles; n++) begin
      if (n % 4 == 0) begin
        if (random_lines) access(p, (longint'($urandom) << 8 | $urandom_range(255)) % (64'h1 << 34), q);
        else access(p, line++, q);
      end
      bank_stand_in();
      tick();
    end
    epoch_end = 1'b1;
    tick();
    idle(3);
  endtask

  task automatic test_rise_fall();
    int unsigned     q;
    longint unsigned line;
    int unsigned     expected;
    issue_percent = 100;
    q = part_of(1);
    set_range(q, 0, 4);
    line = new_page() * PF_PAGE_LINES;
    for (int k = 1; k <= 6; k++) begin
      epoch_with_stream(0, q, line, 400, 0);
      expected = k < 4 ? k : 4;
      if (model.level[q] != expected)
        fail($sformatf("used stream: level %0d after epoch %0d, expected %0d", model.level[q], k,
                       expected));
    end
    // random lines, down to the minimum
    set_range(q, 1, 4);
    for (int k = 1; k <= 5; k++) begin
      epoch_with_stream(0, q, line, 400, 1);
      expected = 4 - k > 1 ? 4 - k : 1;
      if (model.level[q] != expected)
        fail($sformatf("random lines: level %0d after epoch %0d, expected %0d", model.level[q], k,
                       expected));
    end
    // unused prefetches fall from the top
    set_range(q, 4, 4);
    idle(2);
    set_range(q, 0, 4);
    useful_percent = 10;
    for (int k = 1; k <= 5; k++) begin
      epoch_with_stream(0, q, line, 400, 0);
      expected = 4 - k > 0 ? 4 - k : 0;
      if (k == 5) expected = 1;
      if (model.level[q] != expected)
        fail($sformatf("unused stream: level %0d after epoch %0d, expected %0d", model.level[q],
                       k, expected));
    end
  endtask

  task automatic test_clamp();
    int unsigned     q;
    longint unsigned line;
    int unsigned     cases[7][3] = '{'{7, 2, 2}, '{5, 6, 4}, '{0, 0, 0}, '{3, 7, 3}, '{2, 1, 1},
                                     '{6, 0, 0}, '{1, 5, 1}};
    issue_percent = 100;
    q = part_of(6);
    foreach (cases[k]) begin
      set_range(q, cases[k][0], cases[k][1]);
      idle(2);
      if (model.level[q] != cases[k][2])
        fail($sformatf("model: MIN_LEVEL %0d MAX_LEVEL %0d gives level %0d, expected %0d",
                       cases[k][0], cases[k][1], model.level[q], cases[k][2]));
    end

    // writes of random ranges while streams move the levels
    for (int k = 0; k < NUM_PARTITIONS; k++) set_range(k, 0, 4);
    line = new_page() * PF_PAGE_LINES;
    for (int n = 0; n < 40000; n++) begin
      if (n % 2 == 0) access(n / 2 % NUM_PORTS, line + n / 2, part_of(n / 100));
      if (chance(8)) set_range($urandom_range(NUM_PARTITIONS - 1), $urandom_range(7), $urandom_range(7));
      if (n % 97 == 0) epoch_end = 1'b1;
      bank_stand_in();
      tick();
    end
    require(model.level_clamps > 100, "levels moved by a range");
    require(model.level_rises > 20, "rises");
    require(model.level_falls > 20, "falls");
  endtask

  // epoch counts to 2^24 - 1: triggers of one partition, issued of another, then issued and
  // useful of a third
  task automatic test_saturation();
    longint unsigned lines[NUM_PORTS];
    longint unsigned rounds;
    bit [31:0]       value;
    int unsigned     a;
    int unsigned     b2;
    int unsigned     c;
    if (NUM_BANKS != 4) begin
      fail("the saturation test needs four banks");
      return;
    end
    cycle_limit = 9_000_000;
    a = 1;
    b2 = 2;
    c = 3;
    issue_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) lines[p] = new_page() * PF_PAGE_LINES;
    for (int k = 0; k < 3; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) access(p, lines[p]++, p == 4 ? b2 : a);
      tick();
    end
    set_range(a, 2, 2);
    set_range(b2, 2, 2);
    epoch_end = 1'b1;
    tick();
    idle(3);
    set_range(a, 0, 4);
    set_range(b2, 0, 4);
    set_thresholds(12, 4);

    // 2^24 + 8 triggers of a, 2^24 + 8 issued and 2^24 - 3 x 2^22 + 3 useful of b2
    rounds = (64'h1 << 22) + 2;
    for (longint unsigned n = 0; n < rounds; n++) begin
      for (int p = 0; p < 4; p++) access(p, lines[p]++, a);
      if (n % 8 == 0) access(4, lines[4]++, b2);
      for (int b = 0; b < 4; b++) bank_event(b, b2, 1'b1, b < 3 && n + 1 != rounds);
      tick();
    end
    idle(2);
    epoch_end = 1'b1;
    tick();
    idle(3);
    if (model.level[a] != 2) fail($sformatf("model: saturated triggers give level %0d", model.level[a]));
    if (model.level[b2] != 3) fail($sformatf("model: saturated issued give level %0d", model.level[b2]));
    read_value(b2, value);
    if (value !== 32'h0100_0008) fail($sformatf("PF_ISSUED reads %0h, expected 1000008", value));
    read_value(MAX_PARTS + b2, value);
    if (value !== 32'd12582915) fail($sformatf("PF_USEFUL reads %0d, expected 12582915", value));

    // 2^24 + 100 issued and 2^24 + 8 useful of c
    for (int k = 0; k < 3; k++) begin
      access(4, lines[4]++, c);
      tick();
    end
    set_range(c, 2, 2);
    epoch_end = 1'b1;
    tick();
    idle(3);
    set_range(c, 0, 4);
    set_thresholds(16, 16);
    rounds = (64'h1 << 22) + 25;
    for (longint unsigned n = 0; n < rounds; n++) begin
      if (n % 8 == 0) access(4, lines[4]++, c);
      for (int b = 0; b < 4; b++) bank_event(b, c, 1'b1, n + 23 < rounds);
      tick();
    end
    idle(2);
    epoch_end = 1'b1;
    tick();
    idle(3);
    if (model.level[c] != 3)
      fail($sformatf("model: saturated issued and useful give level %0d", model.level[c]));
    require(model.saturated_adds >= 30, "saturating adds");
  endtask

  task automatic test_counters();
    bit [31:0]   value;
    int unsigned q;
    issue_percent = 100;
    q = part_of(5);
    for (int n = 0; n < 37; n++) begin
      for (int b = 0; b < NUM_BANKS; b++) bank_event(b, q, 1'b1, 1'b1);
      tick();
    end
    idle(2);
    read_value(q, value);
    if (value !== 37 * NUM_BANKS) fail($sformatf("PF_ISSUED reads %0d, expected %0d", value, 37 * NUM_BANKS));
    read_value(MAX_PARTS + q, value);
    if (value !== 37 * NUM_BANKS) fail($sformatf("PF_USEFUL reads %0d, expected %0d", value, 37 * NUM_BANKS));
    // the events of the cycle before the clear are dropped, those of the clear's cycle counted
    for (int b = 0; b < NUM_BANKS; b++) bank_event(b, q, 1'b1, 1'b0);
    tick();
    for (int b = 0; b < NUM_BANKS; b++) bank_event(b, q, 1'b0, 1'b1);
    ctl.cnt_clear = 1'b1;
    tick();
    idle(2);
    read_value(q, value);
    if (value !== 0) fail($sformatf("PF_ISSUED reads %0d after a clear, expected 0", value));
    read_value(MAX_PARTS + q, value);
    if (value !== NUM_BANKS) fail($sformatf("PF_USEFUL reads %0d, expected %0d", value, NUM_BANKS));

    // random events and clears, every counter read
    for (int n = 0; n < 30000; n++) begin
      int unsigned hot;
      hot = $urandom_range(2);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (chance(70))
          bank_event(b, chance(60) ? part_of(hot) : $urandom_range(NUM_PARTITIONS - 1), chance(60),
                     chance(50));
      end
      ctl.cnt_clear = chance(1);
      if (chance(1)) epoch_end = 1'b1;
      tick();
    end
    require(model.most_events_in_cycle == 2 * NUM_BANKS, "every bank's two events in one cycle");
    require(model.cleared_events > 50, "events in a clear cycle");
  endtask

  task automatic test_enable();
    int unsigned     q;
    int unsigned     triggers_before;
    longint unsigned line;
    int              formed;
    issue_percent = 100;
    model.log_triggers = 1;
    q = part_of(2);
    set_range(q, 4, 4);
    idle(2);
    line = new_page() * PF_PAGE_LINES + 8;
    run_stream(1, q, line, 1, 4, 6);
    line += 4;
    drain();
    // a trigger, then ENABLE off from the next cycle: its lines are still sent
    popped.delete();
    triggers_before = model.trigger_total;
    access(1, line++, q);
    tick();
    ctl.enable = 1'b0;
    for (int n = 0; n < 20; n++) begin
      access(1, line++, q);
      access(2, line + 1000, q);
      tick();
    end
    drain();
    formed = model.trigger_log[$].lines.size();
    if (model.trigger_total != triggers_before + 1) fail("triggers while ENABLE is 0");
    if (formed != 4 || popped.size() != 4)
      fail($sformatf("%0d lines formed and %0d sent after ENABLE went to 0, expected 4 and 4", formed,
                     popped.size()));
    // the table did not train, so the stream resumes with a stride change
    ctl.enable = 1'b1;
    triggers_before = model.trigger_total;
    access(1, line++, q);
    tick();
    idle(3);
    if (model.trigger_total != triggers_before) fail("a trigger on resuming after untrained accesses");

    // a record in the cycle ENABLE falls is not taken, one in the cycle it rises is
    for (int k = 0; k < 8; k++) begin
      line = new_page() * PF_PAGE_LINES;
      run_stream(3, q, line, 2, 4, 3);
      if (k % 2) begin
        ctl.enable = 1'b0;
        idle(2);
      end
      ctl.enable = k % 2;
      access(3, line + 8, q);
      tick();
      ctl.enable = 1'b1;
      idle(6);
    end
    drain();

    // an epoch of accesses with ENABLE at 0 counts no trigger
    epoch_end = 1'b1;
    tick();
    idle(3);
    set_range(q, 2, 2);
    idle(2);
    set_range(q, 0, 4);
    ctl.enable = 1'b0;
    for (int n = 0; n < 40; n++) begin
      access(0, line++, q);
      tick();
    end
    epoch_end = 1'b1;
    tick();
    idle(3);
    if (model.level[q] != 1) fail($sformatf("model: level %0d after an epoch with ENABLE at 0, expected 1", model.level[q]));
    ctl.enable = 1'b1;
    idle(2);
  endtask

  // mixed traffic with random settings, epochs, events and resets
  typedef struct {
    longint unsigned line;
    int              stride;
    int unsigned     part;
  } stream_t;

  function automatic int random_stride();
    int strides[16] = '{1, -1, 2, -2, 3, -3, 4, -4, 5, 7, -9, 16, -33, 40, 63, -63};
    return chance(20) ? int'(NUM_BANKS) : strides[$urandom_range(15)];
  endfunction

  task automatic test_random();
    stream_t         pool[NUM_PORTS][$];
    longint unsigned shared_page;
    longint          cycles;
    longint          reset_at[2];
    longint          next_epoch;
    int unsigned     access_percent;
    int unsigned     off_for;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    cycle_limit = cycles + 100000;
    reset_at[0] = cycles / 3 + $urandom_range(1000);
    reset_at[1] = 2 * cycles / 3 + $urandom_range(1000);
    shared_page = new_page();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < PF_STREAMS + 2; k++)
        pool[p].push_back('{new_page() * PF_PAGE_LINES + $urandom_range(63), random_stride(),
                            $urandom_range(NUM_PARTITIONS - 1)});
    end
    for (int q = 0; q < NUM_PARTITIONS; q++) set_range(q, $urandom_range(2), 1 + $urandom_range(6));
    next_epoch = cycle + $urandom_range(50, 1500);
    access_percent = 60;
    off_for = 0;

    for (longint n = 0; n < cycles; n++) begin
      // resets in mid-traffic; ports keep pushing through them and in the first cycle after
      if (n == reset_at[0] || n == reset_at[1]) begin
        rst_n = 1'b0;
        resets++;
      end else if (!rst_n && chance(50)) begin
        rst_n = 1'b1;
      end

      // ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (chance(access_percent) || (rst_n && reset_last_cycle)) begin
          int unsigned k;
          int unsigned kind;
          k = $urandom_range(pool[p].size() - 1);
          if (chance(50)) k = k % 3;
          kind = $urandom_range(99);
          if (kind < 60) begin
            pool[p][k].line += pool[p][k].stride;
            access(p, pool[p][k].line, pool[p][k].part);
          end else if (kind < 72) begin
            access(p, (64'h2000 + $urandom_range(63)) * PF_PAGE_LINES + $urandom_range(63),
                   $urandom_range(NUM_PARTITIONS - 1));
          end else if (kind < 80) begin
            access(p, pool[p][k].line, pool[p][k].part);
          end else if (kind < 88) begin
            access(p, shared_page * PF_PAGE_LINES + (n / 4 + p * 9) % PF_PAGE_LINES,
                   part_of(p + k));
          end else if (kind < 95) begin
            pool[p][k].stride = random_stride();
            pool[p][k].line += pool[p][k].stride;
            access(p, pool[p][k].line, pool[p][k].part);
          end else begin
            pool[p][k] = '{new_page() * PF_PAGE_LINES + $urandom_range(63), random_stride(),
                           $urandom_range(NUM_PARTITIONS - 1)};
            access(p, pool[p][k].line, pool[p][k].part);
          end
        end
      end
      if (n % 1000 == 0) access_percent = $urandom_range(10, 100);

      // settings, never in the first cycle after a reset
      if (!reset_last_cycle && chance(1) && chance(30))
        set_range($urandom_range(NUM_PARTITIONS - 1), $urandom_range(7), $urandom_range(1, 7));
      if (!reset_last_cycle && chance(1) && chance(10))
        set_thresholds($urandom_range(31), $urandom_range(31));
      if (off_for != 0) begin
        if (--off_for == 0) ctl.enable = 1'b1;
      end else if (!reset_last_cycle && chance(1) && chance(5)) begin
        ctl.enable = 1'b0;
        off_for = $urandom_range(20, 500);
      end
      if (cycle >= next_epoch) begin
        epoch_end = 1'b1;
        next_epoch = cycle + (chance(10) ? $urandom_range(2, 10) : $urandom_range(50, 1500));
      end
      ctl.cnt_clear = chance(1) && chance(20);
      if (n % 500 == 0) begin
        int unsigned choices[5] = '{0, 10, 30, 60, 100};
        issue_percent = choices[$urandom_range(4)];
      end

      // bank events: those of the stand-in and random ones
      bank_stand_in();
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (chance(5)) bank_event(b, $urandom_range(NUM_PARTITIONS - 1), chance(70), chance(50));
      end

      tick();
    end
    rst_n = 1'b1;
    issue_percent = 100;
    ctl.enable = 1'b1;
    drain();
    require(model.trigger_total > cycles / 20, "triggers");
    require(model.full_drops > 0, "drops on a full queue");
    require(model.filter_drops > 0, "drops on the filter");
    require(model.takeovers > 0, "takeovers");
    require(model.replacements > 0, "replacements");
    require(model.repeats > 0, "repeats");
    require(model.lists_ended > 0 && model.lists_replaced > 0, "lists ended and replaced");
    require(model.level_rises > 0 && model.level_falls > 0 && model.level_clamps > 0,
            "level rises, falls and clamps");
    require(model.cleared_events > 0, "events in a clear cycle");
    require(model.epoch_end_events > 0, "events in an epoch end cycle");
    require(resets == 3 && first_cycle_trains >= 2, "training in the first cycle after a reset");
  endtask
