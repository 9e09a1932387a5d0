module tb_xmon
  import sbk_pkg::*;
  import tb_frontend_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int NUM_BANKS = 4
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;
  always @(negedge clk) cycle++;

  // cycle watchdog
  always @(negedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle watchdog after %0d cycles", CYCLE_LIMIT);
  end

  sbk_xmon_if xmon[NUM_BANKS] ();

  sbk_xmon #(
      .NUM_BANKS(NUM_BANKS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .xmon (xmon)
  );

  typedef struct {
    bit valid;
    bit write;
    bit excl;
    int port;
    int id;
    longint unsigned line;
    bit commit;
  } check_t;

  check_t now[NUM_BANKS];
  check_t drive[NUM_BANKS];
  logic [NUM_BANKS-1:0] hit;

  // request at C and the hold of D, which choose the lookup made one cycle ahead
  check_t ahead[NUM_BANKS];
  check_t ahead_drive[NUM_BANKS];
  bit hold[NUM_BANKS];
  bit hold_drive[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign xmon[b].valid = drive[b].valid;
    assign xmon[b].write = drive[b].write;
    assign xmon[b].excl = drive[b].excl;
    assign xmon[b].port = PORT_W'(drive[b].port);
    assign xmon[b].axi_id = S_ID_W'(drive[b].id);
    assign xmon[b].line = LINE_ADDR_W'(drive[b].line);
    assign xmon[b].commit = drive[b].commit;
    assign xmon[b].hold = hold_drive[b];
    assign xmon[b].c_port = PORT_W'(ahead_drive[b].port);
    assign xmon[b].c_axi_id = S_ID_W'(ahead_drive[b].id);
    assign xmon[b].c_line = LINE_ADDR_W'(ahead_drive[b].line);
    assign hit[b] = xmon[b].hit;
  end

  // reservations as the testbench keeps them
  bit valid[16];
  int owner_port[16];
  int owner_id[16];
  longint unsigned owner_line[16];
  longint unsigned stamp[16];
  longint unsigned clock;
  bit expect_hit[NUM_BANKS];

  function automatic bit holds(input int p, input int i, input longint unsigned l);
    foreach (valid[k])
    if (valid[k] && owner_port[k] == p && owner_id[k] == i && owner_line[k] == l) return 1;
    return 0;
  endfunction

  function automatic void model_reset();
    foreach (valid[k]) valid[k] = 0;
    clock = 0;
  endfunction

  // one cycle of updates
  function automatic void model_cycle();
    bit held_pair[16];
    bit kept[16];
    bit taken[16];
    int order[$];
    for (int k = 0; k < 16; k++) begin
      held_pair[k] = valid[k];
      kept[k] = 0;
      taken[k] = 0;
    end
    for (int k = 0; k < 16; k++) if (!valid[k]) order.push_back(k);
    begin
      int rest[$];
      for (int k = 0; k < 16; k++) if (valid[k]) rest.push_back(k);
      rest.sort() with (stamp[item]);
      foreach (rest[k]) order.push_back(rest[k]);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (now[b].valid && !now[b].write && now[b].excl) begin
        for (int k = 0; k < 16; k++) begin
          if (valid[k] && owner_port[k] == now[b].port && owner_id[k] == now[b].id) kept[k] = 1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (now[b].commit && now[b].write && (!now[b].excl || expect_hit[b])) begin
        for (int k = 0; k < 16; k++) begin
          bit own;
          own = owner_port[k] == now[b].port && owner_id[k] == now[b].id;
          if (valid[k] && owner_line[k] == now[b].line && !own) valid[k] = 0;
          if (valid[k] && own && now[b].excl) valid[k] = 0;
        end
      end
      if (now[b].commit && !now[b].write && now[b].excl) begin
        int target;
        target = -1;
        for (int k = 0; k < 16; k++) begin
          if (held_pair[k] && owner_port[k] == now[b].port && owner_id[k] == now[b].id) target = k;
        end
        if (target < 0) begin
          foreach (order[k]) begin
            if (target < 0 && !kept[order[k]] && !taken[order[k]]) target = order[k];
          end
        end
        taken[target] = 1;
        held_pair[target] = 1;
        valid[target] = 1;
        owner_port[target] = now[b].port;
        owner_id[target] = now[b].id;
        owner_line[target] = now[b].line;
        stamp[target] = ++clock;
      end
    end
  endfunction
  int checks;
  int hits;
  int held_checks;
  int held_hits;
  int unsigned seed;

  function automatic check_t random_check(input int bank);
    check_t c;
    c.valid = chance(80);
    c.write = chance(50);
    c.excl = chance(70);
    c.port = rnd(0, 4);
    c.id = rnd(0, 3);
    c.line = longint'(rnd(0, 3)) * longint'(NUM_BANKS) + longint'(bank);
    c.commit = c.valid && chance(85);
    return c;
  endfunction

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      for (int b = 0; b < NUM_BANKS; b++) begin
        expect_hit[b] = holds(now[b].port, now[b].id, now[b].line);
        if (now[b].valid) begin
          checks++;
          hits += expect_hit[b];
          if (hold[b]) begin
            held_checks++;
            held_hits += expect_hit[b];
          end
          if (hit[b] != expect_hit[b]) begin
            fail($sformatf(
                 "bank %0d: hit %0d, expected %0d for port %0d id %0d line %0d",
                 b,
                 hit[b],
                 expect_hit[b],
                 now[b].port,
                 now[b].id,
                 now[b].line
                 ));
          end
        end
      end
      model_cycle();
      for (int b = 0; b < NUM_BANKS; b++) next_stage(b);
      drive <= now;
      ahead_drive <= ahead;
      hold_drive <= hold;
    end
  endtask

  // Moves the request at C to D, or keeps the one at D while D holds, or leaves D empty while C
  // holds. A request that holds at D makes no commit.
  function automatic void next_stage(input int bank);
    if (!hold[bank] && chance(5)) begin
      now[bank] = '{default: 0};
    end else if (!hold[bank]) begin
      now[bank]   = ahead[bank];
      ahead[bank] = random_check(bank);
    end
    now[bank].commit = now[bank].valid && chance(85);
    hold[bank] = now[bank].valid && chance(20);
    if (hold[bank]) now[bank].commit = 0;
  endfunction

  function automatic void clear_stages();
    for (int b = 0; b < NUM_BANKS; b++) begin
      now[b]   = '{default: 0};
      ahead[b] = '{default: 0};
      hold[b]  = 0;
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(longint'(seed));
    model_reset();
    clear_stages();
    drive = now;
    ahead_drive = ahead;
    hold_drive = hold;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run(20000);

    // reset in the middle of traffic drops every reservation
    rst_n <= 1'b0;
    clear_stages();
    drive <= now;
    ahead_drive <= ahead;
    hold_drive <= hold;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    run(20000);

    if (hits == 0) fail("no check found a reservation");
    if (held_hits == 0) fail("no check held at D found a reservation");
    if (errors == 0)
      $display(
          "PASS xmon: %0d checks at %0d banks, %0d hits, %0d held at D, %0d of them hits",
          checks,
          NUM_BANKS,
          hits,
          held_checks,
          held_hits
      );
    else $fatal(1, "FAIL xmon: %0d errors", errors);
    $finish;
  end

endmodule
