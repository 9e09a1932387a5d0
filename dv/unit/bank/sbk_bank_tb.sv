module sbk_bank_tb;
  import sbk_pkg::*;
  import sbk_bank_tb_pkg::*;
  import sbk_bank_tb_env_pkg::*;
  import sbk_bank_tb_test_pkg::*;

  parameter int unsigned NUM_BANKS = 4;
  parameter int unsigned BANK_INDEX = 2;
  parameter int unsigned NUM_WAYS = 16;
  parameter int unsigned MSHRS_PER_BANK = 16;
  parameter int unsigned NUM_PARTITIONS = 16;
  // cycles from the issue into stage A to the first cycle of rsp.valid for an uncontended read hit
  parameter int unsigned HIT_RSP_LATENCY = 6;
  parameter int unsigned CYCLE_LIMIT = 400000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  sbk_bank_req_if req ();
  sbk_bank_stat_if stat ();
  sbk_queue_if fill_q ();
  sbk_queue_if correct_q ();
  sbk_wbuf_if wbuf ();
  sbk_xmon_if xmon ();
  sbk_rsp_if rsp ();
  sbk_fill_if fill ();
  sbk_eb_if eb ();
  sbk_cfg_if cfg ();
  sbk_evt_if evt ();
  sbk_bank_tb_ctl_if ctl (.clk(clk));

  assign cfg.mask = ctl.mask;
  assign cfg.quota = ctl.quota;
  assign cfg.weight = ctl.weight;
  assign cfg.pf_reserve = ctl.pf_reserve;
  assign cfg.pf_mshr_max = ctl.pf_mshr_max;

  sbk_bank #(
      .BANK_INDEX    (BANK_INDEX),
      .NUM_BANKS     (NUM_BANKS),
      .NUM_WAYS      (NUM_WAYS),
      .MSHRS_PER_BANK(MSHRS_PER_BANK),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .stat     (stat),
      .fill_q   (fill_q),
      .correct_q(correct_q),
      .wbuf     (wbuf),
      .xmon     (xmon),
      .rsp      (rsp),
      .fill     (fill),
      .eb       (eb),
      .cfg      (cfg),
      .evt      (evt)
  );

  sbk_bank_tb_env u_env (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .stat     (stat),
      .fill_q   (fill_q),
      .correct_q(correct_q),
      .wbuf     (wbuf),
      .xmon     (xmon),
      .rsp      (rsp),
      .fill     (fill),
      .eb       (eb),
      .evt      (evt),
      .weight   (ctl.weight)
  );

  // counter events against the model, per partition, and the occupancy they add up to against the
  // lines the model holds
  function automatic void check_counters(bank_env env);
    int held[MAX_PARTS];
    int total_inc;
    total_inc = 0;
    for (int p = 0; p < MAX_PARTS; p++) held[p] = 0;
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) if (model.ways[s][w].valid) held[model.ways[s][w].owner]++;
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      total_inc += env.perf_occ_inc[p];
      if (env.perf_hit[p] != model.cnt_hit[p] || env.perf_miss[p] != model.cnt_miss[p] ||
          env.perf_writeback[p] != model.cnt_writeback[p])
        fail($sformatf("partition %0d counter events: hit %0d miss %0d writeback %0d, expected %0d %0d %0d", p,
                       env.perf_hit[p], env.perf_miss[p], env.perf_writeback[p], model.cnt_hit[p], model.cnt_miss[p],
                       model.cnt_writeback[p]));
      if (env.perf_pf_issued[p] != model.cnt_pf_issued[p] || env.perf_pf_useful[p] != model.cnt_pf_useful[p])
        fail($sformatf("partition %0d prefetch events: issued %0d useful %0d, expected %0d %0d", p, env.perf_pf_issued[p],
                       env.perf_pf_useful[p], model.cnt_pf_issued[p], model.cnt_pf_useful[p]));
      if (env.perf_occ_inc[p] != model.cnt_occ_inc[p] || env.perf_occ_dec[p] != model.cnt_occ_dec[p])
        fail($sformatf("partition %0d occupancy events: %0d up %0d down, expected %0d up %0d down", p,
                       env.perf_occ_inc[p], env.perf_occ_dec[p], model.cnt_occ_inc[p], model.cnt_occ_dec[p]));
      if (int'(env.perf_occ_inc[p]) - int'(env.perf_occ_dec[p]) != held[p])
        fail($sformatf("partition %0d occupancy from events %0d, the model holds %0d lines of it", p,
                       int'(env.perf_occ_inc[p]) - int'(env.perf_occ_dec[p]), held[p]));
    end
    note($sformatf("counter events checked: %0d occupancy increments over all partitions", total_inc));
  endfunction

  initial begin
    string test;
    int unsigned seed;
    int waited;
    bank_env env;
    bank_tests tests;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("verbose")) verbose = 1;
    rng_seed(longint'(seed));
    model = new(NUM_BANKS, BANK_INDEX, NUM_WAYS, MSHRS_PER_BANK, NUM_PARTITIONS);
    env = new(NUM_BANKS, BANK_INDEX);
    u_env.env = env;
    tests = new(ctl, env, NUM_WAYS, MSHRS_PER_BANK, HIT_RSP_LATENCY);
    for (int p = 0; p < MAX_PARTS; p++) begin
      ctl.mask[p] = MAX_WAYS'((32'h1 << NUM_WAYS) - 1);
      ctl.quota[p] = (MSHR_W + 1)'(MSHRS_PER_BANK);
      ctl.pf_mshr_max[p] = (MSHR_W + 1)'(MSHRS_PER_BANK);
    end
    ctl.pf_reserve = '0;
    for (int i = 0; i <= NUM_PORTS; i++) ctl.weight[i] = WEIGHT_W'(1);
    $display("bank testbench: test %s seed %0d, %0d banks (index %0d), %0d ways, %0d MSHRs", test, seed, NUM_BANKS,
             BANK_INDEX, NUM_WAYS, MSHRS_PER_BANK);

    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    waited = 0;
    while (!stat.init_done) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) $fatal(1, "bank testbench: reset sweep did not finish within 5000 cycles");
    end
    note($sformatf("reset sweep done after %0d cycles", waited));

    tests.run(test);

    model.end_check();
    check_counters(env);
    model.report();
    $display("bench: %0d issues, %0d accepts, %0d rejects, %0d responses, %0d fill reads, %0d write-backs, %0d forwards, %0d cycles",
             env.n_issues, env.n_accepts, env.n_rejects, env.n_responses, env.n_fill_reads, env.n_writebacks,
             env.n_forwards, cycle);
    $display("bench: error events: data corrected %0d, data uncorrectable %0d, tag corrected %0d, tag uncorrectable %0d; correction passes %0d",
             env.err_events[ERR_DATA_CORR], env.err_events[ERR_DATA_UNCORR], env.err_events[ERR_TAG_CORR],
             env.err_events[ERR_TAG_UNCORR], env.n_correct_passes);
    $display("bench: wait order: %0d joins, at most %0d sources waiting, %0d refusals of a hidden resource, %0d refusals of a first, %0d units taken by a waiter with others waiting, %0d buffer done, %0d cycles of buffer want",
             model.order.joins, model.order.most_waiting, env.n_order_hidden, env.n_order_first_refused,
             env.n_first_served, env.n_eb_done, env.n_want_cycles);
    if (error_count != 0) $fatal(1, "bank testbench: test %s FAILED with %0d errors", test, error_count);
    $display("PASS bank %s: %0d requests answered, %0d fill passes, %0d dirty evictions, %0d rejects checked", test,
             env.n_responses, model.stat_installs + model.stat_bypass_fills, model.stat_evictions, model.stat_rejects);
    $finish;
  end

  // the run stops once enough errors are in, or at the cycle limit
  always @(negedge clk) begin
    if (error_count >= error_limit) begin
      if (u_env.env != null) u_env.env.dump();
      $fatal(1, "bank testbench: stopped after %0d errors", error_count);
    end
    if (cycle > CYCLE_LIMIT) $fatal(1, "bank testbench: cycle limit %0d reached", CYCLE_LIMIT);
  end

endmodule
