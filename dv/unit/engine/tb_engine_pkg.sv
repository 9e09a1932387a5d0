package tb_engine_pkg;
  import sbk_pkg::*;
  import tb_random_pkg::*;

  // build under test, set by the top
  int num_banks = 4;
  int num_ways = 16;
  int num_partitions = 16;
  longint unsigned cycle = 0;
  int errors = 0;

  // a run stops at its tenth error
  localparam int ERROR_LIMIT = 10;
  // several times the longest run (all tests at the default build)
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "FAIL: stopped at %0d errors", errors);
  endfunction

  // knobs of the bank stand-in
  int ready_pct = 100;
  int reject_pct = 0;
  int block_max = 10;
  int miss_pct = 0;
  int fail_pct = 0;
  int fill_min = 5;
  int fill_max = 60;
  int dirty_pct = 0;
  int b_min = 2;
  int b_max = 40;
  int port_pct = 0;

  function automatic void default_knobs();
    ready_pct = 100;
    reject_pct = 0;
    block_max = 10;
    miss_pct = 0;
    fail_pct = 0;
    fill_min = 5;
    fill_max = 60;
    dirty_pct = 0;
    b_min = 2;
    b_max = 40;
    port_pct = 0;
  endfunction

  function automatic void busy_knobs();
    ready_pct  = 80;
    reject_pct = 15;
    block_max  = 12;
    miss_pct   = 40;
    fail_pct   = 20;
    dirty_pct  = 50;
    port_pct   = 50;
  endfunction

  // requests accepted at stage D, by engine
  typedef struct {
    int              bank;
    sbk_req_t        req;
    longint unsigned cycle;
  } accepted_t;

  accepted_t accepted[NUM_ENGINES][$];
  int accepted_total[NUM_ENGINES];

  // results seen on the banks' result outputs, by engine
  int finals[NUM_ENGINES];
  int pendings[NUM_ENGINES];
  int fails[NUM_ENGINES];
  longint unsigned last_final_cycle[NUM_ENGINES];

  // pushes into the engine queues, by engine and bank
  int pushes[NUM_ENGINES][MAX_BANKS];
  longint unsigned last_push_cycle[NUM_ENGINES];

  // clean entries of the eviction buffer stand-in that have not yet had their B
  int clean_open[MAX_BANKS];

  function automatic void clear_records();
    for (int e = 0; e < NUM_ENGINES; e++) begin
      accepted[e].delete();
      accepted_total[e] = 0;
      finals[e] = 0;
      pendings[e] = 0;
      fails[e] = 0;
      last_final_cycle[e] = 0;
      last_push_cycle[e] = 0;
      for (int b = 0; b < MAX_BANKS; b++) pushes[e][b] = 0;
    end
  endfunction

  function automatic void clear_engine(input int engine);
    accepted[engine].delete();
    accepted_total[engine] = 0;
    finals[engine] = 0;
    pendings[engine] = 0;
    fails[engine] = 0;
    for (int b = 0; b < MAX_BANKS; b++) pushes[engine][b] = 0;
  endfunction

  function automatic int outstanding(input int engine);
    return accepted_total[engine] - finals[engine];
  endfunction

  function automatic int total_pushes(input int engine);
    int sum;
    sum = 0;
    for (int b = 0; b < MAX_BANKS; b++) sum += pushes[engine][b];
    return sum;
  endfunction

  function automatic int open_cleans();
    int sum;
    sum = 0;
    for (int b = 0; b < MAX_BANKS; b++) sum += clean_open[b];
    return sum;
  endfunction

  // line address of a set in a bank, tag 0
  function automatic logic [LINE_ADDR_W-1:0] set_line(input int set, input int bank);
    return LINE_ADDR_W'((longint'(set) * num_banks) + bank);
  endfunction

endpackage
