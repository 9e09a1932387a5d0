package sbk_bank_tb_test_pkg;
  import sbk_pkg::*;
  import sbk_bank_tb_order_pkg::*;
  import sbk_bank_tb_pkg::*;
  import sbk_bank_tb_env_pkg::*;

  class bank_tests;
    virtual sbk_bank_tb_ctl_if ctl;
    bank_env env;
    int num_ways;
    int mshrs_per_bank;
    int hit_rsp_latency;
    bit touched[line_t];

    function new(virtual sbk_bank_tb_ctl_if ctl, bank_env env, int num_ways, int mshrs, int hit_latency);
      this.ctl = ctl;
      this.env = env;
      this.num_ways = num_ways;
      mshrs_per_bank = mshrs;
      hit_rsp_latency = hit_latency;
    endfunction

    // helpers


    function line_t ln(int unsigned tag, int set);
      return model.make_line(tag, set);
    endfunction

    function logic [MAX_WAYS-1:0] all_ways();
      return MAX_WAYS'((32'h1 << num_ways) - 1);
    endfunction

    task tick(int n = 1);
      repeat (n) @(negedge ctl.clk);
    endtask

    task issue(input int p, input op_e op, input line_t line, input int part, input int id, input bit excl,
                         input data_t wdata, input strb_t wstrb, output int unsigned uid);
      int guard;
      guard = 0;
      touched[line] = 1;
      forever begin
        uid = env.push(p, op, line, part, id, excl, wdata, wstrb);
        if (uid != 0) break;
        tick();
        guard++;
        if (guard > 20000) begin
          fail($sformatf("port %0d had no room for 20000 cycles", p));
          break;
        end
      end
    endtask

    task rd(input int p, input line_t line, input int part = 0, input int id = 0, input bit excl = 0);
      int unsigned uid;
      issue(p, OP_READ, line, part, id, excl, '0, '0, uid);
    endtask

    task wr(input int p, input line_t line, input data_t d, input strb_t s, input int part = 0,
                      input int id = 0, input bit excl = 0);
      int unsigned uid;
      issue(p, OP_WRITE, line, part, id, excl, d, s, uid);
    endtask

    // everything answered and the pipeline empty for a while
    task wait_idle(int limit = 20000);
      int quiet, waited;
      quiet = 0;
      waited = 0;
      while (quiet < 12) begin
        tick();
        waited++;
        if (env.outstanding() == 0 && env.pipeline_idle() && !env.pin.fill_q_valid && !env.pin.correct_q_valid) quiet++;
        else quiet = 0;
        if (waited > limit) begin
          fail($sformatf("not idle after %0d cycles (%0d outstanding)", limit, env.outstanding()));
          env.dump();
          return;
        end
      end
      // a corrected word owes its correction pass, so an idle bank has none waiting
      if (!model.corr.idle() || !env.pin.wake.correct_free) fail("idle with a correction pass still waiting");
    endtask

    // stop issuing and let the pipeline drain, so a configuration change meets no pass in flight
    task quiesce();
      int quiet, waited;
      env.hold_req = 1;
      quiet = 0;
      waited = 0;
      while (quiet < 10) begin
        tick();
        waited++;
        if (env.pipeline_idle()) quiet++;
        else quiet = 0;
        if (waited > 5000) begin
          fail("pipeline did not drain while held");
          break;
        end
      end
    endtask

    task resume();
      env.hold_req = 0;
      tick();
    endtask

    task set_mask(int part, logic [MAX_WAYS-1:0] m);
      quiesce();
      ctl.mask[part] = m;
      model.mask[part] = m;
      trace($sformatf("mask of partition %0d set to %h", part, m));
      tick(2);
      resume();
    endtask

    task set_quota(int part, int q);
      quiesce();
      ctl.quota[part] = (MSHR_W + 1)'(q);
      model.quota[part] = q;
      tick(2);
      resume();
    endtask

    function strb_t rand_strb(int full_pct);
      strb_t s;
      int k;
      k = rng_below(100);
      if (k < full_pct) return '1;
      if (k < full_pct + 30) begin
        s = '0;
        for (int w = 0; w < WORDS_PER_LINE; w++) if (rng_percent(40)) s[w*8+:8] = 8'hFF;
        if (s == '0) s[7:0] = 8'hFF;
        return s;
      end
      if (k < full_pct + 60) begin
        s = '0;
        s[rng_below(LINE_BYTES)] = 1'b1;
        return s;
      end
      s = strb_t'(rng64()) & strb_t'(rng64());
      if (s == '0) s[rng_below(LINE_BYTES)] = 1'b1;
      return s;
    endfunction

    function data_t byte_at(int b, logic [7:0] v);
      data_t d;
      d = '0;
      d[b*8+:8] = v;
      return d;
    endfunction

    function strb_t strb_at(int b);
      strb_t s;
      s = '0;
      s[b] = 1'b1;
      return s;
    endfunction

    // every line the test touched is read back; the model predicts each result
    task readback();
      int p;
      p = 0;
      foreach (touched[line]) begin
        rd(p, line, 0, 7);
        p = (p + 1) % NUM_PORTS;
      end
      wait_idle();
    endtask

    function int dlog_find(int src, line_t line, bit accept, int from);
      for (int i = from; i < env.dlog_cycle.size(); i++) begin
        if (env.dlog_src[i] == src && env.dlog_line[i] == line && env.dlog_accept[i] == accept) return i;
      end
      return -1;
    endfunction

    function int ilog_find(int src, line_t line, int from);
      for (int i = from; i < env.ilog_cycle.size(); i++) begin
        if (env.ilog_src[i] == src && env.ilog_line[i] == line) return i;
      end
      return -1;
    endfunction

    // tests

    task test_smoke();
      data_t d;
      for (int i = 0; i < 6; i++) begin
        rd(i % NUM_PORTS, ln(i + 1, i));
      end
      wait_idle();
      for (int i = 0; i < 6; i++) begin
        rd((i + 1) % NUM_PORTS, ln(i + 1, i));
        d = rng_data();
        wr(i % NUM_PORTS, ln(i + 1, i), d, rand_strb(20));
        wr((i + 2) % NUM_PORTS, ln(i + 40, i), rng_data(), '1);
        wr((i + 3) % NUM_PORTS, ln(i + 80, i), rng_data(), strb_at(i));
      end
      wait_idle();
      readback();
    endtask

    // downstream writes of a line completed since mark
    function int wb_done_count(line_t line, int mark, strb_t strb);
      int n;
      n = 0;
      for (int i = mark; i < env.wb_done_line.size(); i++) begin
        if (env.wb_done_line[i] == line && env.wb_done_strb[i] == strb) n++;
      end
      return n;
    endfunction

    // a clean by line must write the line back whole and count one write-back for its owner
    task clean_writes_back(line_t line, int part, string what);
      int mark, wb_before, model_before;
      mark = env.wb_done_line.size();
      wb_before = env.perf_writeback[part];
      model_before = model.cnt_writeback[part];
      maint_line(OP_CLEAN, line);
      wait_idle();
      if (model.cnt_writeback[part] != model_before + 1)
        fail($sformatf("%s: the model counted %0d write-backs for the clean, 1 expected", what,
                       model.cnt_writeback[part] - model_before));
      if (env.perf_writeback[part] != wb_before + 1)
        fail($sformatf("%s: write-back counter of partition %0d rose by %0d, 1 expected", what, part,
                       env.perf_writeback[part] - wb_before));
      if (wb_done_count(line, mark, '1) != 1)
        fail($sformatf("%s: %0d whole-line write-backs of line %h, 1 expected", what,
                       wb_done_count(line, mark, '1), line));
    endtask

    // a fill pass that bypasses: one downstream write of the line with the merged strobes
    task bypass_writes_once(line_t line, strb_t strb, int mark, int bypass_before, string what);
      if (model.stat_bypass_fills == bypass_before) fail($sformatf("%s: the fill pass did not bypass", what));
      if (env.wb_done_line.size() - mark != 1 || wb_done_count(line, mark, strb) != 1)
        fail($sformatf("%s: %0d downstream writes, of which %0d of line %h with strobes %h, 1 expected", what,
                       env.wb_done_line.size() - mark, wb_done_count(line, mark, strb), line, strb));
    endtask

    // writes with every strobe clear are writes: installed dirty, or sent downstream at a bypass
    task test_zero_strobe();
      line_t x, y;
      int mark, bypass_before, forwards_before;
      strb_t some;

      // a miss alone
      x = ln(6000, 130);
      wr(0, x, rng_data(), '0);
      wait_idle();
      clean_writes_back(x, 0, "miss");

      // a miss with a read merged behind the write
      x = ln(6001, 131);
      env.fill_lat_min = 60;
      env.fill_lat_max = 70;
      wr(1, x, rng_data(), '0, 0, 1);
      wait_fill_read(x);
      rd(2, x, 0, 1);
      wait_idle();
      clean_writes_back(x, 0, "miss with a read merged");

      // a write merged into a preload's miss entry
      x = ln(6002, 132);
      preload(x, 0);
      wait_fill_read(x);
      wr(3, x, rng_data(), '0, 0, 2);
      wait_idle();
      clean_writes_back(x, 0, "merge into a preload");

      // a miss forwarded from a full bypass write still in the eviction buffer
      x = ln(6003, 133);
      env.fill_lat_min = 4;
      env.fill_lat_max = 8;
      env.eb_b_lat_min = 200;
      env.eb_b_lat_max = 220;
      set_mask(5, '0);
      forwards_before = model.stat_forwards;
      wr(4, x, rng_data(), '1, 5);
      tick(10);
      wr(0, x, rng_data(), '0, 0, 3);
      wait_idle();
      if (model.stat_forwards == forwards_before) fail("forwarded miss: the line was not forwarded");
      env.eb_b_lat_min = 4;
      env.eb_b_lat_max = 24;
      clean_writes_back(x, 0, "forwarded miss");

      // the mask emptied while the fill is out, so the fill pass bypasses
      env.fill_lat_min = 150;
      env.fill_lat_max = 160;
      set_mask(2, 16'h0004);
      x = ln(6010, 134);
      mark = env.wb_done_line.size();
      bypass_before = model.stat_bypass_fills;
      wr(1, x, rng_data(), '0, 2, 4);
      tick(30);
      set_mask(2, '0);
      wait_idle();
      bypass_writes_once(x, '0, mark, bypass_before, "bypass");

      // the same with a read merged behind the write
      set_mask(2, 16'h0004);
      x = ln(6011, 135);
      mark = env.wb_done_line.size();
      bypass_before = model.stat_bypass_fills;
      wr(2, x, rng_data(), '0, 2, 5);
      wait_fill_read(x);
      rd(3, x, 2, 5);
      tick(30);
      set_mask(2, '0);
      wait_idle();
      bypass_writes_once(x, '0, mark, bypass_before, "bypass with a read merged");

      // the same with a write of some strobes merged behind, whose strobes go downstream
      set_mask(2, 16'h0004);
      x = ln(6012, 136);
      some = strb_at(17) | strb_at(40);
      mark = env.wb_done_line.size();
      bypass_before = model.stat_bypass_fills;
      wr(3, x, rng_data(), '0, 2, 6);
      wait_fill_read(x);
      wr(4, x, rng_data(), some, 2, 7);
      tick(30);
      set_mask(2, '0);
      wait_idle();
      bypass_writes_once(x, some, mark, bypass_before, "bypass with a partial write merged");

      // every way of the mask locked by a preload of another partition
      env.fill_lat_min = 4;
      env.fill_lat_max = 8;
      set_mask(1, 16'h0008);
      set_mask(3, 16'h0008);
      y = ln(6020, 137);
      preload(y, 1);
      wait_idle();
      set_mask(1, all_ways());
      x = ln(6021, 137);
      mark = env.wb_done_line.size();
      bypass_before = model.stat_bypass_fills;
      wr(0, x, rng_data(), '0, 3, 8);
      wait_idle();
      bypass_writes_once(x, '0, mark, bypass_before, "bypass past locked ways");
      set_mask(2, all_ways());
      set_mask(3, all_ways());
      set_mask(5, all_ways());
      readback();
    endtask

    // DR-1: two reads of one missing line in consecutive cycles
    task test_dr1();
      line_t l;
      int unsigned u0, u1;
      int consecutive;
      consecutive = 0;
      for (int rep = 0; rep < 16; rep++) begin
        l = ln(200 + rep, 3 + rep);
        env.fill_lat_min = (rep % 2) ? 60 : 4;
        env.fill_lat_max = (rep % 2) ? 80 : 6;
        case (rep % 8)
          0, 4: begin
            issue(0, OP_READ, l, 0, 1, 0, '0, '0, u0);
            issue(1, OP_READ, l, 0, 1, 0, '0, '0, u1);
          end
          1, 5: begin
            issue(2, OP_READ, l, 0, 1, 0, '0, '0, u0);
            issue(2, OP_READ, l, 0, 2, 0, '0, '0, u1);
          end
          2: begin
            issue(0, OP_READ, l, 0, 1, 0, '0, '0, u0);
            issue(1, OP_WRITE, l, 0, 1, 0, rng_data(), rand_strb(0), u1);
          end
          3: begin
            issue(3, OP_WRITE, l, 0, 1, 0, rng_data(), rand_strb(0), u0);
            issue(3, OP_READ, l, 0, 2, 0, '0, '0, u1);
          end
          6: begin
            issue(0, OP_WRITE, l, 0, 1, 0, rng_data(), rand_strb(0), u0);
            issue(4, OP_WRITE, l, 0, 1, 0, rng_data(), rand_strb(0), u1);
          end
          default: begin
            issue(4, OP_WRITE, l, 0, 1, 0, rng_data(), '1, u0);
            issue(4, OP_READ, l, 0, 3, 0, '0, '0, u1);
          end
        endcase
        wait_idle();
        if (env.issue_cycle.exists(u0) && env.issue_cycle.exists(u1) &&
            env.issue_cycle[u1] == env.issue_cycle[u0] + 1)
          consecutive++;
        else
          note($sformatf("DR-1 repetition %0d: issues not in consecutive cycles", rep));
      end
      if (consecutive < 12) fail($sformatf("DR-1: only %0d of 16 pairs issued in consecutive cycles", consecutive));
      readback();
    endtask

    // DR-2: a read of the victim line one cycle behind the pass that evicts it, and entry reuse
    // with the buffer full
    task test_dr2();
      line_t v, x;
      int behind[int];
      int fi, pi;
      set_mask(1, 16'h0001);
      env.eb_b_lat_min = 150;
      env.eb_b_lat_max = 200;
      env.fill_lat_min = 4;
      env.fill_lat_max = 8;
      for (int rep = 0; rep < 12; rep++) begin
        v = ln(300 + rep, 30 + rep);
        x = ln(400 + rep, 30 + rep);
        wr(0, v, rng_data(), '1, 1);
        wait_idle();
        env.port_gate[1] = 1;
        env.gate_on_fill[1] = rep % 4;
        rd(1, v, 0, 1);
        rd(0, x, 1);
        wait_idle();
        fi = dlog_find(int'(SRC_FILL), x, 1, 0);
        pi = dlog_find(1, v, 1, 0);
        if (fi >= 0 && pi >= 0) begin
          behind[int'(env.dlog_cycle[pi]) - int'(env.dlog_cycle[fi])]++;
        end
      end
      foreach (behind[k]) note($sformatf("DR-2: victim read reached D %0d cycles after the evicting pass %0d times", k, behind[k]));
      if (!behind.exists(1)) fail("DR-2: no victim read reached D one cycle behind the evicting pass");

      // entry reuse under a full buffer
      env.eb_b_lat_min = 2;
      env.eb_b_lat_max = 12;
      env.hold_b = 1;
      for (int i = 0; i < EB_ENTRIES + 4; i++) begin
        wr(i % NUM_PORTS, ln(500 + i, 60 + i), rng_data(), '1, 1);
      end
      for (int i = 0; i < EB_ENTRIES + 4; i++) begin
        wr(i % NUM_PORTS, ln(600 + i, 60 + i), rng_data(), '1, 1);
      end
      tick(400);
      for (int i = 0; i < EB_ENTRIES + 4; i++) begin
        wr((i + 1) % NUM_PORTS, ln(700 + i, 60 + i), rng_data(), '1, 1);
        rd((i + 2) % NUM_PORTS, ln(500 + i, 60 + i), 0, 2);
      end
      tick(200);
      env.hold_b = 0;
      for (int r = 0; r < 3; r++) begin
        for (int i = 0; i < EB_ENTRIES + 4; i++) begin
          rd((i + 3) % NUM_PORTS, ln(600 + i, 60 + i), 0, 3);
          rd((i + 4) % NUM_PORTS, ln(500 + i, 60 + i), 0, 4);
        end
        tick(3);
      end
      wait_idle();
      if (model.reject_count[RSN_EB_FULL] == 0) fail("DR-2: the buffer never filled (no EB_FULL reject)");
      readback();
    endtask

    // DR-3: stores that read and rewrite a word, and what may meet them
    task test_dr3();
      line_t l, m;
      int set, behind[int];
      int si, fi;
      // back-to-back byte stores to one word, then a read right behind them
      for (int rep = 0; rep < 8; rep++) begin
        l = ln(800 + rep, 100 + rep);
        rd(0, l);
        wait_idle();
        wr(0, l, byte_at(rep, 8'h11 + 8'(rep)), strb_at(rep), 0, 1);
        wr(rep % 2 ? 1 : 0, l, byte_at(rep + 1, 8'h22), strb_at(rep + 1), 0, 2);
        if (rep % 4 == 0) wr(2, l, byte_at(rep + 2, 8'h33), strb_at(rep + 2), 0, 3);
        if (rep % 4 == 1) wr(2, l, {8{64'hA5A5_0000_1111_2222}}, 64'h0000_0000_0000_00FF, 0, 3);
        rd(3, l, 0, 4);
        rd(0, l, 0, 5);
        wait_idle();
      end

      // a byte store then a fill pass that evicts that way under a one-way mask
      set_mask(2, 16'h0008);
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      for (int k = 0; k < 14; k++) begin
        set = 120 + k;
        l = ln(900 + k, set);
        m = ln(950 + k, set);
        rd(0, l, 2);
        wait_idle();
        env.hold_fill = 1;
        rd(1, m, 2);
        while (model.find_active(m) == null || !model.find_active(m).ar_seen) tick();
        env.port_gate[0] = 1;
        env.clear_logs();
        wr(0, l, byte_at(k, 8'h5A), strb_at(k), 0, 1);
        tick(2);
        if (k < 7) begin
          env.port_gate[0] = 0;
          tick(k);
          env.hold_fill = 0;
        end else begin
          env.hold_fill = 0;
          tick(k - 7);
          env.port_gate[0] = 0;
        end
        wait_idle();
        si = ilog_find(0, l, 0);
        fi = ilog_find(int'(SRC_FILL), m, 0);
        if (si >= 0 && fi >= 0) behind[int'(env.ilog_cycle[fi]) - int'(env.ilog_cycle[si])]++;
        rd(2, l, 0);
        wait_idle();
      end
      foreach (behind[k]) note($sformatf("DR-3: fill pass issued %0d cycles after the byte store %0d times", k, behind[k]));
      if (!behind.exists(1)) fail("DR-3: no fill pass issued one cycle after the byte store");
      readback();
    endtask

    // DR-4: more than eight stores and more than eight reads to one missing line
    task test_dr4();
      line_t l;
      env.fill_lat_min = 150;
      env.fill_lat_max = 160;
      l = ln(1000, 7);
      for (int i = 0; i < 12; i++) wr(i % NUM_PORTS, l, rng_data(), rand_strb(0), 0, i % 4);
      wait_idle();
      l = ln(1001, 7);
      for (int i = 0; i < 12; i++) rd(i % NUM_PORTS, l, 0, i % 4);
      wait_idle();
      l = ln(1002, 7);
      for (int i = 0; i < 10; i++) wr(i % NUM_PORTS, l, rng_data(), rand_strb(0), 0, i % 4);
      for (int i = 0; i < 10; i++) rd(i % NUM_PORTS, l, 0, 4 + i % 4);
      wait_idle();
      l = ln(1003, 8);
      for (int i = 0; i < 20; i++) begin
        if (i % 3 == 2) wr(i % NUM_PORTS, l, rng_data(), rand_strb(10), 0, i % 4);
        else rd(i % NUM_PORTS, l, 0, i % 4);
      end
      wait_idle();
      if (model.reject_count[RSN_TARGETS_FULL] == 0) fail("DR-4: no request met a full target list");
      readback();
    endtask

    // DR-5: quota of one, with the release near the check of the next miss
    task test_dr5();
      line_t a, b;
      int q_before;
      set_quota(3, 1);
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      q_before = model.reject_count[RSN_QUOTA];
      for (int k = 0; k < 40; k++) begin
        a = ln(1100 + k, 140 + (k % 8));
        b = ln(1200 + k, 150 + (k % 8));
        env.hold_fill = 1;
        rd(0, a, 3);
        while (model.find_active(a) == null || !model.find_active(a).ar_seen) tick();
        env.port_gate[1] = 1;
        rd(1, b, 3, 1);
        tick(2);
        env.hold_fill = 0;
        tick(k);
        env.port_gate[1] = 0;
        wait_idle();
      end
      if (model.reject_count[RSN_QUOTA] == q_before) fail("DR-5: no miss met the quota");
      // random traffic at quota one
      for (int p = 0; p < 4; p++) set_quota(p, 1);
      rand_traffic(1500, 4, num_ways + 4, 40, 0, 20, 4, 0);
      for (int p = 0; p < 4; p++) set_quota(p, mshrs_per_bank);
      readback();
    endtask

    // stored-bit faults through the RAM probes

    int tag_ram = -1;
    int data_ram = -1;
    int tag_entry_w;
    int word_offset[WORDS_PER_LINE];
    bit word_offset_known;

    function bit find_rams();
      foreach (ram_path[i]) begin
        if (ram_depth[i] == SETS_PER_BANK && ram_width[i] != 0 && ram_width[i] % num_ways == 0 &&
            ram_width[i] / num_ways >= 38 && ram_width[i] / num_ways <= 40)
          tag_ram = i;
        if ((ram_depth[i] == SETS_PER_BANK * num_ways || ram_depth[i] == SETS_PER_BANK * MAX_WAYS) &&
            ram_width[i] == WORDS_PER_LINE * CODEWORD_W)
          data_ram = i;
      end
      if (tag_ram < 0 || data_ram < 0) begin
        fail($sformatf("RAM probes found no tag array (%0d) or data array (%0d) among %0d wrappers", tag_ram, data_ram,
                       ram_path.size()));
        return 0;
      end
      tag_entry_w = ram_width[tag_ram] / num_ways;
      note($sformatf("tag array %s (%0d-bit entries), data array %s", ram_path[tag_ram], tag_entry_w,
                     ram_path[data_ram]));
      return 1;
    endfunction

    function int data_row(int set, int way);
      return (ram_depth[data_ram] == SETS_PER_BANK * num_ways) ? set * num_ways + way : set * MAX_WAYS + way;
    endfunction

    task ram_read(int ram, int row, output logic [1023:0] value);
      ram_row_valid = 0;
      ram_q.push_back('{RAM_READ, ram, row, 0, 0});
      repeat (3) begin
        tick();
        if (ram_row_valid) break;
      end
      if (!ram_row_valid) fail($sformatf("RAM probe %0d did not answer a read", ram));
      value = ram_row;
    endtask

    // the data bits of each word are found in the row of a resident line by their value
    task learn_word_offsets(line_t line);
      logic [1023:0] row;
      int s, w;
      bit ok;
      s = model.set_of(line);
      w = model.find_way(line);
      if (w < 0) begin
        fail($sformatf("line %h is not resident for the layout check", line));
        return;
      end
      ram_read(data_ram, data_row(s, w), row);
      for (int layout = 0; layout < 3; layout++) begin
        ok = 1;
        for (int i = 0; i < WORDS_PER_LINE; i++) begin
          word_offset[i] = (layout == 0) ? i * CODEWORD_W : (layout == 1) ? i * WORD_W : i * CODEWORD_W + DATA_ECC_W;
          if (row[word_offset[i]+:WORD_W] != model.ways[s][w].data[i*WORD_W+:WORD_W]) ok = 0;
        end
        if (ok) begin
          word_offset_known = 1;
          note($sformatf("data row layout: word i at bit %0d x i", word_offset[1]));
          return;
        end
      end
      fail($sformatf("data words of line %h not found in data row %0d", line, data_row(s, w)));
    endtask

    // flip bits of one resident word: one bit is corrected, two are uncorrectable
    task flip_data(line_t line, int word, int nbits);
      int s, w;
      s = model.set_of(line);
      w = model.find_way(line);
      if (w < 0 || !word_offset_known) begin
        fail($sformatf("data fault for line %h cannot be placed", line));
        return;
      end
      for (int b = 0; b < nbits; b++)
        ram_q.push_back('{RAM_FLIP, data_ram, data_row(s, w), word_offset[word] + 7 + b * 19, 0});
      model.inject_data(s, w, word, nbits);
      tick(2);
    endtask

    task flip_tag(int set, int way, int nbits);
      for (int b = 0; b < nbits; b++) ram_q.push_back('{RAM_FLIP, tag_ram, set, way * tag_entry_w + 2 + b * 11, 0});
      model.inject_tag(set, way, nbits >= 2 ? 2 : 1);
      tick(2);
    endtask

    // DR-6: a single-bit tag error in a set with a fill pending in every MSHR
    task test_dr6();
      line_t l[MAX_MSHRS];
      logic [1023:0] row_before, row_after;
      int set;
      set = 77;
      if (!find_rams()) return;
      rd(0, ln(1300, set));
      wait_idle();
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      env.hold_fill = 1;
      for (int i = 0; i < mshrs_per_bank; i++) begin
        l[i] = ln(1310 + i, set);
        rd(i % NUM_PORTS, l[i], i % 4);
      end
      for (int i = 0; i < mshrs_per_bank; i++) begin
        while (model.find_active(l[i]) == null || !model.find_active(l[i]).ar_seen) tick();
      end
      quiesce();
      ram_read(tag_ram, set, row_before);
      flip_tag(set, 0, 1);
      resume();
      env.hold_fill = 0;
      for (int i = 0; i < 6; i++) rd(i % NUM_PORTS, ln(1300, set), 0, 5);
      wait_idle();
      // the flipped entry must have been rewritten
      quiesce();
      ram_read(tag_ram, set, row_after);
      resume();
      if (((row_after ^ row_before) & ((1024'(1) << tag_entry_w) - 1)) != '0)
        fail($sformatf("DR-6: tag entry of way 0 in set %0d still differs from the one written (bits %h)", set,
                       (row_after ^ row_before) & ((1024'(1) << tag_entry_w) - 1)));
      if (env.err_events[ERR_TAG_CORR] == 0) fail("DR-6: the corrected tag entry was not logged");
      readback();
    endtask

    // a stuck tag bit: the set keeps working
    task test_tag_stuck();
      logic [1023:0] row;
      int set, bit_index;
      set = 91;
      if (!find_rams()) return;
      for (int i = 0; i < 4; i++) rd(i, ln(1400 + i, set));
      wait_idle();
      quiesce();
      ram_read(tag_ram, set, row);
      bit_index = tag_entry_w + 5;
      ram_q.push_back('{RAM_STICK, tag_ram, set, bit_index, int'(!row[bit_index])});
      tick(2);
      resume();
      for (int i = 0; i < 300; i++) begin
        if (rng_percent(50)) rd(rng_below(NUM_PORTS), ln(1400 + rng_below(num_ways + 4), set), rng_below(4));
        else wr(rng_below(NUM_PORTS), ln(1400 + rng_below(num_ways + 4), set), rng_data(), rand_strb(30), rng_below(4));
        tick(rng_below(4));
      end
      wait_idle();
      readback();
      quiesce();
      ram_q.push_back('{RAM_UNSTICK, tag_ram, 0, 0, 0});
      tick(2);
      resume();
    endtask

    // an uncorrectable tag entry: the request that meets it is answered SLVERR, the line is lost
    task test_tag_uncorrectable();
      int set;
      if (!find_rams()) return;
      for (int k = 0; k < 4; k++) begin
        set = 180 + k;
        for (int w = 0; w < 4; w++) begin
          wr(0, ln(3400 + w, set), rng_data(), '1);
          wait_idle();
        end
        quiesce();
        flip_tag(set, k, 2);
        resume();
        if (k < 2) rd(1, ln(3400 + (k + 1) % 4, set));
        else wr(1, ln(3400 + (k + 1) % 4, set), rng_data(), rand_strb(0));
        wait_idle();
        for (int w = 0; w < 4; w++) rd(2, ln(3400 + w, set));
        wait_idle();
      end
      if (env.err_events[ERR_TAG_UNCORR] != 4)
        fail($sformatf("%0d uncorrectable tag entries logged, 4 were planted", env.err_events[ERR_TAG_UNCORR]));
    endtask

    // data words: corrected single errors, poisoned double errors, writes into them, eviction
    task test_ecc_data();
      line_t l;
      int set;
      if (!find_rams()) return;
      set_mask(1, 16'h0001);
      for (int k = 0; k < 8; k++) begin
        set = 190 + k;
        l = ln(3500 + k, set);
        wr(0, l, rng_data(), '1, 1);
        wait_idle();
        if (!word_offset_known) learn_word_offsets(l);
        quiesce();
        flip_data(l, k, 1);
        if (k % 2 == 1) flip_data(l, (k + 3) % WORDS_PER_LINE, 2);
        resume();
        rd(1, l);
        wait_idle();
        // a byte write into the corrected word right behind the read that found it
        rd(2, l);
        wr(3, l, byte_at(k * 8 + 1, 8'hC3), strb_at(k * 8 + 1));
        rd(4, l);
        wait_idle();
        // a partial write keeps the poison, a full word write clears it
        if (k % 4 == 1) wr(0, l, byte_at(((k + 3) % 8) * 8, 8'h3C), strb_at(((k + 3) % 8) * 8));
        else wr(0, l, rng_data(), 64'hFF << (((k + 3) % 8) * 8));
        rd(1, l);
        wait_idle();
        // eviction of the line: its poisoned word goes out marked
        wr(2, ln(3600 + k, set), rng_data(), '1, 1);
        wait_idle();
        rd(3, l);
        wait_idle();
      end
      if (env.n_correct_passes == 0) fail("no correction pass followed a corrected data word");
      if (env.err_events[ERR_DATA_CORR] == 0) fail("no corrected data word was logged");
      if (env.err_events[ERR_DATA_UNCORR] == 0) fail("no uncorrectable data word was logged");
      readback();
    endtask

    // A corrected read followed, after a swept gap, by a byte write hit in another set, so that the
    // correction pass meets the rewrite of that write in the data array in one of the rounds.
    task correction_meets_rewrite();
      line_t l, other;
      int set;
      for (int k = 0; k < 10; k++) begin
        set = 210 + k;
        l = ln(3700 + k, set);
        other = ln(3800 + k, set + 20);
        wr(0, l, rng_data(), '1);
        wr(1, other, rng_data(), '1);
        wait_idle();
        if (model.find_way(l) < 0) continue;
        if (!word_offset_known) learn_word_offsets(l);
        quiesce();
        flip_data(l, k % WORDS_PER_LINE, 1);
        resume();
        rd(2, l);
        tick(k);
        wr(3, other, byte_at(8 * (k % 8) + 2, 8'h5A), strb_at(8 * (k % 8) + 2));
        wait_idle();
      end
    endtask

    // random traffic with stored-bit faults dropped in while the pipeline is held
    task test_rand_ecc();
      int sets[$];
      if (!find_rams()) return;
      random_knobs();
      for (int i = 0; i < 3; i++) sets.push_back(rng_below(SETS_PER_BANK));
      for (int round = 0; round < 12; round++) begin
        rand_traffic_sets(sets, 300, num_ways + 4, 45, 25, 4);
        quiesce();
        for (int f = 0; f < 3; f++) begin
          int s, w;
          s = sets[rng_below(sets.size())];
          w = rng_below(num_ways);
          if (!model.ways[s][w].valid) continue;
          if (!word_offset_known) learn_word_offsets(model.ways[s][w].line);
          if (rng_percent(75)) begin
            int word;
            word = rng_below(WORDS_PER_LINE);
            if (model.data_fault_free(s, w, word)) flip_data(model.ways[s][w].line, word, rng_percent(65) ? 1 : 2);
          end else if (model.tag_fault_free(s)) begin
            flip_tag(s, w, 1);
          end
        end
        resume();
      end
      wait_idle(60000);
      readback();
    endtask

    // DR-10: dirty evictions back to back while the victim register drains slowly
    task test_dr10();
      set_mask(1, 16'h0003);
      env.eb_data_ready_pct = 6;
      env.eb_grant_pct = 70;
      env.fill_lat_min = 2;
      env.fill_lat_max = 10;
      for (int i = 0; i < 240; i++) begin
        wr(i % NUM_PORTS, ln(1500 + i / 8, 170 + i % 8), rng_data(), (i % 3 == 0) ? '1 : rand_strb(0), 1);
      end
      tick(800);
      env.eb_data_ready_pct = 100;
      wait_idle(60000);
      if (model.reject_count[RSN_EB_FULL] == 0) fail("DR-10: no pass met a full victim register or buffer");
      readback();
    endtask

    // DR-11: from a random initial state, the first victims of a set are its ways in index order
    task test_dr11();
      line_t first[MAX_WAYS];
      int set, way, seen;
      for (int s = 0; s < 4; s++) begin
        set = 200 + s * 7;
        for (int w = 0; w < num_ways; w++) begin
          first[w] = ln(1600 + w, set);
          wr(w % NUM_PORTS, first[w], rng_data(), '1, 0);
          wait_idle();
        end
        // a one-way mask shows which line sits in that way: its eviction names it
        for (int k = 0; k < 4; k++) begin
          way = (s * 5 + k * 3) % num_ways;
          set_mask(1, MAX_WAYS'(1) << way);
          seen = model.evicted_line.size();
          wr(k % NUM_PORTS, ln(1700 + s * 8 + k, set), rng_data(), '1, 1);
          wait_idle();
          if (model.evicted_line.size() != seen + 1 || model.evicted_line[seen] != first[way])
            fail($sformatf("DR-11: set %0d way %0d should have held line %h", set, way, first[way]));
          first[way] = ln(1700 + s * 8 + k, set);
        end
        set_mask(1, all_ways());
        for (int k = 0; k < num_ways + 2; k++) begin
          rd(k % NUM_PORTS, ln(1800 + s * 32 + k, set), 0);
          wait_idle();
        end
      end
      readback();
    endtask

    // true LRU: hits reorder the ways, and the oldest way of the mask is evicted
    task test_lru();
      line_t l[MAX_WAYS];
      int set;
      // hits spaced apart
      set = 10;
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(2100 + w, set);
        wr(0, l[w], rng_data(), '1);
        wait_idle();
      end
      rd(1, l[0]);
      wait_idle();
      wr(2, ln(2200, set), rng_data(), '1);
      wait_idle();
      // hits in consecutive cycles
      set = 11;
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(2300 + w, set);
        wr(0, l[w], rng_data(), '1);
        wait_idle();
      end
      for (int w = 0; w < 4; w++) rd(w, l[w]);
      wait_idle();
      wr(2, ln(2400, set), rng_data(), '1);
      wait_idle();
      wr(2, ln(2401, set), rng_data(), '1);
      wait_idle();
      // runs of hits in consecutive cycles from several ports, then misses that show the order
      for (int n = 2; n <= 8; n++) begin
        set = 30 + n;
        for (int w = 0; w < num_ways; w++) begin
          l[w] = ln(2700 + w, set);
          wr(0, l[w], rng_data(), '1);
          wait_idle();
        end
        for (int i = 0; i < n; i++) rd(i % NUM_PORTS, l[(i * 5 + n) % num_ways]);
        wait_idle();
        for (int i = 0; i < 3; i++) begin
          wr(0, ln(2800 + i, set), rng_data(), '1);
          wait_idle();
        end
      end
      // a hit a few cycles before the fill pass that chooses the victim
      for (int k = 0; k < 10; k++) begin
        set = 12 + k;
        for (int w = 0; w < num_ways; w++) begin
          l[w] = ln(2500 + w, set);
          wr(0, l[w], rng_data(), '1);
          wait_idle();
        end
        env.fill_lat_min = 0;
        env.fill_lat_max = 0;
        env.hold_fill = 1;
        rd(1, ln(2600, set));
        while (model.find_active(ln(2600, set)) == null || !model.find_active(ln(2600, set)).ar_seen) tick();
        env.port_gate[0] = 1;
        rd(0, l[0]);
        tick(2);
        env.hold_fill = 0;
        tick(k);
        env.port_gate[0] = 0;
        wait_idle();
      end
      // a run of hits that the fill pass of the same set meets in the pipeline
      for (int k = 0; k < 12; k++) begin
        set = 50 + k;
        for (int w = 0; w < num_ways; w++) begin
          l[w] = ln(2900 + w, set);
          wr(0, l[w], rng_data(), '1);
          wait_idle();
        end
        env.fill_lat_min = 0;
        env.fill_lat_max = 0;
        env.hold_fill = 1;
        rd(1, ln(3000, set));
        while (model.find_active(ln(3000, set)) == null || !model.find_active(ln(3000, set)).ar_seen) tick();
        for (int p = 0; p < NUM_PORTS; p++) env.port_gate[p] = 1;
        for (int i = 0; i < 6; i++) rd(i % NUM_PORTS, l[(i * 2 + 1) % num_ways]);
        tick(2);
        env.hold_fill = 0;
        tick(k);
        for (int p = 0; p < NUM_PORTS; p++) env.port_gate[p] = 0;
        wait_idle();
        for (int i = 0; i < 3; i++) begin
          wr(0, ln(3100 + i, set), rng_data(), '1);
          wait_idle();
        end
      end
      readback();
    endtask

    // a miss followed by hits to the same set from every port, one per cycle
    task test_lru_run();
      line_t l[MAX_WAYS];
      int set;
      set = 10;
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(2100 + w, set);
        wr(0, l[w], rng_data(), '1);
        wait_idle();
      end
      rd(1, l[0]);
      wait_idle();
      wr(2, ln(2200, set), rng_data(), '1);
      wait_idle();
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      rd(0, ln(2150, set + 1));
      wait_idle();
      for (int w = 0; w < num_ways; w++) rd(w % NUM_PORTS, l[w]);
      rd(num_ways % NUM_PORTS, ln(2200, set));
      wait_idle();
      for (int i = 0; i < num_ways; i++) begin
        wr(0, ln(2300 + i, set), rng_data(), '1);
        wait_idle();
      end
    endtask

    // a hit and then a miss to the same set a few cycles apart; the miss evicts the oldest way
    task test_lru_hazard();
      line_t l[MAX_WAYS];
      int set;
      for (int gap = 0; gap < 6; gap++) begin
        set = 70 + gap;
        for (int w = 0; w < num_ways; w++) begin
          l[w] = ln(3200 + w, set);
          wr(0, l[w], rng_data(), '1);
          wait_idle();
        end
        env.port_gate[1] = 1;
        rd(0, l[0]);
        rd(1, ln(3300, set));
        tick(gap);
        env.port_gate[1] = 0;
        wait_idle();
        wr(2, ln(3301, set), rng_data(), '1);
        wait_idle();
      end
    endtask

    // empty masks: writes go downstream, fills are not installed, and the buffer keeps lines in order
    // A line whose word is marked poisoned downstream is fetched while writes merge into its miss.
    // Each case is a list of writes to the marked word in merge order, then a read of the line.
    task poison_merge_case(line_t l, int word, int part, strb_t first, strb_t second);
      poison_t mark;
      mark = poison_t'(1) << word;
      env.phys.set_poison(l, mark);
      model.backing.set_poison(l, mark);
      wr(0, l, rng_data(), first << (word * 8), part, 1);
      if (second != '0) wr(1, l, rng_data(), second << (word * 8), part, 2);
      // a write to another word is never touched by the poison
      wr(2, l, rng_data(), strb_t'(8'h0F) << (((word + 1) % WORDS_PER_LINE) * 8), part, 3);
      rd(3, l, part, 4);
      wait_idle();
      rd(4, l, part, 5);
      wait_idle();
    endtask

    task test_poison_merge();
      int merges_before;
      env.fill_lat_min = 150;
      env.fill_lat_max = 160;
      merges_before = model.stat_merges;
      // partial, then a full-word write
      poison_merge_case(ln(4100, 40), 2, 0, 64'h01, 64'hFF);
      // full-word write, then partial
      poison_merge_case(ln(4101, 41), 5, 0, 64'hFF, 64'h80);
      // two partial writes that cover the word between them
      poison_merge_case(ln(4102, 42), 0, 0, 64'h0F, 64'hF0);
      // one partial write
      poison_merge_case(ln(4103, 43), 7, 0, 64'h3C, 64'h00);
      // the same writes under a mask emptied before the fill pass, so that they leave as a bypass
      set_mask(6, 16'h0001);
      fork
        poison_merge_case(ln(4104, 44), 3, 6, 64'h0F, 64'hF0);
        begin
          tick(60);
          set_mask(6, '0);
        end
      join
      if (model.stat_merges - merges_before < 12) fail($sformatf("only %0d merges", model.stat_merges - merges_before));
      // cases 1, 3 (twice), 4 and 5 (twice) each owe one partial write into the poisoned word
      if (model.stat_poisoned_merges != 6)
        fail($sformatf("%0d merged writes expected SLVERR from the fill's poison, 6 planned", model.stat_poisoned_merges));
      if (model.stat_bypass_fills == 0) fail("the last case did not bypass the cache");
      readback();
    endtask

    task test_bypass();
      line_t x, y;
      set_mask(5, '0);
      set_mask(6, 16'h0001);
      // a write miss and a read miss under the empty mask
      for (int i = 0; i < 4; i++) begin
        wr(i, ln(3700 + i, 20), rng_data(), rand_strb(i == 0 ? 100 : 0), 5);
        rd(i + 1, ln(3710 + i, 20), 5);
      end
      wait_idle();
      // writes merged into a miss whose mask is emptied before its fill pass
      set_mask(7, 16'h0001);
      env.fill_lat_min = 150;
      env.fill_lat_max = 160;
      for (int i = 0; i < 4; i++) wr(i, ln(3720, 21), rng_data(), rand_strb(0), 7, i);
      tick(40);
      set_mask(7, '0);
      wait_idle();
      rd(0, ln(3720, 21), 0);
      wait_idle();
      // full victim X1 waiting for its B, then a partial bypass write X2, then a read
      env.fill_lat_min = 4;
      env.fill_lat_max = 8;
      env.eb_b_lat_min = 200;
      env.eb_b_lat_max = 220;
      x = ln(3730, 22);
      y = ln(3731, 22);
      wr(0, x, rng_data(), '1, 6);
      wait_idle();
      wr(0, y, rng_data(), '1, 6);
      tick(30);
      wr(1, x, byte_at(9, 8'h99), strb_at(9), 5);
      tick(5);
      rd(2, x, 0);
      wait_idle();
      // a full-line bypass write is forwarded to a later miss
      wr(3, ln(3740, 23), rng_data(), '1, 5);
      tick(10);
      rd(4, ln(3740, 23), 0);
      wait_idle();
      // a line refetched, rewritten and evicted again before the first write-back returns
      x = ln(3750, 24);
      y = ln(3751, 24);
      wr(0, x, rng_data(), '1, 6);
      wait_idle();
      wr(0, y, rng_data(), '1, 6);
      tick(30);
      wr(1, x, rng_data(), rand_strb(0), 6);
      tick(40);
      wr(0, y, rng_data(), '1, 6);
      tick(30);
      rd(2, x, 0);
      wait_idle();
      env.eb_b_lat_min = 4;
      env.eb_b_lat_max = 24;
      readback();
    endtask

    // hit latency at the bank boundary
    task test_hit_latency();
      int unsigned uid;
      int lat;
      line_t l;
      for (int i = 0; i < 8; i++) begin
        l = ln(1900 + i, 33 + i);
        rd(i % NUM_PORTS, l);
        wait_idle();
        issue(i % NUM_PORTS, OP_READ, l, 0, 0, 0, '0, '0, uid);
        wait_idle();
        if (!env.issue_cycle.exists(uid) || !env.first_valid_cycle.exists(uid)) begin
          fail("hit latency: read hit not seen");
          continue;
        end
        lat = int'(env.first_valid_cycle[uid]) - int'(env.issue_cycle[uid]);
        if (lat != hit_rsp_latency)
          fail($sformatf("hit latency: response valid %0d cycles after issue into A, specified %0d", lat, hit_rsp_latency));
        else note($sformatf("hit latency %0d cycles from A to the response", lat));
      end
      // five ports hitting back to back
      for (int r = 0; r < 40; r++) for (int p = 0; p < NUM_PORTS; p++) rd(p, ln(1900 + (r + p) % 8, 33 + (r + p) % 8));
      wait_idle();
    endtask

    // exclusive pairs and their failures
    task test_excl();
      line_t l;
      for (int i = 0; i < 30; i++) begin
        l = ln(2000 + i % 6, 50 + i % 3);
        rd(i % NUM_PORTS, l, 0, i % 3, 1);
        if (i % 4 == 1) wr((i + 1) % NUM_PORTS, l, rng_data(), rand_strb(30), 0, 0);
        wr(i % NUM_PORTS, l, rng_data(), rand_strb(30), 0, i % 3, 1);
        wait_idle();
      end
      readback();
    endtask

    // random traffic on a few sets
    task rand_traffic(int n, int nsets, int ntags, int write_pct, int excl_pct, int full_pct, int parts,
                      int mask_every);
      int sets[$];
      int s;
      for (int i = 0; i < nsets; i++) begin
        do s = rng_below(SETS_PER_BANK); while (s inside {sets});
        sets.push_back(s);
      end
      for (int i = 0; i < 3; i++) begin
        line_t l;
        s = sets[rng_below(nsets)];
        l = ln(1 + rng_below(ntags) + 5000 * (s % 3), s);
        env.phys.set_poison(l, poison_t'(1 << rng_below(WORDS_PER_LINE)));
        model.backing.set_poison(l, env.phys.read_poison(l));
      end
      for (int done = 0; done < n; done += (mask_every != 0) ? mask_every : n) begin
        if (mask_every != 0 && done != 0) begin
          logic [MAX_WAYS-1:0] m;
          case (rng_below(6))
            0: m = '0;
            1: m = MAX_WAYS'(1) << rng_below(num_ways);
            2: m = all_ways();
            default: m = MAX_WAYS'(rng64()) & all_ways();
          endcase
          set_mask(rng_below(parts), m);
        end
        rand_burst(sets, (mask_every != 0) ? mask_every : n, ntags, write_pct, excl_pct, full_pct, parts);
      end
      wait_idle(60000);
    endtask

    task rand_traffic_sets(int sets[$], int n, int ntags, int write_pct, int full_pct, int parts);
      rand_burst(sets, n, ntags, write_pct, 0, full_pct, parts);
      wait_idle(60000);
    endtask

    // n requests on the given sets, from random ports and partitions
    task rand_burst(int sets[$], int n, int ntags, int write_pct, int excl_pct, int full_pct, int parts);
      int s, p, part, tag;
      line_t l;
      bit is_write, excl;
      for (int i = 0; i < n; i++) begin
        s = sets[rng_below(sets.size())];
        tag = 1 + rng_below(ntags);
        l = ln(tag + 5000 * (s % 3), s);
        if (env.line_quarantined(l)) continue;
        p = rng_below(NUM_PORTS);
        part = rng_below(parts);
        is_write = rng_percent(write_pct);
        excl = rng_percent(excl_pct);
        if (is_write) wr(p, l, rng_data(), rng_percent(4) ? '0 : rand_strb(full_pct), part, rng_below(4), excl);
        else rd(p, l, part, rng_below(4), excl);
        if (rng_percent(40)) tick(rng_below(3));
      end
    endtask

    task random_knobs();
      env.rsp_ready_pct = rng_percent(30) ? 5 + rng_below(25) : 50 + rng_below(51);
      env.ar_ready_pct = rng_percent(30) ? 5 + rng_below(25) : 40 + rng_below(61);
      env.fill_interleave_pct = rng_below(80);
      env.fill_lat_min = 2 + rng_below(10);
      env.fill_lat_max = env.fill_lat_min + rng_below(60);
      env.fill_gap_pct = rng_below(30);
      env.eb_data_ready_pct = 30 + rng_below(71);
      env.eb_grant_pct = 60 + rng_below(41);
      env.eb_b_lat_min = 2 + rng_below(10);
      env.eb_b_lat_max = env.eb_b_lat_min + rng_below(80);
      env.port_stall_pct = rng_below(30);
    endtask

    task test_rand(int flavour);
      random_knobs();
      case (flavour)
        0: rand_traffic(4000, 3, num_ways + 6, 45, 0, 20, 4, 0);
        1: begin
          env.fill_err_pct = 8;
          rand_traffic(4000, 2, num_ways + 3, 50, 0, 25, 4, 400);
        end
        2: rand_traffic(3000, 4, num_ways * 2, 50, 10, 20, 4, 250);
        4: begin
          // one way per partition: victim choice does not depend on the ranks
          for (int p = 0; p < 4; p++) set_mask(p, MAX_WAYS'(1) << (p * 2 + rng_below(2)));
          rand_traffic(4000, 3, 12, 50, 5, 25, 4, 0);
        end
        default: begin
          for (int p = 0; p < 4; p++) set_quota(p, 1 + rng_below(2));
          rand_traffic(3000, 2, num_ways + 4, 40, 0, 30, 4, 500);
        end
      endcase
      env.fill_err_pct = 0;
      readback();

      // the mix ends with a readback through a mostly stalled response channel and a corrected
      // word that meets a rewrite
      if (flavour == 0) begin
        env.rsp_ready_pct = 10;
        readback();
        env.rsp_ready_pct = 100;
        if (!find_rams()) return;
        correction_meets_rewrite();
        readback();
      end
    endtask

    // engine requests

    task eng_req(logic [PORT_W-1:0] engine, op_e op, line_t line, int part, scope_e scope = SCOPE_LINE,
                 int way = 0);
      if (scope == SCOPE_LINE && op != OP_RELEASE && op != OP_SCRUB) touched[line] = 1;
      env.push_eng(engine, op, line, part, scope, way);
    endtask

    task preload(line_t line, int part);
      eng_req(ENG_LOCK, OP_PRELOAD, line, part);
    endtask

    task release_set(int set, int part);
      eng_req(ENG_LOCK, OP_RELEASE, ln(0, set), part, SCOPE_SET_WAY);
    endtask

    task maint_line(op_e op, line_t line);
      eng_req(ENG_MAINT, op, line, 0);
    endtask

    task maint_way(op_e op, int set, int way, scope_e scope = SCOPE_SET_WAY, int part = 0);
      eng_req(ENG_MAINT, op, ln(0, set), part, scope, way);
    endtask

    task scrub(int set, int way);
      eng_req(ENG_SCRUB, OP_SCRUB, ln(0, set), 0, SCOPE_SET_WAY, way);
    endtask

    task wait_fill_read(line_t l);
      int guard;
      guard = 0;
      while (model.find_active(l) == null || !model.find_active(l).ar_seen) begin
        tick();
        if (++guard > 2000) begin
          fail($sformatf("no fill read for line %h", l));
          return;
        end
      end
    endtask

    // a port read of the preloaded line enters A this many cycles after the preload
    task preload_then_read(line_t l, int part, int delay, output int gap);
      int ei, pi;
      env.clear_logs();
      env.port_gate[0] = 1;
      env.gate_on_engine[0] = delay;
      rd(0, l, 0, 1);
      preload(l, part);
      wr(0, l, byte_at(delay + 3, 8'hA0 + 8'(delay)), strb_at(delay + 3), 0, 2);
      rd(0, l, 0, 3);
      wait_idle();
      ei = ilog_find(int'(SRC_ENGINE), l, 0);
      pi = ilog_find(0, l, 0);
      gap = (ei >= 0 && pi >= 0) ? int'(env.ilog_cycle[pi]) - int'(env.ilog_cycle[ei]) : -1;
    endtask

    // A relocating preload while its partition's mask moves to other ways, the change swept over the
    // cycles around the preload's two cycles at D. The model relocates with the mask as it stands when
    // the preload is performed.
    task test_preload_mask_change();
      line_t b;
      int set, entered, guard, relocs;
      relocs = model.stat_relocations;
      set_mask(5, 16'h000F);
      for (int delay = 0; delay < 10; delay++) begin
        set = 60 + delay;
        set_mask(3, 16'h00F0);
        b = ln(3300 + delay, set);
        wr(1, b, rng_data(), '1, 5);
        wait_idle();
        for (int w = 4; w < 8; w++) begin
          wr(1, ln(3300 + 16 * w + delay, set), rng_data(), '1, 3);
          wait_idle();
        end
        env.clear_logs();
        preload(b, 3);
        guard = 0;
        entered = -1;
        while (entered < 0 && guard < 200) begin
          tick();
          guard++;
          entered = ilog_find(int'(SRC_ENGINE), b, 0);
        end
        if (entered < 0) fail($sformatf("preload of line %h never entered A", b));
        tick(delay);
        ctl.mask[3] = 16'h0F00;
        model.mask[3] = 16'h0F00;
        wait_idle();
        rd(2, b, 0);
        wait_idle();
      end
      if (model.stat_relocations == relocs) fail("no preload relocated a line");
      // new lines in the first mask's ways evict the lines whose write-back came before a change
      set_mask(3, 16'h00F0);
      for (int delay = 0; delay < 10; delay++) begin
        for (int w = 4; w < 8; w++) begin
          wr(1, ln(3700 + 16 * w + delay, 60 + delay), rng_data(), '1, 3);
          wait_idle();
        end
      end
      readback();
    endtask

    // preload: lock in place, lock by another, relocation with dirty and clean victims, a full
    // mask, merges into a preload miss, a preload behind a port miss, the quota
    task test_preload();
      int locks, relocs, fails, busy, quota_rejects, evictions, gap;
      int behind[int];
      line_t a, b, g, h, q1, q2;

      // lock in place, owner change, then another partition's preload fails
      a = ln(3000, 10);
      rd(0, a, 0);
      wait_idle();
      locks = model.stat_preload_locks;
      fails = model.stat_preload_fails;
      preload(a, 1);
      wait_idle();
      preload(a, 2);
      preload(a, 1);
      wait_idle();
      if (model.stat_preload_locks != locks + 2) fail("preload: a hit in the mask was not locked twice");
      if (model.stat_preload_fails != fails + 1) fail("preload: the line locked by another partition did not fail");

      // relocation out of another partition's way, with a dirty victim, and reads right behind it
      set_mask(3, 16'h00F0);
      set_mask(5, 16'h000F);
      for (int rep = 0; rep < 6; rep++) begin
        int set;
        set = 20 + rep;
        b = ln(3100, set);
        wr(1, b, rng_data(), '1, 5);
        wait_idle();
        for (int w = 4; w < 8; w++) begin
          if (rep % 2 == 0) wr(1, ln(3100 + w, set), rng_data(), rand_strb(50), 3);
          else rd(1, ln(3100 + w, set), 3);
          wait_idle();
        end
        relocs = model.stat_relocations;
        evictions = model.stat_evictions;
        preload_then_read(b, 3, rep % 3, gap);
        behind[gap]++;
        if (model.stat_relocations != relocs + 1) fail($sformatf("preload: line %h was not relocated", b));
        if (rep % 2 == 0 && model.stat_evictions != evictions + 1)
          fail($sformatf("preload: relocation of line %h wrote back no dirty victim", b));
      end
      foreach (behind[k]) note($sformatf("preload: port request entered A %0d cycles after the relocation %0d times", k, behind[k]));
      if (!behind.exists(1)) fail("preload: no read entered A one cycle after a relocation");

      // no eviction buffer entry for the dirty victim: the relocation waits and then moves
      b = ln(3150, 28);
      wr(1, b, rng_data(), '1, 5);
      wait_idle();
      for (int w = 4; w < 8; w++) begin
        wr(1, ln(3150 + w, 28), rng_data(), '1, 3);
        wait_idle();
      end
      relocs = model.stat_relocations;
      busy = model.stat_engine_rejects[RSN_EB_FULL];
      env.eb_grant_pct = 0;
      preload(b, 3);
      tick(40);
      env.eb_grant_pct = 100;
      wait_idle();
      if (model.stat_engine_rejects[RSN_EB_FULL] == busy) fail("preload: the relocation met no missing eviction buffer grant");
      if (model.stat_relocations != relocs + 1) fail("preload: the relocation did not follow its retry");

      // relocation into an invalid way of the mask
      b = ln(3200, 30);
      rd(1, b, 5);
      wait_idle();
      relocs = model.stat_relocations;
      preload(b, 3);
      rd(2, b, 0);
      wait_idle();
      if (model.stat_relocations != relocs + 1) fail("preload: relocation into an invalid way did not happen");

      // every way of the mask locked: fills bypass, preloads fail, no locked line is evicted
      set_mask(4, 16'h0300);
      preload(ln(3300, 40), 4);
      preload(ln(3301, 40), 4);
      wait_idle();
      fails = model.stat_preload_fails;
      rd(0, ln(3302, 40), 4);
      wr(1, ln(3303, 40), rng_data(), rand_strb(0), 4);
      preload(ln(3304, 40), 4);
      rd(2, ln(3305, 40), 0);
      wait_idle();
      preload(ln(3305, 40), 4);
      wait_idle();
      if (model.stat_preload_fails != fails + 2) fail("preload: a full locked mask did not fail two preloads");
      rd(3, ln(3300, 40), 4);
      rd(3, ln(3301, 40), 4);
      wait_idle();

      // port misses merge into a preload miss and are answered at its fill pass
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      for (int rep = 0; rep < 2; rep++) begin
        g = ln(3400 + rep, 50);
        env.hold_fill = 1;
        preload(g, 1);
        wait_fill_read(g);
        if (!model.find_active(g).preload) fail("preload: the miss entry is not the preload's");
        wr(1, g, rng_data(), rand_strb(20), 0, 1);
        rd(2, g, 0, 1);
        if (rep == 1) rd(3, g, 2, 1);
        tick(20);
        env.hold_fill = 0;
        wait_idle();
      end
      preload(ln(3400, 50), 2);
      wait_idle();

      // a preload whose fill fails: nothing installed, the merged read answered SLVERR
      fails = model.stat_preload_fails;
      g = ln(3450, 51);
      env.hold_fill = 1;
      env.fill_err_pct = 100;
      preload(g, 1);
      wait_fill_read(g);
      env.fill_err_pct = 0;
      rd(1, g, 0, 1);
      tick(10);
      env.hold_fill = 0;
      wait_idle();
      if (model.stat_preload_fails != fails + 1) fail("preload: a failed fill did not fail the preload");
      if (model.find_way(g) >= 0) fail("preload: a failed fill installed its line");

      // a preload that meets a port miss in flight waits for the install, then locks
      busy = model.reject_count[RSN_LINE_BUSY];
      locks = model.stat_preload_locks;
      h = ln(3500, 60);
      env.hold_fill = 1;
      rd(0, h, 0);
      wait_fill_read(h);
      preload(h, 1);
      tick(30);
      env.hold_fill = 0;
      wait_idle();
      if (model.reject_count[RSN_LINE_BUSY] == busy) fail("preload: no preload met a miss entry in flight");
      if (model.stat_preload_locks != locks + 1) fail("preload: the line was not locked after its install");

      // quota: a second preload miss waits for the first entry
      set_quota(1, 1);
      quota_rejects = model.reject_count[RSN_QUOTA];
      q1 = ln(3600, 61);
      q2 = ln(3601, 62);
      env.hold_fill = 1;
      preload(q1, 1);
      wait_fill_read(q1);
      preload(q2, 1);
      tick(20);
      env.hold_fill = 0;
      wait_idle();
      if (model.reject_count[RSN_QUOTA] == quota_rejects) fail("preload: the second preload miss met no quota");
      set_quota(1, mshrs_per_bank);
      readback();
    endtask

    // release: locked lines go to the oldest ranks and become victims, while fills race with it
    task test_release();
      int set, ri, fi, earlier, later, interleaved, released_first;
      interleaved = 0;
      released_first = 0;
      set_mask(6, 16'h00F0);
      set_mask(7, 16'h0003);
      for (int rep = 0; rep < 4; rep++) begin
        set = 70 + rep;
        preload(ln(4000, set), 7);
        // with every way of the mask locked, a miss bypasses
        for (int w = 0; w < 4; w++) preload(ln(4001 + w, set), 6);
        wait_idle();
        rd(1, ln(4010, set), 6);
        wait_idle();
        // two locked and two unlocked ways, the locked ones the most recent and all dirty, so the
        // victims after the release show the new ranks
        release_set(set, 6);
        wait_idle();
        preload(ln(4001, set), 6);
        preload(ln(4002, set), 6);
        wait_idle();
        for (int w = 0; w < 4; w++) begin
          wr(w % NUM_PORTS, ln(4004 - w, set), rng_data(), rand_strb(30), 0);
          wait_idle();
        end
        env.fill_lat_min = 0;
        env.fill_lat_max = 0;
        env.hold_fill = 1;
        env.clear_logs();
        for (int k = 0; k < 3; k++) rd(k, ln(4020 + k, set), 6);
        for (int k = 0; k < 3; k++) wait_fill_read(ln(4020 + k, set));
        if (rep == 0) begin
          release_set(set, 6);
          tick(2);
          env.hold_fill = 0;
        end else begin
          env.hold_fill = 0;
          tick(rep * 3);
          release_set(set, 6);
        end
        wait_idle();
        ri = dlog_find(int'(SRC_ENGINE), ln(0, set), 1, 0);
        earlier = 0;
        later = 0;
        for (int k = 0; k < 3; k++) begin
          fi = dlog_find(int'(SRC_FILL), ln(4020 + k, set), 1, 0);
          if (ri >= 0 && fi >= 0 && fi < ri) earlier++;
          if (ri >= 0 && fi >= 0 && fi > ri) later++;
        end
        note($sformatf("release: %0d fill passes of the set before the release pass, %0d after", earlier, later));
        if (earlier != 0 && later != 0) interleaved++;
        if (earlier == 0 && later == 3) released_first++;
        // the released lines are evicted oldest first
        for (int k = 0; k < 5; k++) begin
          rd(k % NUM_PORTS, ln(4030 + k, set), 6);
          wait_idle();
        end
        // the other partition's lock survives
        release_set(set, 6);
        rd(2, ln(4040, set), 7);
        rd(3, ln(4041, set), 7);
        wait_idle();
      end
      if (interleaved == 0) fail("release: the release pass never fell between two fill passes of its set");
      if (released_first == 0) fail("release: the release pass never came before the fill passes of its set");
      readback();
    endtask

    // clean, invalidate and clean-invalidate by line, set and way, and partition
    task test_maint();
      line_t l;
      int set, busy, eb_rejects, cleans, invals;
      op_e ops[3];
      ops[0] = OP_CLEAN;
      ops[1] = OP_INVAL;
      ops[2] = OP_CLEAN_INVAL;
      set_mask(2, 16'h0004);
      for (int k = 0; k < 3; k++) begin
        set = 80 + k;
        cleans = model.stat_cleans;
        invals = model.stat_invalidations;
        // by line: dirty, clean, absent and locked
        wr(0, ln(5000, set), rng_data(), rand_strb(30));
        rd(1, ln(5001, set));
        wr(2, ln(5002, set), rng_data(), rand_strb(30));
        wait_idle();
        preload(ln(5002, set), 2);
        wait_idle();
        maint_line(ops[k], ln(5000, set));
        maint_line(ops[k], ln(5001, set));
        maint_line(ops[k], ln(5009, set));
        maint_line(ops[k], ln(5002, set));
        wait_idle();
        // the line after the operation, then written and read again
        rd(3, ln(5000, set));
        wait_idle();
        wr(4, ln(5000, set), rng_data(), rand_strb(30));
        wait_idle();
        // by set and way: dirty, clean, locked and invalid ways
        set = 90 + k;
        for (int w = 0; w < 4; w++) begin
          if (w == 1) rd(w, ln(5010 + w, set));
          else wr(w, ln(5010 + w, set), rng_data(), rand_strb(30));
          wait_idle();
        end
        preload(ln(5012, set), 1);
        wait_idle();
        for (int w = 0; w < 6; w++) maint_way(ops[k], set, w);
        maint_way(ops[k], set, num_ways < MAX_WAYS ? num_ways + 1 : 3);
        wait_idle();
        // by partition: only the ways the partition owns
        set = 100 + k;
        for (int w = 0; w < 4; w++) begin
          wr(w, ln(5020 + w, set), rng_data(), rand_strb(30), w % 2);
          wait_idle();
        end
        preload(ln(5021, set), 1);
        wait_idle();
        for (int w = 0; w < 5; w++) maint_way(ops[k], set, w, SCOPE_PART, 1);
        wait_idle();
        if (k != 1 && model.stat_cleans == cleans) fail($sformatf("maintenance op %0d cleaned no line", ops[k]));
        if (k != 0 && model.stat_invalidations == invals) fail($sformatf("maintenance op %0d invalidated no line", ops[k]));
      end

      // maintenance between an exclusive read and its exclusive write
      for (int round = 0; round < 6; round++) begin
        l = ln(5200 + round, 112 + round);
        wr(0, l, rng_data(), '1, 0, 1);
        wait_idle();
        rd(1, l, 0, 14, 1);
        wait_idle();
        case (round % 3)
          0: maint_line(OP_CLEAN_INVAL, l);
          1: maint_way(OP_INVAL, 112 + round, model.find_way(l));
          default: maint_way(OP_CLEAN_INVAL, 112 + round, model.find_way(l), SCOPE_PART, 0);
        endcase
        wait_idle();
        wr(1, l, rng_data(), ~strb_t'(16'hFF00), 0, 14, 1);
        wait_idle();
        rd(2, l, 0, 3);
        wait_idle();
      end

      // a line request meets a miss entry in flight and acts on the installed line
      busy = model.reject_count[RSN_LINE_BUSY];
      l = ln(5100, 110);
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      env.hold_fill = 1;
      wr(0, l, rng_data(), rand_strb(0));
      wait_fill_read(l);
      maint_line(OP_CLEAN, l);
      tick(20);
      env.hold_fill = 0;
      wait_idle();
      if (model.reject_count[RSN_LINE_BUSY] == busy) fail("maintenance: no line request met a miss entry in flight");

      // no eviction buffer entry: the clean waits
      eb_rejects = model.reject_count[RSN_EB_FULL];
      wr(1, ln(5101, 111), rng_data(), '1);
      wait_idle();
      env.eb_grant_pct = 0;
      maint_line(OP_CLEAN_INVAL, ln(5101, 111));
      tick(40);
      env.eb_grant_pct = 100;
      wait_idle();
      if (model.reject_count[RSN_EB_FULL] == eb_rejects) fail("maintenance: no clean met a missing eviction buffer grant");
      readback();
    endtask

    // scrub: single and double data errors, single and double tag errors, no LRU change
    task test_scrub();
      line_t x, y, z;
      int set, corr, uncorr, tcorr, tuncorr, passes;
      if (!find_rams()) return;
      set = 120;
      x = ln(6000, set);
      y = ln(6001, set);
      z = ln(6002, set);
      wr(0, x, rng_data(), '1);
      wait_idle();
      wr(1, y, rng_data(), '1);
      wait_idle();
      rd(2, z);
      wait_idle();
      learn_word_offsets(x);
      corr = env.err_events[ERR_DATA_CORR];
      uncorr = env.err_events[ERR_DATA_UNCORR];
      passes = env.n_correct_passes;
      quiesce();
      flip_data(x, 3, 1);
      flip_data(y, 5, 2);
      resume();
      for (int w = 0; w < 5; w++) scrub(set, w);
      wait_idle();
      if (env.err_events[ERR_DATA_CORR] != corr + 1)
        fail($sformatf("scrub: %0d corrected data words logged, 1 was planted", env.err_events[ERR_DATA_CORR] - corr));
      if (env.err_events[ERR_DATA_UNCORR] != uncorr + 1)
        fail($sformatf("scrub: %0d uncorrectable data words logged, 1 was planted", env.err_events[ERR_DATA_UNCORR] - uncorr));
      if (env.n_correct_passes != passes + 1) fail("scrub: the corrected word queued no correction pass");
      // a second scrub finds the single error gone and the poison still there
      for (int w = 0; w < 2; w++) scrub(set, w);
      wait_idle();
      if (env.err_events[ERR_DATA_CORR] != corr + 1) fail("scrub: the corrected word was not rewritten");
      if (env.err_events[ERR_DATA_UNCORR] != uncorr + 2) fail("scrub: the poisoned word was not found again");
      // the ranks are as the writes left them: the oldest way of a three-way mask is x's
      set_mask(8, 16'h0007);
      wr(3, ln(6003, set), rng_data(), '1, 8);
      wait_idle();
      if (model.evicted_line.size() == 0 || model.evicted_line[$] != x)
        fail("scrub: the line written first was not the victim");

      // an invalidated way is not read, even when its old data holds an error
      quiesce();
      flip_data(z, 6, 1);
      resume();
      maint_line(OP_INVAL, z);
      wait_idle();
      for (int w = 0; w < num_ways; w++) if (!model.ways[set][w].valid) scrub(set, w);
      wait_idle();
      if (env.err_events[ERR_DATA_CORR] != corr + 1) fail("scrub: an invalid way was read and checked");

      // tag errors in the set of a scrub
      tcorr = env.err_events[ERR_TAG_CORR];
      tuncorr = env.err_events[ERR_TAG_UNCORR];
      for (int k = 0; k < 2; k++) begin
        set = 121 + k;
        for (int w = 0; w < 3; w++) begin
          wr(w, ln(6010 + w, set), rng_data(), '1, 0);
          wait_idle();
        end
        quiesce();
        flip_tag(set, 1, k + 1);
        resume();
        scrub(set, 0);
        wait_idle();
        scrub(set, 1);
        wait_idle();
      end
      if (env.err_events[ERR_TAG_CORR] != tcorr + 1)
        fail($sformatf("scrub: %0d corrected tag entries logged, 1 was planted", env.err_events[ERR_TAG_CORR] - tcorr));
      if (env.err_events[ERR_TAG_UNCORR] != tuncorr + 1)
        fail($sformatf("scrub: %0d uncorrectable tag entries logged, 1 was planted", env.err_events[ERR_TAG_UNCORR] - tuncorr));
      readback();
    endtask

    // cycles from the first to the last scrub request accepted at D since log entry mark
    function void patrol_span(int mark, string what);
      int first, last, accepted, refused;
      first = -1;
      last = -1;
      accepted = 0;
      refused = 0;
      for (int i = mark; i < env.dlog_cycle.size(); i++) begin
        if (env.dlog_src[i] != int'(SRC_ENGINE)) continue;
        if (!env.dlog_accept[i]) begin
          refused++;
          continue;
        end
        if (first < 0) first = int'(env.dlog_cycle[i]);
        last = int'(env.dlog_cycle[i]);
        accepted++;
      end
      note($sformatf("%s: %0d scrub requests accepted at D over %0d cycles, %0d refused", what, accepted,
                     last - first + 1, refused));
    endfunction

    // Every way of a set holds a single error and the patrol meets them back to back, first alone
    // and then while the ports read the same lines. The next patrol finds nothing left.
    task test_scrub_slots();
      line_t l[MAX_WAYS];
      int set, corr, refusals, mark;
      if (!find_rams()) return;
      set = 140;
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(8000 + w, set);
        wr(w % NUM_PORTS, l[w], rng_data(), '1);
        wait_idle();
      end
      learn_word_offsets(l[0]);
      refusals = model.corr.refusals;
      for (int round = 0; round < 2; round++) begin
        quiesce();
        for (int w = 0; w < num_ways; w++) flip_data(l[w], (w + round) % WORDS_PER_LINE, 1);
        resume();
        mark = env.dlog_cycle.size();
        for (int w = 0; w < num_ways; w++) scrub(set, w);
        if (round == 0) begin
          wait_idle();
          patrol_span(mark, "a patrol of the set with every way in error");
        end
        if (round == 1) begin
          for (int i = 0; i < 4 * num_ways; i++) rd(i % NUM_PORTS, l[(i * 5) % num_ways], 0, i % 4);
        end
        wait_idle();
        corr = env.err_events[ERR_DATA_CORR];
        mark = env.dlog_cycle.size();
        for (int w = 0; w < num_ways; w++) scrub(set, w);
        wait_idle();
        if (env.err_events[ERR_DATA_CORR] != corr)
          fail($sformatf("scrub slots, round %0d: the next patrol found %0d single errors left", round,
                         env.err_events[ERR_DATA_CORR] - corr));
        if (round == 0) patrol_span(mark, "a patrol of the set with no error left");
      end
      if (model.corr.refusals == refusals) fail("scrub slots: no scrub was refused for the patrol slot");
      note($sformatf("scrub slots: %0d refusals, %0d patrol passes queued, %0d reads dropped, %0d duplicates",
                     model.corr.refusals - refusals, model.corr.patrol_queued, model.corr.reads_dropped,
                     model.corr.duplicates));
      readback();
    endtask

    // Stuck data bits make every read of two lines ask for a correction, which never helps. The
    // patrol and a maintenance request queued behind it on the engine input still complete.
    task test_scrub_stuck_bit();
      logic [1023:0] row;
      line_t l[MAX_WAYS];
      line_t other;
      int set, bit_index, scrubs, reads, refusals, dropped;
      if (!find_rams()) return;
      set = 150;
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(8100 + w, set);
        wr(w % NUM_PORTS, l[w], rng_data(), '1);
        wait_idle();
      end
      other = ln(8200, set + 1);
      wr(0, other, rng_data(), '1);
      wait_idle();
      learn_word_offsets(l[0]);
      // two lines, so that reads of one find the read slot taken by the other
      quiesce();
      for (int k = 0; k < 2; k++) begin
        ram_read(data_ram, data_row(set, model.find_way(l[k])), row);
        bit_index = word_offset[2 + k] + 9;
        ram_q.push_back('{RAM_STICK, data_ram, data_row(set, model.find_way(l[k])), bit_index, int'(!row[bit_index])});
        model.stick_data(set, model.find_way(l[k]), 2 + k);
        tick(2);
      end
      // the engine input takes runs of grants, so the patrol's requests meet the held slot
      ctl.weight[NUM_PORTS] = WEIGHT_W'(8);
      resume();
      refusals = model.corr.refusals;
      dropped = model.corr.reads_dropped;
      scrubs = model.stat_scrubs;
      reads = 0;
      for (int round = 0; round < 4; round++) begin
        for (int w = 0; w < num_ways; w++) scrub(set, w);
        maint_line(OP_CLEAN, other);
        for (int i = 0; i < 6 * num_ways; i++) begin
          rd(i % (NUM_PORTS - 1), l[i % 2], 0, i % 4);
          reads++;
        end
      end
      wait_idle();
      ctl.weight[NUM_PORTS] = WEIGHT_W'(1);
      if (model.stat_scrubs != scrubs + 4 * num_ways)
        fail($sformatf("stuck bit: %0d of %0d scrubs performed", model.stat_scrubs - scrubs, 4 * num_ways));
      quiesce();
      ram_q.push_back('{RAM_UNSTICK, data_ram, 0, 0, 0});
      model.unstick_data();
      tick(2);
      resume();
      if (model.corr.refusals == refusals) fail("stuck bit: no scrub was refused for the patrol slot");
      if (model.corr.reads_dropped == dropped) fail("stuck bit: no read found the read slot taken");
      note($sformatf("stuck bit: %0d reads of the lines, %0d scrubs refused, %0d reads dropped", reads,
                     model.corr.refusals - refusals, model.corr.reads_dropped - dropped));
      readback();
    endtask

    // engine requests of every kind among random port traffic on a few sets
    task engine_burst(int sets[$], int n);
      int s;
      line_t l;
      for (int i = 0; i < n; i++) begin
        s = sets[rng_below(sets.size())];
        l = ln(7000 + rng_below(num_ways + 6), s);
        case (rng_below(10))
          0: preload(l, rng_below(4));
          1: if (rng_percent(40)) release_set(s, rng_below(4));
          2: begin
            op_e op;
            op = op_e'(int'(OP_CLEAN) + rng_below(3));
            case (rng_below(3))
              0: maint_line(op, l);
              1: maint_way(op, s, rng_below(num_ways));
              default: maint_way(op, s, rng_below(num_ways), SCOPE_PART, rng_below(4));
            endcase
          end
          3: scrub(s, rng_below(num_ways));
          4, 5, 6: rd(rng_below(NUM_PORTS), l, rng_below(4), rng_below(4));
          default: wr(rng_below(NUM_PORTS), l, rng_data(), rand_strb(30), rng_below(4), rng_below(4));
        endcase
        if (rng_percent(30)) tick(rng_below(6));
      end
    endtask

    task engine_masks();
      set_mask(0, all_ways());
      set_mask(1, all_ways() & 16'h00FF);
      set_mask(2, all_ways() & 16'h0F0F);
      set_mask(3, all_ways() & 16'hF000);
    endtask

    task test_rand_engine(int n);
      int sets[$];
      int s;
      for (int i = 0; i < 3; i++) begin
        do s = 130 + rng_below(100); while (s inside {sets});
        sets.push_back(s);
      end
      engine_masks();
      env.fill_lat_min = 4;
      env.fill_lat_max = 40;
      env.eb_b_lat_min = 4;
      env.eb_b_lat_max = 60;
      engine_burst(sets, n);
      wait_idle();
      readback();
    endtask

    // the same under random knobs, with data words and tag entries flipped between rounds
    task test_rand_engine_ecc();
      int sets[$];
      int s;
      if (!find_rams()) return;
      random_knobs();
      engine_masks();
      for (int i = 0; i < 3; i++) begin
        do s = 130 + rng_below(100); while (s inside {sets});
        sets.push_back(s);
      end
      for (int round = 0; round < 10; round++) begin
        engine_burst(sets, 250);
        wait_idle(60000);
        quiesce();
        for (int f = 0; f < 3; f++) begin
          int w;
          s = sets[rng_below(sets.size())];
          w = rng_below(num_ways);
          if (!model.ways[s][w].valid) continue;
          if (!word_offset_known) learn_word_offsets(model.ways[s][w].line);
          if (rng_percent(60)) begin
            int word;
            word = rng_below(WORDS_PER_LINE);
            if (model.data_fault_free(s, w, word)) flip_data(model.ways[s][w].line, word, rng_percent(65) ? 1 : 2);
          end else if (model.tag_fault_free(s)) begin
            flip_tag(s, w, rng_percent(60) ? 1 : 2);
          end
        end
        resume();
      end
      wait_idle(60000);
      readback();
    endtask

    // prefetches

    task prefetch(line_t line, int part, int port = 0);
      touched[line] = 1;
      env.push_pf(line, part, port);
    endtask

    task set_pf_limits(int reserve, int mshr_max);
      quiesce();
      ctl.pf_reserve = (MSHR_W + 1)'(reserve);
      model.pf_reserve = reserve;
      for (int p = 0; p < MAX_PARTS; p++) begin
        ctl.pf_mshr_max[p] = (MSHR_W + 1)'(mshr_max);
        model.pf_mshr_max[p] = mshr_max;
      end
      tick(2);
      resume();
    endtask

    function bit has_text(string text, string part);
      for (int i = 0; i + part.len() <= text.len(); i++) begin
        if (text.substr(i, i + part.len() - 1) == part) return 1;
      end
      return 0;
    endfunction

    // a prefetch that must be dropped for the given reason, with no MSHR taken, and the rule the
    // model names for it when one is given
    task expect_pf_drop(line_t line, int part, string reason, string rule = "");
      int issued, dropped;
      issued = model.stat_pf_issued;
      dropped = model.stat_pf_dropped;
      prefetch(line, part);
      while (env.pf_q.size() != 0 || env.pf_fly.size() != 0 || model.pf_pending) tick();
      tick();
      if (model.stat_pf_issued != issued || model.stat_pf_dropped != dropped + 1)
        fail($sformatf("prefetch of line %h (%s) was not dropped", line, reason));
      else if (model.pf_last_drop == "" || (rule != "" && !has_text(model.pf_last_drop, rule)))
        fail($sformatf("prefetch of line %h (%s) dropped for %s", line, reason, model.pf_last_drop));
      else note($sformatf("prefetch of line %h dropped (%s): %s", line, reason, model.pf_last_drop));
    endtask

    // the set filled with dirty lines of partition 0, oldest first
    task fill_set_dirty(int set, int tag0, output line_t l[MAX_WAYS]);
      for (int w = 0; w < num_ways; w++) begin
        l[w] = ln(tag0 + w, set);
        wr(w % NUM_PORTS, l[w], rng_data(), '1, 0);
        wait_idle();
      end
    endtask

    task test_pf_basic();
      line_t l[MAX_WAYS];
      line_t x, y;
      int issued, installs, useful, evictions, misses, pass_count;

      // prefetches into an idle bank install, and the first demand hit on each is useful
      issued = model.stat_pf_issued;
      for (int i = 0; i < 6; i++) begin
        prefetch(ln(4000 + i, 50 + i), i % 3, i % NUM_PORTS);
        wait_idle();
      end
      if (model.stat_pf_issued != issued + 6 || model.stat_pf_installs != 6)
        fail($sformatf("pf_basic: %0d of 6 prefetches issued, %0d installed", model.stat_pf_issued - issued,
                       model.stat_pf_installs));
      for (int i = 0; i < 6; i++) rd(i % NUM_PORTS, ln(4000 + i, 50 + i), 4);
      wait_idle();
      for (int i = 0; i < 6; i++) rd(i % NUM_PORTS, ln(4000 + i, 50 + i), 4);
      wait_idle();
      if (model.stat_pf_useful_hits != 6) fail($sformatf("pf_basic: %0d useful hits, expected 6", model.stat_pf_useful_hits));

      // a prefetch install takes the oldest rank: the next miss of the set evicts it, clean
      fill_set_dirty(60, 4100, l);
      x = ln(4200, 60);
      evictions = model.stat_evictions;
      prefetch(x, 1);
      wait_idle();
      if (model.stat_evictions != evictions + 1) fail("pf_basic: the prefetch fill did not write back its dirty victim");
      if (model.find_way(l[0]) >= 0) fail("pf_basic: the prefetch fill did not evict the oldest line");
      evictions = model.stat_evictions;
      y = ln(4201, 60);
      wr(0, y, rng_data(), '1, 0);
      wait_idle();
      if (model.find_way(x) >= 0) fail("pf_basic: the miss after the prefetch install kept the prefetched line");
      if (model.stat_evictions != evictions) fail("pf_basic: the miss after the prefetch install wrote back a dirty line");
      misses = model.stat_misses;
      rd(1, x, 1);
      wait_idle();
      if (model.stat_misses != misses + 1) fail("pf_basic: the evicted prefetched line hit");

      // a hit on the prefetched line makes it the newest and clears its flag
      fill_set_dirty(61, 4300, l);
      x = ln(4400, 61);
      prefetch(x, 2);
      wait_idle();
      useful = model.stat_pf_useful_hits;
      rd(2, x, 3);
      wait_idle();
      rd(3, x, 3);
      wait_idle();
      if (model.stat_pf_useful_hits != useful + 1) fail("pf_basic: the prefetched line was not useful exactly once");
      wr(0, ln(4401, 61), rng_data(), '1, 0);
      wait_idle();
      if (model.find_way(x) < 0) fail("pf_basic: the line hit after its prefetch was evicted as the oldest");

      // drops: the line in a way, in a miss entry, in the eviction buffer
      expect_pf_drop(x, 2, "line in a way", "line in way");
      expect_pf_drop(l[3], 5, "line in a way of another owner", "line in way");
      env.hold_fill = 1;
      rd(0, ln(4500, 62), 0);
      wait_fill_read(ln(4500, 62));
      expect_pf_drop(ln(4500, 62), 0, "miss entry", "miss entry");
      env.hold_fill = 0;
      wait_idle();
      env.hold_b = 1;
      fill_set_dirty(63, 4600, l);
      wr(1, ln(4700, 63), rng_data(), '1, 0);
      tick(40);
      expect_pf_drop(l[0], 0, "eviction buffer entry", "eviction buffer");
      env.hold_b = 0;
      wait_idle();

      // drops: an empty mask, a mask whose ways are locked in the set
      set_mask(6, '0);
      expect_pf_drop(ln(4800, 64), 6, "empty mask", "no victim");
      set_mask(6, 16'h0003);
      preload(ln(4801, 65), 6);
      preload(ln(4802, 65), 6);
      wait_idle();
      expect_pf_drop(ln(4803, 65), 6, "mask locked in the set", "no victim");
      release_set(65, 6);
      wait_idle();
      set_mask(6, all_ways());

      // drops: the partition at its quota, a source waiting for an MSHR
      set_quota(7, 1);
      env.hold_fill = 1;
      rd(0, ln(4900, 66), 7);
      wait_fill_read(ln(4900, 66));
      expect_pf_drop(ln(4901, 67), 7, "quota", "quota");
      env.hold_fill = 0;
      wait_idle();
      set_quota(7, mshrs_per_bank);

      // drops: a source waits for an MSHR, or for a quota unit, while the unit is free; the waiter
      // is gated so that it keeps its record
      env.hold_fill = 1;
      for (int i = 0; i < mshrs_per_bank; i++) rd(1 + i % (NUM_PORTS - 1), ln(5000 + i, 70 + i % 8), i % 4);
      tick(60);
      rd(0, ln(5100, 80), 0);
      tick(20);
      if (!model.order.waits(0, WAIT_MSHR)) fail("pf_basic: port 0 does not wait for an MSHR");
      env.port_gate[0] = 1;
      env.hold_fill = 0;
      while (model.count_busy(-1, 0) != 0) tick();
      expect_pf_drop(ln(5101, 81), 1, "source waiting for a free MSHR", "MSHR waiter");
      env.port_gate[0] = 0;
      wait_idle();
      set_quota(8, 1);
      env.hold_fill = 1;
      rd(0, ln(5200, 82), 8);
      wait_fill_read(ln(5200, 82));
      rd(1, ln(5201, 83), 8);
      tick(20);
      if (!model.order.waits(1, WAIT_QUOTA)) fail("pf_basic: port 1 does not wait for a quota unit");
      env.port_gate[1] = 1;
      env.hold_fill = 0;
      while (model.count_busy(8, 0) != 0) tick();
      expect_pf_drop(ln(5202, 84), 8, "source waiting for a free quota unit", "quota waiter");
      env.port_gate[1] = 0;
      wait_idle();
      set_quota(8, mshrs_per_bank);

      // the prefetch takes no hit, miss or monitor event: the counters are checked at the end
      pass_count = model.stat_pf_issued;
      note($sformatf("pf_basic: %0d prefetches issued, %0d dropped", pass_count, model.stat_pf_dropped));
      readback();
    endtask

    // Four prefetches entering A on consecutive idle cycles meet the limits one tighter. At 4 MSHRs
    // and PF_RESERVE 1 the prefetches of four partitions take 3 MSHRs and those of one partition
    // with PF_MSHR_MAX 2 take 2. A larger bank keeps the same number free.
    task pf_burst(int parts, int reserve, int mshr_max, int expected, int tag0);
      int issued, first;
      set_pf_limits(reserve, mshr_max);
      quiesce();
      env.hold_fill = 1;
      env.clear_logs();
      issued = model.stat_pf_issued;
      for (int i = 0; i < 4; i++) prefetch(ln(tag0 + i, 90 + i), (parts == 1) ? 3 : i, i);
      resume();
      tick(30);
      first = ilog_find(int'(SRC_PREFETCH), ln(tag0, 90), 0);
      for (int i = 1; i < 4; i++) begin
        int k;
        k = ilog_find(int'(SRC_PREFETCH), ln(tag0 + i, 90 + i), 0);
        if (first < 0 || k < 0 || env.ilog_cycle[k] != env.ilog_cycle[first] + i)
          fail($sformatf("pf_limits: prefetch %0d did not enter A on the cycle after the one before", i));
      end
      if (model.stat_pf_issued - issued != expected)
        fail($sformatf("pf_limits: %0d of 4 prefetches (%0d partitions, PF_RESERVE %0d, PF_MSHR_MAX %0d) issued, expected %0d",
                       model.stat_pf_issued - issued, parts, reserve, mshr_max, expected));
      else
        note($sformatf("pf_limits: %0d of 4 prefetches issued (%0d partitions, PF_RESERVE %0d, PF_MSHR_MAX %0d)",
                       expected, parts, reserve, mshr_max));
      env.hold_fill = 0;
      wait_idle();
    endtask

    task test_pf_limits();
      int r;
      r = mshrs_per_bank - 3;
      pf_burst(4, r, 2, 3, 6000);
      pf_burst(1, r, 2, 2, 6100);
      pf_burst(4, r - 1, mshrs_per_bank, 4, 6200);
      pf_burst(1, 0, 3, 3, 6300);
      // the limits against demand misses and prefetches mixed
      set_pf_limits(1, 2);
      for (int i = 0; i < 200; i++) begin
        if (rng_percent(50)) prefetch(ln(6400 + rng_below(40), 100 + rng_below(4)), rng_below(3), rng_below(NUM_PORTS));
        else rd(rng_below(NUM_PORTS), ln(6400 + rng_below(40), 100 + rng_below(4)), rng_below(3));
        if (rng_percent(30)) tick(rng_below(4));
      end
      wait_idle();
      set_pf_limits(0, mshrs_per_bank);
      readback();
    endtask

    // demand requests that merge into a prefetch entry, in the cycle after it allocated and later
    task test_pf_merge();
      line_t x;
      int merges, fills;
      for (int k = 0; k < 8; k++) begin
        x = ln(7000 + k, 110 + k);
        merges = model.stat_pf_useful_merges;
        fills = env.n_fill_reads;
        env.port_gate[k % NUM_PORTS] = 1;
        env.gate_on_prefetch[k % NUM_PORTS] = k;
        if (k % 3 == 2) wr(k % NUM_PORTS, x, rng_data(), rand_strb(20), 1 + k % 2);
        else rd(k % NUM_PORTS, x, 1 + k % 2, 0, k % 3 == 1);
        prefetch(x, 1);
        wait_idle();
        if (model.stat_pf_useful_merges + model.stat_pf_useful_hits == merges)
          note($sformatf("pf_merge: the request %0d cycles behind the prefetch of line %h did not use it", k, x));
        if (env.n_fill_reads != fills + 1) fail($sformatf("pf_merge: line %h fetched %0d times", x, env.n_fill_reads - fills));
      end
      // several merges, of which only the first is useful, then a hit that is not
      x = ln(7100, 120);
      env.hold_fill = 1;
      prefetch(x, 2);
      wait_fill_read(x);
      merges = model.stat_pf_useful_merges;
      rd(0, x, 0);
      wr(1, ln(7101, 121), rng_data(), '1, 0);
      rd(2, x, 5);
      tick(20);
      env.hold_fill = 0;
      wait_idle();
      rd(3, x, 0);
      wait_idle();
      if (model.stat_pf_useful_merges != merges + 1) fail("pf_merge: merges into one prefetch entry were not useful once");
      // a write merged into a prefetch entry installs the line dirty, and an exclusive pair succeeds
      x = ln(7200, 122);
      env.hold_fill = 1;
      prefetch(x, 2);
      wait_fill_read(x);
      rd(0, x, 2, 3, 1);
      tick(8);
      wr(0, x, rng_data(), strb_at(5), 2, 3, 1);
      tick(8);
      env.hold_fill = 0;
      wait_idle();
      if (model.stat_failed_excl != 0) fail("pf_merge: the exclusive write after a prefetch failed");
      wr(1, ln(7201, 122), rng_data(), '1, 0);
      wait_idle();
      readback();
    endtask

    // A prefetch fill that fails frees its entry with no log. A read that merged before is
    // answered SLVERR and logged, one that comes in the cycle of the free or later fetches the line.
    task test_pf_fill_error();
      line_t x;
      int drops, logged, refetched;
      env.fill_lat_min = 0;
      env.fill_lat_max = 0;
      refetched = 0;
      for (int k = 0; k < 12; k++) begin
        int fills;
        x = ln(8000 + k, 130 + k);
        env.fill_err_once[x] = beats_t'(1 << rng_below(BEATS_PER_LINE));
        env.hold_fill = 1;
        prefetch(x, 1);
        wait_fill_read(x);
        fills = env.n_fill_reads;
        env.port_gate[0] = 1;
        rd(0, x, 0);
        env.ungate_at[0] = cycle + k;
        env.hold_fill = 0;
        wait_idle();
        if (env.n_fill_reads != fills) refetched++;
      end
      drops = model.stat_pf_fill_drops;
      logged = model.stat_fill_errors;
      note($sformatf("pf_fill_error: %0d failed prefetch fills freed, %0d failed after a merge, %0d reads fetched again",
                     drops, logged, refetched));
      if (drops == 0 || logged == 0 || refetched == 0)
        fail("pf_fill_error: the reads did not fall on both sides of the free");
      if (env.err_events[ERR_DN_FILL] != logged)
        fail($sformatf("pf_fill_error: %0d failed fills logged, expected %0d", env.err_events[ERR_DN_FILL], logged));
      // a failed prefetch fill alone logs nothing, and a preload behind it fetches its own line
      x = ln(8100, 150);
      env.fill_err_once[x] = beats_t'(1);
      env.hold_fill = 1;
      prefetch(x, 3);
      wait_fill_read(x);
      preload(x, 3);
      tick(20);
      env.hold_fill = 0;
      wait_idle();
      if (env.err_events[ERR_DN_FILL] != model.stat_fill_errors) fail("pf_fill_error: a failed prefetch fill was logged");
      if (model.find_way(x) < 0 || !model.ways[model.set_of(x)][model.find_way(x)].lock)
        fail("pf_fill_error: the preload behind a failed prefetch did not lock its line");
      release_set(150, 3);
      env.fill_lat_min = 8;
      env.fill_lat_max = 30;
      readback();
    endtask

    // demand traffic with prefetches in its gaps, random limits, masks and fill errors
    task test_pf_rand(bit errors);
      int sets[$];
      int s;
      random_knobs();
      if (errors) env.fill_err_pct = 6;
      for (int i = 0; i < 3; i++) begin
        do s = rng_below(SETS_PER_BANK); while (s inside {sets});
        sets.push_back(s);
      end
      for (int round = 0; round < 8; round++) begin
        set_pf_limits(rng_below(3), 1 + rng_below(mshrs_per_bank));
        if (round % 3 == 2) set_mask(rng_below(4), MAX_WAYS'(rng64()) & all_ways());
        for (int i = 0; i < 300; i++) begin
          line_t l;
          s = sets[rng_below(sets.size())];
          l = ln(1 + rng_below(num_ways * 3) + 5000 * (s % 3), s);
          if (env.line_quarantined(l)) continue;
          case (rng_below(10))
            0, 1, 2: begin
              // a stream reads the line it prefetched a little later, or never
              prefetch(l, rng_below(4), rng_below(NUM_PORTS));
              if (rng_percent(50)) begin
                tick(rng_below(12));
                rd(rng_below(NUM_PORTS), l, rng_below(4), rng_below(4));
              end
            end
            3, 4, 5: wr(rng_below(NUM_PORTS), l, rng_data(), rand_strb(30), rng_below(4), rng_below(4));
            6: if (rng_percent(20)) preload(l, rng_below(4));
            7: if (rng_percent(20)) release_set(s, rng_below(4));
            default: rd(rng_below(NUM_PORTS), l, rng_below(4), rng_below(4));
          endcase
          if (rng_percent(40)) tick(rng_below(4));
        end
        // a quieter stretch, in which the prefetches find free MSHRs
        wait_idle(60000);
        for (int i = 0; i < 40; i++) begin
          line_t l;
          s = sets[rng_below(sets.size())];
          l = ln(1 + rng_below(num_ways * 3) + 5000 * (s % 3), s);
          if (env.line_quarantined(l)) continue;
          prefetch(l, rng_below(4), rng_below(NUM_PORTS));
          tick(rng_below(6));
          if (rng_percent(60)) rd(rng_below(NUM_PORTS), l, rng_below(4), rng_below(4));
          tick(rng_below(24));
        end
        wait_idle(60000);
      end
      env.fill_err_pct = 0;
      for (int p = 0; p < 4; p++) set_mask(p, all_ways());
      for (int s2 = 0; s2 < sets.size(); s2++) for (int p = 0; p < 4; p++) release_set(sets[s2], p);
      wait_idle();
      note($sformatf("pf_rand: %0d prefetches issued, %0d dropped, %0d installed, %0d useful", model.stat_pf_issued,
                     model.stat_pf_dropped, model.stat_pf_installs, model.stat_pf_useful_merges + model.stat_pf_useful_hits));
      if (model.stat_pf_issued == 0 || model.stat_pf_dropped == 0) fail("pf_rand: prefetches were not both issued and dropped");
      readback();
    endtask

    task run(string test);
      case (test)
        "smoke": test_smoke();
        "dr1": test_dr1();
        "dr2": test_dr2();
        "dr3": test_dr3();
        "dr4": test_dr4();
        "dr5": test_dr5();
        "dr6": test_dr6();
        "tag_stuck": test_tag_stuck();
        "dr10": test_dr10();
        "dr11": test_dr11();
        "hit_latency": test_hit_latency();
        "lru": test_lru();
        "lru_run": test_lru_run();
        "lru_hazard": test_lru_hazard();
        "bypass": test_bypass();
        "zero_strobe": test_zero_strobe();
        "tag_uncorrectable": test_tag_uncorrectable();
        "ecc_data": test_ecc_data();
        "preload_mask_change": test_preload_mask_change();
        "poison_merge": test_poison_merge();
        "rand_ecc": test_rand_ecc();
        "excl": test_excl();
        "rand_mix": test_rand(0);
        "rand_errors": test_rand(1);
        "rand_masks": test_rand(2);
        "rand_quota": test_rand(3);
        "rand_oneway": test_rand(4);
        "preload": test_preload();
        "release": test_release();
        "maint": test_maint();
        "scrub": test_scrub();
        "scrub_slots": test_scrub_slots();
        "scrub_stuck_bit": test_scrub_stuck_bit();
        "rand_engine": test_rand_engine(3000);
        "rand_engine_ecc": test_rand_engine_ecc();
        "pf_basic": test_pf_basic();
        "pf_limits": test_pf_limits();
        "pf_merge": test_pf_merge();
        "pf_fill_error": test_pf_fill_error();
        "pf_rand": test_pf_rand(0);
        "pf_rand_errors": test_pf_rand(1);
        default: fail($sformatf("unknown test %s", test));
      endcase
      wait_idle();
    endtask
  endclass

endpackage
