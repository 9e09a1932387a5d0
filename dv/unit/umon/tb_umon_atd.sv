module tb_umon_atd
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS         = 4,
    parameter int unsigned UMON_SAMPLED_SETS = 32,
    parameter int unsigned NUM_PARTITIONS    = 16,
    parameter int unsigned SETS_PER_BANK     = 256,
    parameter int unsigned BANK_INDEX        = NUM_BANKS - 1
);

  // documented latency from the event at the slice input to its outcome at evt
  localparam int unsigned LATENCY = 5;
  localparam int unsigned ROWS = UMON_SLOTS * UMON_SAMPLED_SETS / NUM_BANKS;
  // every set is sampled when the block has fewer sets than the monitors sample
  localparam int unsigned STEP = (NUM_BANKS * SETS_PER_BANK > UMON_SAMPLED_SETS) ?
      NUM_BANKS * SETS_PER_BANK / UMON_SAMPLED_SETS : 1;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned ENTRIES = 16;
  localparam int unsigned MISS_INDEX = 16;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  sbk_perf_evt_t                              perf;
  logic          [UMON_SLOTS-1:0]             bind_enable;
  logic          [UMON_SLOTS-1:0][PART_W-1:0] bind_part;
  sbk_umon_evt_t                              evt;
  logic                                       init_done;

  always #5 clk = ~clk;

  sbk_umon_atd #(
      .BANK_INDEX       (BANK_INDEX),
      .NUM_BANKS        (NUM_BANKS),
      .UMON_SAMPLED_SETS(UMON_SAMPLED_SETS),
      .NUM_PARTITIONS   (NUM_PARTITIONS),
      .SETS_PER_BANK    (SETS_PER_BANK)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .perf       (perf),
      .bind_enable(bind_enable),
      .bind_part  (bind_part),
      .evt        (evt),
      .init_done  (init_done)
  );

  // reference directories, written from the rules of the monitor
  typedef struct {
    bit          valid[ENTRIES];
    bit [15:0]   tag[ENTRIES];
    int unsigned rank[ENTRIES];
  } directory_t;

  typedef struct {
    int unsigned slot;
    int unsigned index;
    longint      due;
  } outcome_t;

  directory_t  directories      [int unsigned];
  outcome_t    expected         [           $];
  longint      cycle;
  int unsigned errors;
  int unsigned events;
  int unsigned hits_at          [MISS_INDEX+1];
  int unsigned same_row_distance[   LATENCY+1];
  int          last_rows        [           $];
  string       test_name;
  int          seed;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "FAIL tb_umon_atd %s: stopped at %0d errors", test_name, errors);
  endtask

  // partial tag of a byte address, chunk by chunk as the specification defines it
  function automatic bit [15:0] reference_ptag(bit [ADDR_W-1:0] address);
    bit          [LINE_ADDR_W-1:0] line;
    int unsigned                   tag_width;
    bit          [LINE_ADDR_W-1:0] tag;
    bit          [           15:0] ptag;
    line = address >> OFFSET_W;
    tag_width = LINE_ADDR_W - SET_BITS - BANK_BITS;
    tag = line >> (SET_BITS + BANK_BITS);
    ptag = '0;
    for (int chunk = 0; chunk * 16 < tag_width; chunk++) begin
      bit [15:0] piece;
      piece = '0;
      for (int b = 0; b < 16; b++) begin
        if (chunk * 16 + b < tag_width) piece[b] = tag[chunk*16+b];
      end
      ptag ^= piece;
    end
    return ptag;
  endfunction

  function automatic directory_t fresh_directory();
    directory_t directory;
    for (int i = 0; i < ENTRIES; i++) begin
      directory.valid[i] = 0;
      directory.tag[i]   = '0;
      directory.rank[i]  = i;
    end
    return directory;
  endfunction

  function automatic void touch(ref directory_t directory, input int unsigned entry);
    int unsigned old_rank;
    old_rank = directory.rank[entry];
    for (int i = 0; i < ENTRIES; i++) begin
      if (directory.rank[i] < old_rank) directory.rank[i]++;
    end
    directory.rank[entry] = 0;
  endfunction

  // one counted line request seen at the slice input with the bindings of that cycle
  function automatic int reference_event(bit [LINE_ADDR_W-1:0] line, int unsigned part,
                                         bit [UMON_SLOTS-1:0] enable,
                                         bit [UMON_SLOTS-1:0][PART_W-1:0] binding);
    int unsigned        set;
    int                 slot;
    int unsigned        key;
    int                 found;
    bit          [15:0] ptag;
    outcome_t           outcome;
    set = (line >> BANK_BITS) % SETS_PER_BANK;
    if (set % STEP != 0) return -1;
    slot = -1;
    for (int s = UMON_SLOTS - 1; s >= 0; s--) begin
      if (enable[s] && binding[s] < NUM_PARTITIONS && binding[s] == part) slot = s;
    end
    if (slot < 0) return -1;
    key = slot * 1024 + set / STEP;
    if (!directories.exists(key)) directories[key] = fresh_directory();
    ptag  = reference_ptag({line, 6'b0});
    found = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (directories[key].valid[i] && directories[key].tag[i] == ptag) found = i;
    end
    if (found >= 0) begin
      outcome.index = directories[key].rank[found];
    end else begin
      outcome.index = MISS_INDEX;
      for (int i = 0; i < ENTRIES; i++) begin
        if (directories[key].rank[i] == ENTRIES - 1) found = i;
      end
      directories[key].tag[found]   = ptag;
      directories[key].valid[found] = 1;
    end
    touch(directories[key], found);
    outcome.slot = slot;
    outcome.due  = cycle + LATENCY;
    expected.push_back(outcome);
    events++;
    hits_at[outcome.index]++;
    return key;
  endfunction

  // cycles between two events on one row, counted up to the latency
  function automatic void note_row(int key);
    if (key >= 0) begin
      for (int distance = 1; distance <= LATENCY && distance <= last_rows.size(); distance++) begin
        if (last_rows[last_rows.size()-distance] == key) begin
          same_row_distance[distance]++;
          break;
        end
      end
    end
    last_rows.push_back(key);
    if (last_rows.size() > LATENCY) void'(last_rows.pop_front());
  endfunction

  // stimulus
  bit          [LINE_ADDR_W-1:0] hot_tags      [$];
  int unsigned                   hot_sets      [$];
  int unsigned                   p_event;
  int unsigned                   p_hot_set;
  int unsigned                   p_bind_change;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit [LINE_ADDR_W-1:0] make_line(bit [LINE_ADDR_W-1:0] tag, int unsigned set);
    bit [LINE_ADDR_W-1:0] line;
    line = (tag << (SET_BITS + BANK_BITS)) | (LINE_ADDR_W'(set) << BANK_BITS) | BANK_INDEX;
    return line;
  endfunction

  function automatic void pick_tags(int unsigned count);
    hot_tags.delete();
    for (int i = 0; i < count; i++) begin
      hot_tags.push_back(LINE_ADDR_W'({$urandom, $urandom}) >> (SET_BITS + BANK_BITS));
    end
    // a pair that differs in T and agrees in the partial tag
    begin
      bit [LINE_ADDR_W-1:0] base;
      base = hot_tags[0];
      hot_tags.push_back(base ^ (LINE_ADDR_W'(16'h0001) << 16) ^ LINE_ADDR_W'(16'h0001));
    end
  endfunction

  function automatic void pick_sets(int unsigned count);
    hot_sets.delete();
    for (int i = 0; i < count; i++) begin
      hot_sets.push_back($urandom_range(SETS_PER_BANK / STEP - 1) * STEP);
    end
  endfunction

  task automatic idle_inputs();
    perf = '0;
  endtask

  task automatic random_bindings();
    for (int s = 0; s < UMON_SLOTS; s++) begin
      bind_enable[s] = chance(80);
      // mostly valid partitions, sometimes one at or above NUM_PARTITIONS
      bind_part[s]   = chance(90) ? PART_W'($urandom_range(NUM_PARTITIONS - 1)) : PART_W'($urandom);
    end
  endtask

  task automatic drive_random_event();
    int unsigned set;
    int unsigned part;
    perf = '0;
    if (!chance(p_event)) return;
    set = chance(p_hot_set) ? hot_sets[$urandom_range(hot_sets.size()-1)] :
        $urandom_range(SETS_PER_BANK - 1);
    // partitions of the bound slots most of the time
    part = chance(85) ? bind_part[$urandom_range(UMON_SLOTS-1)] : $urandom_range(MAX_PARTS - 1);
    perf.req_part = PART_W'(part);
    perf.req_line = make_line(hot_tags[$urandom_range(hot_tags.size()-1)], set);
    if (chance(50)) perf.hit = 1'b1;
    else perf.miss = 1'b1;
    // fields the slice ignores
    perf.occ_inc   = chance(50);
    perf.writeback = chance(50);
    perf.occ_dec   = MAX_WAYS'($urandom);
  endtask

  // check evt against the reference at every edge, then take the input of the cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      directories.delete();
      last_rows.delete();
    end else begin
      if ($isunknown(evt.valid) || (evt.valid && $isunknown({evt.slot, evt.index}))) begin
        fail("evt is unknown");
      end else if (evt.valid) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected evt slot %0d index %0d", evt.slot, evt.index));
        end else begin
          outcome_t outcome;
          outcome = expected.pop_front();
          if (outcome.due != cycle) begin
            fail($sformatf("evt in cycle %0d, expected in %0d", cycle, outcome.due));
          end
          if (evt.slot != outcome.slot || evt.index != outcome.index) begin
            fail($sformatf(
                 "evt slot %0d index %0d, expected slot %0d index %0d",
                 evt.slot,
                 evt.index,
                 outcome.slot,
                 outcome.index
                 ));
          end
        end
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf("evt due in cycle %0d did not come", expected[0].due));
        void'(expected.pop_front());
      end
      if (init_done && (perf.hit || perf.miss)) begin
        note_row(reference_event(perf.req_line, perf.req_part, bind_enable, bind_part));
      end else begin
        note_row(-1);
      end
    end
    cycle++;
  end

  task automatic reset_and_sweep();
    int unsigned waited;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    if (init_done !== 1'b0) fail("init_done during reset");
    rst_n  = 1'b1;
    waited = 0;
    while (init_done !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > ROWS + 4) begin
        fail($sformatf("init_done not raised %0d cycles after reset, %0d rows", waited, ROWS));
        break;
      end
    end
    if (waited < ROWS) fail($sformatf("init_done after %0d cycles, before %0d rows", waited, ROWS));
  endtask

  task automatic drain();
    idle_inputs();
    repeat (LATENCY + 3) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d outcomes never came", expected.size()));
  endtask

  task automatic run_random(int unsigned cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (chance(p_bind_change)) random_bindings();
      if (i % 2000 == 0) begin
        pick_sets($urandom_range(1, 3));
        pick_tags($urandom_range(4, 24));
      end
      drive_random_event();
    end
    drain();
  endtask

  // one access, with the outcome checked against a value worked out by hand
  task automatic access (bit [LINE_ADDR_W-1:0] tag, int unsigned set, int unsigned part,
                         int unsigned slot, int unsigned index);
    @(negedge clk);
    perf = '0;
    perf.hit = 1'b1;
    perf.req_part = PART_W'(part);
    perf.req_line = make_line(tag, set);
    @(negedge clk);
    perf = '0;
    if (expected.size() == 0 || expected[$].slot != slot || expected[$].index != index) begin
      fail($sformatf(
           "worked case: tag %0h set %0d part %0d should give slot %0d index %0d",
           tag,
           set,
           part,
           slot,
           index
           ));
    end
  endtask

  task automatic access_ignored(bit [LINE_ADDR_W-1:0] tag, int unsigned set, int unsigned part);
    int unsigned events_before;
    events_before = events;
    @(negedge clk);
    perf = '0;
    perf.miss = 1'b1;
    perf.req_part = PART_W'(part);
    perf.req_line = make_line(tag, set);
    @(negedge clk);
    perf = '0;
    if (events != events_before) fail($sformatf("part %0d set %0d should not update", part, set));
  endtask

  task automatic run_directed();
    int unsigned set;
    set = STEP;
    // worked partial tags of the specification
    if (SETS_PER_BANK == 256 && NUM_BANKS == 4 && reference_ptag(40'h12_3456_7890) != 16'h3444)
      fail("ptag example, 4 banks");
    if (SETS_PER_BANK == 256 && NUM_BANKS == 2 && reference_ptag(40'h12_3456_7890) != 16'h6888)
      fail("ptag example, 2 banks");
    if (NUM_BANKS == 1 && reference_ptag(40'h12_3456_7890) != 16'hD111)
      fail("ptag example, 1 bank");
    if (NUM_BANKS == 4 && reference_ptag(40'hFF_FFFF_FFC0) != 16'hFF00) fail("ptag example, ones");

    // slots 2 and 5 on partition 3, slot 0 disabled on 3, slot 1 past the partitions
    bind_enable = '0;
    bind_part = '0;
    bind_enable[2] = 1'b1;
    bind_part[2] = 4'd3;
    bind_enable[5] = 1'b1;
    bind_part[5] = 4'd3;
    bind_part[0] = 4'd3;
    bind_enable[6] = 1'b1;
    bind_part[6] = 4'd7;
    if (NUM_PARTITIONS < 16) begin
      bind_enable[1] = 1'b1;
      bind_part[1]   = 4'd15;
    end

    // sixteen tags fill the directory, each a miss
    for (int t = 0; t < 16; t++) access (LINE_ADDR_W'(t + 1), set, 3, 2, MISS_INDEX);
    // the first tag is now the oldest: C16, then C1
    access (1, set, 3, 2, 15);
    access (1, set, 3, 2, 0);
    // tag 16 sits at rank 1
    access (16, set, 3, 2, 1);
    // a new tag replaces the oldest (tag 2), which then misses
    access (17, set, 3, 2, MISS_INDEX);
    access (2, set, 3, 2, MISS_INDEX);
    // back to back on one row: one, two and three cycles apart
    @(negedge clk);
    perf = '0;
    perf.hit = 1'b1;
    perf.req_part = 4'd3;
    perf.req_line = make_line(2, set);
    @(negedge clk);
    perf.req_line = make_line(2, set);
    @(negedge clk);
    perf.req_line = make_line(17, set);
    @(negedge clk);
    perf.req_line = make_line(40, set);
    @(negedge clk);
    perf = '0;
    if (expected.size() < 4 || expected[$-3].index != 0 || expected[$-2].index != 0 ||
        expected[$-1].index != 1 || expected[$].index != MISS_INDEX) begin
      fail("back-to-back worked case");
    end
    // equal partial tags from different tags hit
    access (LINE_ADDR_W'(32'h0001_0001), set, 3, 2, MISS_INDEX);
    access (LINE_ADDR_W'(32'h0000_0000), set, 3, 2, 0);
    // unsampled sets, partitions with no slot and slots past the partitions
    if (STEP > 1) access_ignored(5, set + 1, 3);
    access_ignored(5, set, 4);
    if (NUM_PARTITIONS < 16) access_ignored(5, set, 15);
    // slot 5 takes partition 3 once slot 2 is disabled, and its directory is still empty
    @(negedge clk);
    bind_enable[2] = 1'b0;
    access (1, set, 3, 5, MISS_INDEX);
    access (1, set, 3, 5, 0);
    // slot 2 kept its rows
    bind_enable[2] = 1'b1;
    access (1, set, 3, 2, 5);
    // another slot and another row are apart
    access (1, set, 7, 6, MISS_INDEX);
    access (1, 0, 3, 2, MISS_INDEX);
    drain();
  endtask

  initial begin
    int unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    process::self().srandom(seed);
    cycle = 0;
    errors = 0;
    events = 0;
    p_event = 70;
    p_hot_set = 85;
    p_bind_change = 1;
    bind_enable = '1;
    bind_part = '0;
    idle_inputs();
    pick_sets(2);
    pick_tags(20);
    random_bindings();

    reset_and_sweep();
    case (test_name)
      "random": begin
        run_random(cycles);
      end
      "directed": begin
        run_directed();
      end
      "reset": begin
        // reset in the middle of traffic, then the directories start empty again
        for (int round = 0; round < 4; round++) begin
          for (int i = 0; i < cycles / 4; i++) begin
            @(negedge clk);
            if (chance(p_bind_change)) random_bindings();
            drive_random_event();
          end
          reset_and_sweep();
        end
        run_random(cycles / 4);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (events < 16) fail($sformatf("only %0d events reached the directory", events));
    if (test_name != "directed" && (same_row_distance[1] == 0 || same_row_distance[2] == 0 ||
        same_row_distance[3] == 0 || same_row_distance[4] == 0)) begin
      fail("some distance between two events on one row was never driven");
    end
    if (errors != 0) $fatal(1, "FAIL tb_umon_atd %s: %0d errors", test_name, errors);
    $display(
        "PASS tb_umon_atd %s seed %0d banks %0d sampled %0d: %0d events, %0d misses, C1 %0d, C16 %0d, same row 1/2/3/4 apart %0d/%0d/%0d/%0d",
        test_name, seed, NUM_BANKS, UMON_SAMPLED_SETS, events, hits_at[MISS_INDEX], hits_at[0],
        hits_at[15], same_row_distance[1], same_row_distance[2], same_row_distance[3],
        same_row_distance[4]);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "FAIL tb_umon_atd: watchdog");
  end

endmodule
