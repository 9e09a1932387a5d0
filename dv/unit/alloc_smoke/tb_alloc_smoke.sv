module tb_alloc_smoke;
  import sbk_pkg::*;

  parameter int unsigned NUM_WAYS = 16;
  parameter int unsigned NUM_PARTITIONS = 16;

  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));
  // the shortest epoch
  localparam int unsigned EPOCH_MIN = 65536;

  typedef logic [MAX_PARTS-1:0][MAX_WAYS-1:0] masks_t;
  typedef logic [UMON_COUNTERS-1:0][UMON_CNT_W-1:0] slot_counters_t;

  logic clk;
  logic rst_n;

  sbk_umon_if umon ();
  sbk_mask_if mask ();

  sbk_alloc #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .umon (umon),
      .mask (mask)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // mask table stand-in: software loads and engine commits
  masks_t active_q;
  masks_t load_value;
  logic   load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < MAX_PARTS; p++) active_q[p] <= (p < NUM_PARTITIONS) ? WAY_MASK : '0;
    end else begin
      for (int p = 0; p < MAX_PARTS; p++) begin
        if (p >= NUM_PARTITIONS) begin
          active_q[p] <= '0;
        end else if (mask.alloc_commit && mask.alloc_part_sel[p]) begin
          active_q[p] <= mask.alloc_mask[p] & WAY_MASK;
        end else if (load) begin
          active_q[p] <= load_value[p] & WAY_MASK;
        end
      end
    end
  end

  assign mask.active = active_q;

  // outcome of one epoch end
  int   cycle;
  int   epoch_cycle;
  int   busy_cycles;
  int   commits;
  int   irqs;
  int   commit_cycle;
  int   irq_cycle;
  int   err_clear_cycle;
  int   errors;
  logic err_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (umon.alloc_busy) busy_cycles <= busy_cycles + 1;
      if (mask.alloc_commit) begin
        commits      <= commits + 1;
        commit_cycle <= cycle;
        if (!umon.alloc_busy) fail("commit outside a run");
      end
      if (umon.epoch_irq) begin
        irqs      <= irqs + 1;
        irq_cycle <= cycle;
      end
      if (err_seen && !umon.alloc_err) err_clear_cycle <= cycle;
      err_seen <= umon.alloc_err;
    end
  end

  function automatic void fail(input string what);
    $error("FAIL: %s", what);
    errors++;
  endfunction

  task automatic clear_inputs();
    umon.bind_enable = '0;
    umon.bind_part   = '0;
    umon.bind_write  = '0;
    umon.epoch_len   = '0;
    umon.auto_alloc  = 1'b1;
    umon.pool        = 16'hFFFF;
    umon.pin         = '0;
    umon.min_ways    = '0;
    umon.part_auto   = '0;
    umon.read_slot   = '0;
    umon.read_index  = '0;
    umon.epoch_end   = 1'b0;
    umon.count       = '0;
  endtask

  task automatic bind_slot(input int slot, input int part, input logic auto_alloc);
    umon.bind_enable[slot] = 1'b1;
    umon.bind_part[slot]   = PART_W'(part);
    if (part < MAX_PARTS) umon.part_auto[part] = auto_alloc;
  endtask

  // C1 to C16 from a list, the miss counter set high to show that it is not used
  task automatic set_counters(input int slot, input int values[16]);
    for (int k = 0; k < 16; k++) umon.count[slot][k] = UMON_CNT_W'(values[k]);
    umon.count[slot][UMON_MISS_INDEX] = '1;
  endtask

  task automatic load_masks(input masks_t value);
    @(negedge clk);
    load_value = value;
    load       = 1'b1;
    @(negedge clk);
    load = 1'b0;
  endtask

  // Pulses epoch_end, then changes every input so that a run that reads past its snapshot is seen,
  // and waits for the interrupt and a few idle cycles.
  task automatic end_epoch(input masks_t scramble);
    busy_cycles     = 0;
    commits         = 0;
    irqs            = 0;
    commit_cycle    = -1;
    irq_cycle       = -1;
    err_clear_cycle = -1;
    @(negedge clk);
    umon.epoch_end = 1'b1;
    epoch_cycle    = cycle;
    @(negedge clk);
    umon.epoch_end = 1'b0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      for (int k = 0; k < UMON_COUNTERS; k++) umon.count[s][k] = UMON_CNT_W'($urandom);
    end
    umon.pool     = 16'(~umon.pool);
    umon.pin      = 16'(~umon.pin);
    umon.min_ways = ~umon.min_ways;
    load_value    = scramble;
    load          = 1'b1;
    @(negedge clk);
    load = 1'b0;
    for (int wait_cycles = 0; irqs == 0; wait_cycles++) begin
      if (wait_cycles > EPOCH_MIN) begin
        fail("no epoch interrupt within the shortest epoch");
        break;
      end
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    if (irqs != 1) fail($sformatf("%0d epoch interrupts, expected 1", irqs));
    if (umon.alloc_busy) fail("still busy after the interrupt");
  endtask

  // the engine took part: one commit, then the interrupt and the error clear
  task automatic expect_commit(input string name, input logic [MAX_PARTS-1:0] sel,
                               input masks_t expected);
    if (commits != 1) begin
      fail($sformatf("%s: %0d commits, expected 1", name, commits));
      return;
    end
    if (irq_cycle < commit_cycle) fail($sformatf("%s: interrupt before the commit", name));
    if (err_clear_cycle != -1 && err_clear_cycle <= commit_cycle) begin
      fail($sformatf("%s: ALLOC_ERR cleared before the commit", name));
    end
    if (umon.alloc_err) fail($sformatf("%s: ALLOC_ERR still set after the commit", name));
    if (mask.alloc_part_sel != sel) begin
      fail($sformatf("%s: partitions %h, expected %h", name, mask.alloc_part_sel, sel));
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      if (active_q[p] != expected[p]) begin
        fail($sformatf(
             "%s: mask of partition %0d is %h, expected %h", name, p, active_q[p], expected[p]));
      end
    end
    if (busy_cycles >= EPOCH_MIN) fail($sformatf("%s: busy for %0d cycles", name, busy_cycles));
    $display("%s: committed, busy %0d cycles", name, busy_cycles);
  endtask

  task automatic expect_no_change(input string name, input logic err, input int busy,
                                  input masks_t expected);
    if (commits != 0) fail($sformatf("%s: %0d commits, expected none", name, commits));
    if (umon.alloc_err !== err) fail($sformatf("%s: ALLOC_ERR is %b", name, umon.alloc_err));
    if (busy == 0 && busy_cycles != 0)
      fail($sformatf("%s: busy for %0d cycles", name, busy_cycles));
    if (busy != 0 && busy_cycles == 0) fail($sformatf("%s: never busy", name));
    if (busy == 0 && irq_cycle != epoch_cycle + 1) begin
      fail($sformatf("%s: interrupt %0d cycles after the epoch end", name, irq_cycle - epoch_cycle
           ));
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      if (active_q[p] != expected[p]) begin
        fail($sformatf(
             "%s: mask of partition %0d is %h, expected %h", name, p, active_q[p], expected[p]));
      end
    end
    $display("%s: no change, ALLOC_ERR %b", name, umon.alloc_err);
  endtask

  function automatic masks_t reset_masks();
    masks_t value;
    for (int p = 0; p < MAX_PARTS; p++) value[p] = (p < NUM_PARTITIONS) ? WAY_MASK : '0;
    return value;
  endfunction

  // Two participants with every way and equal curves: slot 0 wins each tie at one way until its
  // curve is used up after eight, then slot 1 takes the other eight, one per round.
  task automatic case_example();
    masks_t start;
    masks_t expected;
    int     curve    [16] = '{100, 100, 100, 100, 100, 100, 100, 100, 0, 0, 0, 0, 0, 0, 0, 0};
    clear_inputs();
    bind_slot(0, 3, 1'b1);
    bind_slot(1, 5, 1'b1);
    set_counters(0, curve);
    set_counters(1, curve);
    start = reset_masks();
    load_masks(start);
    end_epoch(start);
    expected    = start;
    expected[3] = 16'h00FF;
    expected[5] = 16'hFF00;
    expect_commit("example", 16'h0028, expected);
  endtask

  // Pool 0x00FF. Slot 0 (partition 1) has a cliff at four ways, slot 2 (partition 2) a falling
  // curve. Rounds: slot 2 +1 (30 > 70/4), slot 2 +1 (20 > 70/4), slot 0 +4 (70/4 > 5),
  // slot 2 +1 (5 > 0), then every utility is 0 and the last way goes to slot 0: counts 5 and 3.
  // Keep: slot 0 keeps ways 0-3 of 0x000F, slot 2 keeps 4-6 of 0x00F0. Fill: slot 0 takes way 7.
  task automatic case_extents();
    masks_t start;
    masks_t expected;
    int     cliff    [16] = '{10, 0, 0, 60, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int     falling  [16] = '{30, 20, 5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    clear_inputs();
    bind_slot(0, 1, 1'b1);
    bind_slot(2, 2, 1'b1);
    umon.pool = 16'h00FF;
    set_counters(0, cliff);
    set_counters(2, falling);
    start    = reset_masks();
    start[1] = 16'h0F0F;
    start[2] = 16'h30F0;
    start[7] = 16'h00FF;
    load_masks(start);
    end_epoch(start);
    expected    = start;
    expected[1] = 16'h0F8F;
    expected[2] = 16'h3070;
    expect_commit("extents", 16'h0006, expected);
  endtask

  // Pins 0x8001. Way 0 is held only by slot 1, so it goes there. Way 15 is held by no participant
  // and leaves the pool (N = 15), though partition 9, which does not take part, keeps it.
  // Starts: slot 0 max(2, 0) = 2, slot 1 max(0, 1) = 1, R = 12. Slot 0 (utility 50) takes C3-C6,
  // then slot 1 (40) takes the other 8: counts 6 and 9. Keep: slot 0 keeps ways 1-6, slot 1 keeps
  // 8-14 beside way 0. Fill: slot 1 takes way 7.
  task automatic case_pins();
    masks_t start;
    masks_t expected;
    int     short_curve[16] = '{50, 50, 50, 50, 50, 50, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int     flat       [16] = '{40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40, 40};
    clear_inputs();
    bind_slot(0, 0, 1'b1);
    bind_slot(1, 1, 1'b1);
    umon.pin         = 16'h8001;
    umon.min_ways[0] = 5'd2;
    set_counters(0, short_curve);
    set_counters(1, flat);
    start    = reset_masks();
    start[0] = 16'h00FE;
    start[1] = 16'h7F01;
    start[9] = 16'h8000;
    load_masks(start);
    end_epoch(reset_masks());
    expected    = reset_masks();
    expected[0] = 16'h007E;
    expected[1] = 16'h7F81;
    expect_commit("pins", 16'h0003, expected);
  endtask

  // minima 9 + 8 exceed the 16 pool ways: no mask changes and ALLOC_ERR is set
  task automatic case_minima();
    masks_t start;
    clear_inputs();
    bind_slot(0, 4, 1'b1);
    bind_slot(1, 6, 1'b1);
    umon.min_ways[4] = 5'd9;
    umon.min_ways[6] = 5'd8;
    start    = reset_masks();
    start[4] = 16'h000F;
    load_masks(start);
    end_epoch(start);
    expect_no_change("minima", 1'b1, 1, start);
  endtask

  // with AUTO_ALLOC_EN clear only the interrupt comes, and ALLOC_ERR keeps its value
  task automatic case_disabled(input logic err);
    masks_t start;
    int     curve [16] = '{9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9};
    clear_inputs();
    umon.auto_alloc = 1'b0;
    bind_slot(0, 3, 1'b1);
    set_counters(0, curve);
    start = reset_masks();
    load_masks(start);
    end_epoch(start);
    expect_no_change("disabled", err, 0, start);
  endtask

  // no participant: slot 0 enabled without AUTO, slot 1 disabled with AUTO
  task automatic case_no_participant(input logic err);
    masks_t start;
    clear_inputs();
    bind_slot(0, 3, 1'b0);
    umon.part_auto[4] = 1'b1;
    umon.bind_part[1] = 4'd4;
    start = reset_masks();
    load_masks(start);
    end_epoch(start);
    expect_no_change("no participant", err, 0, start);
  endtask

  // All utilities 0. Participants slots 1, 3 and 6 (partitions 2, 10 and 11); slot 4 repeats
  // partition 10 with high counters and slot 5's partition 12 is not automatic, so neither takes
  // part. Pool 0x0FF0, starts 1, 0, 2, R = 5 handed out 1, 3, 6, 1, 3: counts 3, 2 and 3.
  // Keep: slot 1 keeps ways 4-6, slot 3 keeps way 7, slot 6 holds nothing. Fill: slot 3 takes way
  // 8, slot 6 takes 9-11.
  task automatic case_zero_utility();
    masks_t start;
    masks_t expected;
    int zero[16] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int high[16] = '{900, 800, 700, 600, 500, 400, 300, 200, 100, 90, 80, 70, 60, 50, 40, 30};
    clear_inputs();
    bind_slot(1, 2, 1'b1);
    bind_slot(3, 10, 1'b1);
    bind_slot(4, 10, 1'b1);
    bind_slot(5, 12, 1'b0);
    bind_slot(6, 11, 1'b1);
    umon.pool         = 16'h0FF0;
    umon.min_ways[2]  = 5'd1;
    umon.min_ways[11] = 5'd2;
    set_counters(1, zero);
    set_counters(3, zero);
    set_counters(4, high);
    set_counters(5, high);
    set_counters(6, zero);
    start     = reset_masks();
    start[10] = 16'h00F0;
    start[11] = 16'h0000;
    start[12] = 16'h0FF0;
    load_masks(start);
    end_epoch(start);
    expected     = start;
    expected[2]  = 16'hF07F;
    expected[10] = 16'h0180;
    expected[11] = 16'h0E00;
    expect_commit("zero utility", 16'h0C04, expected);
  endtask

  // Equal flat curves on slots 2 and 5 and four pool ways: slot 2 wins every tie and takes all
  // four, and slot 5 keeps only its ways outside the pool.
  task automatic case_slot_tie();
    masks_t start;
    masks_t expected;
    int     curve    [16] = '{100, 100, 100, 100, 100, 100, 100, 100, 0, 0, 0, 0, 0, 0, 0, 0};
    clear_inputs();
    bind_slot(2, 8, 1'b1);
    bind_slot(5, 9, 1'b1);
    umon.pool = 16'hF000;
    set_counters(2, curve);
    set_counters(5, curve);
    start = reset_masks();
    load_masks(start);
    end_epoch(start);
    expected    = start;
    expected[8] = 16'hFFFF;
    expected[9] = 16'h0FFF;
    expect_commit("slot tie", 16'h0300, expected);
  endtask

  // One participant with a falling curve C1 = 15 down to C15 = 1 and C16 = 0 takes one way in
  // each of 15 rounds, and the 16th round finds no utility and hands the last way out alone.
  // This is the longest run there is.
  task automatic case_longest();
    masks_t start;
    masks_t expected;
    int     falling  [16] = '{15, 14, 13, 12, 11, 10, 9, 8, 7, 6, 5, 4, 3, 2, 1, 0};
    clear_inputs();
    bind_slot(7, 13, 1'b1);
    set_counters(7, falling);
    start     = reset_masks();
    start[13] = 16'h0000;
    load_masks(start);
    end_epoch(start);
    expected     = start;
    expected[13] = 16'hFFFF;
    expect_commit("longest", 16'h2000, expected);
  endtask

  // Eight ways, partitions 0 to 7. The pool and pin bits above the ways are dropped, so N = 8.
  // Slot 2's partition 9 is outside the build and does not take part even with AUTO set.
  // Equal curves of four: slot 0 takes 4 one at a time, then slot 1 takes 4. Pin 0x0101 gives
  // way 0 to slot 0, which holds it anyway.
  task automatic case_small();
    masks_t start;
    masks_t expected;
    int     curve    [16] = '{70, 70, 70, 70, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    clear_inputs();
    bind_slot(0, 6, 1'b1);
    bind_slot(1, 7, 1'b1);
    bind_slot(2, 9, 1'b1);
    umon.pin = 16'h0101;
    set_counters(0, curve);
    set_counters(1, curve);
    set_counters(2, curve);
    start = reset_masks();
    load_masks(start);
    end_epoch(start);
    expected    = start;
    expected[6] = 16'h000F;
    expected[7] = 16'h00F0;
    expect_commit("small", 16'h00C0, expected);
  endtask


  // Behavioural model of the allocation for random cases: the loops of the specification as they
  // read, with 64-bit cross products.
  function automatic void model_run(output logic err, output logic [MAX_PARTS-1:0] sel,
                                    output masks_t result);
    int                  members   [         $];
    logic [MAX_WAYS-1:0] pool_ways;
    logic [MAX_WAYS-1:0] pins;
    logic [MAX_WAYS-1:0] current   [UMON_SLOTS];
    logic [MAX_WAYS-1:0] assigned  [UMON_SLOTS];
    logic [MAX_WAYS-1:0] claimed;
    logic [MAX_WAYS-1:0] left;
    int                  start     [UMON_SLOTS];
    int                  ways_left;
    int                  total;
    int                  remaining;
    result = active_q;
    sel    = '0;
    err    = 1'b0;
    for (int s = 0; s < UMON_SLOTS; s++) begin
      int part;
      bit first;
      part  = int'(umon.bind_part[s]);
      first = 1;
      for (int lower = 0; lower < s; lower++) begin
        if (umon.bind_enable[lower] && umon.bind_part[lower] == umon.bind_part[s]) first = 0;
      end
      if (umon.bind_enable[s] && part < NUM_PARTITIONS && umon.part_auto[part] && first) begin
        members.push_back(s);
      end
    end
    if (!umon.auto_alloc || members.size() == 0) return;

    pool_ways = umon.pool & WAY_MASK;
    pins      = umon.pin & pool_ways;
    claimed   = '0;
    left      = pool_ways;
    foreach (members[i]) begin
      current[i]  = active_q[umon.bind_part[members[i]]] & pool_ways;
      assigned[i] = '0;
    end
    for (int w = 0; w < MAX_WAYS; w++) begin
      if (pins[w]) begin
        bit owned;
        owned = 0;
        foreach (members[i]) begin
          if (!owned && current[i][w]) begin
            assigned[i][w] = 1'b1;
            claimed[w]     = 1'b1;
            owned          = 1;
          end
        end
        if (!owned) left[w] = 1'b0;
      end
    end
    ways_left = $countones(left);
    total     = 0;
    foreach (members[i]) begin
      int minimum;
      minimum  = int'(umon.min_ways[umon.bind_part[members[i]]]);
      start[i] = (minimum > $countones(assigned[i])) ? minimum : $countones(assigned[i]);
      total += start[i];
    end
    if (total > ways_left) begin
      err = 1'b1;
      return;
    end

    remaining = ways_left - total;
    while (remaining > 0) begin
      longint best_sum   [UMON_SLOTS];
      int     best_extent[UMON_SLOTS];
      int     winner;
      foreach (members[i]) begin
        longint sum;
        sum            = 0;
        best_extent[i] = 0;
        for (int j = 1; j <= remaining; j++) begin
          if (start[i] + j <= 16) sum += longint'(umon.count[members[i]][start[i]+j-1]);
          if (best_extent[i] == 0 || sum * best_extent[i] > best_sum[i] * j) begin
            best_sum[i]    = sum;
            best_extent[i] = j;
          end
        end
      end
      winner = 0;
      foreach (members[i]) begin
        if (best_sum[i] * best_extent[winner] > best_sum[winner] * best_extent[i]) winner = i;
      end
      if (best_sum[winner] > 0) begin
        start[winner] += best_extent[winner];
        remaining -= best_extent[winner];
      end else begin
        for (int i = 0; remaining > 0; i = (i + 1) % members.size()) begin
          start[i]++;
          remaining--;
        end
      end
    end

    foreach (members[i]) begin
      for (int w = 0; w < MAX_WAYS; w++) begin
        if ($countones(assigned[i]) < start[i] && current[i][w] && !claimed[w]) begin
          assigned[i][w] = 1'b1;
          claimed[w]     = 1'b1;
        end
      end
    end
    foreach (members[i]) begin
      for (int w = 0; w < MAX_WAYS; w++) begin
        if ($countones(assigned[i]) < start[i] && left[w] && !claimed[w]) begin
          assigned[i][w] = 1'b1;
          claimed[w]     = 1'b1;
        end
      end
    end
    foreach (members[i]) begin
      int part;
      part         = int'(umon.bind_part[members[i]]);
      sel[part]    = 1'b1;
      result[part] = (active_q[part] & ~pool_ways) | assigned[i];
    end
  endfunction

  function automatic logic [MAX_WAYS-1:0] random_ways(input int density);
    logic [MAX_WAYS-1:0] ways;
    for (int w = 0; w < MAX_WAYS; w++) ways[w] = ($urandom_range(99) < density);
    return ways;
  endfunction

  // counter curves: zero, flat, falling, a cliff, small values that tie, or anything
  task automatic random_counters(input int slot);
    int shape;
    int level;
    shape = $urandom_range(5);
    level = $urandom_range(1, 1000);
    for (int k = 0; k < UMON_COUNTERS; k++) begin
      case (shape)
        0: umon.count[slot][k] = '0;
        1: umon.count[slot][k] = UMON_CNT_W'(level);
        2: umon.count[slot][k] = UMON_CNT_W'((16 - k) * level);
        3: umon.count[slot][k] = (k == int'($urandom_range(15))) ? UMON_CNT_W'(level * 8) : '0;
        4: umon.count[slot][k] = UMON_CNT_W'($urandom_range(3));
        default: umon.count[slot][k] = ($urandom_range(3) == 0) ? '1 : UMON_CNT_W'($urandom);
      endcase
    end
  endtask

  task automatic case_random(input int epochs);
    masks_t                 start;
    masks_t                 expected;
    logic   [MAX_PARTS-1:0] sel;
    logic                   err;
    logic                   err_before;
    int                     commits_seen;
    int                     errors_seen;
    commits_seen = 0;
    errors_seen  = 0;
    for (int epoch = 0; epoch < epochs; epoch++) begin
      clear_inputs();
      umon.auto_alloc  = ($urandom_range(9) != 0);
      umon.bind_enable = UMON_SLOTS'($urandom);
      for (int s = 0; s < UMON_SLOTS; s++) begin
        umon.bind_part[s] = PART_W'($urandom_range(($urandom_range(1) == 0) ? 3 : MAX_PARTS - 1));
        random_counters(s);
      end
      umon.part_auto = MAX_PARTS'($urandom);
      for (int p = 0; p < MAX_PARTS; p++) begin
        umon.min_ways[p] = ($urandom_range(7) == 0) ?
            (WAY_W + 1)'($urandom) : (WAY_W + 1)'($urandom_range(2));
      end
      umon.pool = ($urandom_range(1) == 0) ? 16'hFFFF : random_ways(70);
      umon.pin  = random_ways($urandom_range(1) == 0 ? 0 : 20);
      for (int p = 0; p < MAX_PARTS; p++) begin
        start[p] = ($urandom_range(2) == 0) ? 16'hFFFF : random_ways($urandom_range(100));
      end
      load_masks(start);
      model_run(err, sel, expected);
      err_before = umon.alloc_err;
      end_epoch(active_q);
      if (err) begin
        errors_seen++;
        expect_no_change($sformatf("random %0d", epoch), 1'b1, 1, expected);
      end else if (sel == '0) begin
        expect_no_change($sformatf("random %0d", epoch), err_before, 0, expected);
      end else begin
        commits_seen++;
        expect_commit($sformatf("random %0d", epoch), sel, expected);
      end
    end
    $display("random: %0d epochs, %0d commits, %0d gave up", epochs, commits_seen, errors_seen);
    if (commits_seen == 0 || errors_seen == 0) fail("random cases missed a commit or an error");
  endtask

  initial begin
    string test;
    int    epoch_count;
    errors = 0;
    cycle  = 0;
    load   = 1'b0;
    clear_inputs();
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("epochs=%d", epoch_count)) epoch_count = 200;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (umon.alloc_busy !== 1'b0 || umon.alloc_err !== 1'b0 || mask.alloc_commit !== 1'b0) begin
      fail("outputs after reset");
    end

    if (test == "all" && NUM_WAYS == 16 && NUM_PARTITIONS == 16) begin
      case_example();
      case_extents();
      case_pins();
      case_minima();
      case_disabled(1'b1);
      case_no_participant(1'b1);
      case_zero_utility();
      case_disabled(1'b0);
      case_slot_tie();
      case_longest();
    end else if (test == "random") begin
      case_random(epoch_count);
    end else if (test == "small" && NUM_WAYS == 8 && NUM_PARTITIONS == 8) begin
      case_small();
      case_no_participant(1'b0);
    end else begin
      fail($sformatf("no test %s at %0d ways and %0d partitions", test, NUM_WAYS, NUM_PARTITIONS));
    end

    if (errors == 0) begin
      $display("PASS tb_alloc_smoke %s", test);
    end else begin
      $display("FAILED tb_alloc_smoke %s with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
