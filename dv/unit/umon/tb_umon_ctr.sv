module tb_umon_ctr
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
);

  localparam int unsigned SHORTEST_EPOCH = 65536;
  localparam int unsigned COUNT_MAX = 24'hFF_FFFF;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          init_done;
  sbk_umon_evt_t [NUM_BANKS-1:0] evt;

  always #5 clk = ~clk;

  sbk_umon_if umon ();

  sbk_umon_ctr #(
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .evt      (evt),
      .umon     (umon.counters)
  );

  // reference counters, written from the rules of the counter block
  int unsigned model               [UMON_SLOTS] [UMON_COUNTERS];
  longint      cycle;
  longint      epoch_start;
  longint      first_epoch_start;
  longint      end_cycles          [         $];
  bit          started;
  longint      length_seen         [         2];
  sbk_umon_evt_t [NUM_BANKS-1:0] evt_seen;
  int unsigned errors;
  int unsigned epochs;
  int unsigned epoch_events;
  int unsigned clear_events;
  int unsigned saturated_adds;
  int unsigned most_in_one_counter;
  int unsigned reads_checked;
  string       test_name;
  int          seed;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "FAIL tb_umon_ctr %s: stopped at %0d errors", test_name, errors);
  endtask

  function automatic void model_reset();
    foreach (model[s, k]) model[s][k] = 0;
    evt_seen = '0;
    started = 0;
  endfunction

  // The epoch is max(EPOCH_LEN, 65536) cycles long and its first cycle is the first with
  // init_done. It ends in its last cycle. The length is the one of two cycles before.
  function automatic bit model_epoch_end();
    longint length;
    length = length_seen[1];
    length_seen[1] = length_seen[0];
    length_seen[0] = umon.epoch_len < SHORTEST_EPOCH ? SHORTEST_EPOCH : umon.epoch_len;
    if (!init_done) return 0;
    if (!started) begin
      started = 1;
      epoch_start = cycle;
      first_epoch_start = cycle;
    end
    return cycle - epoch_start + 1 >= length;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit          ends;
      int unsigned added;
      ends = model_epoch_end();

      // outputs of this cycle
      if (umon.epoch_end !== ends) begin
        fail($sformatf(
             "epoch_end %b, expected %b (epoch from cycle %0d, EPOCH_LEN %0d)",
             umon.epoch_end,
             ends,
             epoch_start,
             umon.epoch_len
             ));
      end
      foreach (model[s, k]) begin
        if (umon.count[s][k] !== UMON_CNT_W'(model[s][k])) begin
          fail($sformatf("count[%0d][%0d] %0h, expected %0h", s, k, umon.count[s][k], model[s][k]));
        end
      end
      if (umon.read_index < UMON_COUNTERS) begin
        if (umon.read_data !== UMON_CNT_W'(model[umon.read_slot][umon.read_index])) begin
          fail($sformatf(
               "read_data of [%0d][%0d] %0h, expected %0h",
               umon.read_slot,
               umon.read_index,
               umon.read_data,
               model[umon.read_slot][umon.read_index]
               ));
        end
      end else if (umon.read_data !== '0) begin
        fail($sformatf("read_data of index %0d is %0h", umon.read_index, umon.read_data));
      end
      reads_checked++;

      // state after this cycle
      if (ends) begin
        end_cycles.push_back(cycle);
        epochs++;
        epoch_start = cycle + 1;
      end
      for (int s = 0; s < UMON_SLOTS; s++) begin
        for (int k = 0; k < UMON_COUNTERS; k++) begin
          added = 0;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (evt_seen[b].valid && evt_seen[b].slot == s && evt_seen[b].index == k) added++;
          end
          if (added > most_in_one_counter) most_in_one_counter = added;
          if (umon.bind_write[s]) begin
            if (added != 0) clear_events++;
            model[s][k] = 0;
          end else begin
            if (ends) begin
              model[s][k] = model[s][k] / 2;
              if (added != 0) epoch_events++;
            end
            if (model[s][k] + added > COUNT_MAX) saturated_adds++;
            model[s][k] = model[s][k] + added > COUNT_MAX ? COUNT_MAX : model[s][k] + added;
          end
        end
      end
      // the block registers the events before the add
      evt_seen = evt;
    end
    cycle++;
  end

  // stimulus
  int unsigned p_event;
  int unsigned p_clear;
  bit          rewrite_length;
  int unsigned hot_slot;
  int unsigned hot_index;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic idle_inputs();
    evt = '0;
    umon.bind_write = '0;
    umon.bind_enable = '0;
    umon.bind_part = '0;
    umon.read_slot = '0;
    umon.read_index = '0;
  endtask

  // events crowd onto a few counters so that banks meet on one counter
  task automatic drive_random();
    for (int b = 0; b < NUM_BANKS; b++) begin
      evt[b].valid = chance(p_event);
      if (chance(60)) begin
        evt[b].slot  = UMON_SLOT_W'(hot_slot);
        evt[b].index = UMON_INDEX_W'(hot_index);
      end else begin
        evt[b].slot  = UMON_SLOT_W'($urandom);
        evt[b].index = UMON_INDEX_W'($urandom_range(UMON_MISS_INDEX));
      end
    end
    for (int s = 0; s < UMON_SLOTS; s++) umon.bind_write[s] = chance(p_clear);
    umon.read_slot  = UMON_SLOT_W'($urandom);
    umon.read_index = UMON_INDEX_W'($urandom);
    if (chance(1)) begin
      hot_slot  = $urandom_range(UMON_SLOTS - 1);
      hot_index = $urandom_range(UMON_MISS_INDEX);
    end
  endtask

  task automatic reset_block(int unsigned delay);
    rst_n = 1'b0;
    init_done = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (delay) @(negedge clk);
    init_done = 1'b1;
  endtask

  task automatic run_random(longint cycles);
    for (longint i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive_random();
      // rewrites of the epoch length, some below the running count
      if (rewrite_length && chance(1) && chance(5)) begin
        case ($urandom_range(
            3
        ))
          0: umon.epoch_len = $urandom_range(SHORTEST_EPOCH);
          1: umon.epoch_len = SHORTEST_EPOCH + $urandom_range(20000);
          2: umon.epoch_len = cycle - epoch_start + $urandom_range(3);
          default: umon.epoch_len = $urandom;
        endcase
      end
    end
  endtask

  // banks on one counter at random until it saturates, then on, so that every carry and add
  // amount meets the high bits
  task automatic run_saturation();
    int unsigned after;
    umon.epoch_len = '1;
    after = 0;
    while (after < 200) begin
      @(negedge clk);
      for (int b = 0; b < NUM_BANKS; b++) begin
        evt[b].valid = chance(75);
        evt[b].slot  = UMON_SLOT_W'(3);
        evt[b].index = UMON_INDEX_W'(7);
      end
      umon.read_slot  = UMON_SLOT_W'(3);
      umon.read_index = UMON_INDEX_W'(7);
      if (model[3][7] == COUNT_MAX) after++;
    end
    @(negedge clk);
    evt = '0;
    @(posedge clk);
    if (model[3][7] != COUNT_MAX) fail("counter 7 not saturated");
    // the next epoch end halves a saturated counter
    @(negedge clk);
    umon.epoch_len = '0;
    repeat (3) @(negedge clk);
    if (model[3][7] != COUNT_MAX / 2) fail("saturated counter not halved");
  endtask

  // worked epoch cases with events in the epoch end cycle
  task automatic run_epoch();
    longint rewrite_cycle;
    umon.epoch_len = 32'd100;
    // events every cycle on one counter
    evt = '0;
    evt[0].valid = 1'b1;
    evt[0].slot = UMON_SLOT_W'(1);
    evt[0].index = UMON_INDEX_W'(0);
    repeat (3 * SHORTEST_EPOCH + 10) @(negedge clk);
    if (end_cycles.size() != 3 || end_cycles[0] != first_epoch_start + SHORTEST_EPOCH - 1 ||
        end_cycles[1] != end_cycles[0] + SHORTEST_EPOCH ||
        end_cycles[2] != end_cycles[1] + SHORTEST_EPOCH) begin
      fail("epochs of 65536 cycles from init_done expected");
    end
    // a longer length holds the running epoch, and one below the running count ends it two cycles
    // after the write
    umon.epoch_len = 32'd200000;
    repeat (SHORTEST_EPOCH + 1000) @(negedge clk);
    if (epochs != 3) fail($sformatf("%0d epochs before the rewrite, expected 3", epochs));
    umon.epoch_len = 32'd60000;
    rewrite_cycle  = cycle;
    repeat (3) @(negedge clk);
    if (epochs != 4 || end_cycles[3] != rewrite_cycle + 2) begin
      fail("shortened epoch did not end two cycles after the write");
    end
    // a length above the running count sets the end
    umon.epoch_len = 32'd70000;
    repeat (70000) @(negedge clk);
    if (epochs != 5 || end_cycles[4] != end_cycles[3] + 70000) fail("epoch of 70000 cycles");
    evt = '0;
  endtask

  // Most add and carry patterns of the counters are out of reach in simulated time, so the
  // block's saturating add is checked directly on edge and random values.
  task automatic check_arithmetic();
    bit [31:0] left;
    bit [23:0] value;
    int unsigned amount;
    int unsigned sum;
    for (int i = 0; i < 200000; i++) begin
      case (i % 4)
        0: left = $urandom;
        1: left = 32'hFFFF_FFFF >> $urandom_range(31);
        2: left = ~(32'hFFFF_FFFF >> $urandom_range(31));
        default: left = 32'h1 << $urandom_range(31);
      endcase
      value = i % 2 == 0 ? left[23:0] : 24'hFF_FFFF - $urandom_range(8);
      amount = $urandom_range(NUM_BANKS);
      sum = value + amount > COUNT_MAX ? COUNT_MAX : value + amount;
      if (u_dut.saturating_add(value, amount) !== 24'(sum)) begin
        fail($sformatf("%h plus %0d gave %h", value, amount, u_dut.saturating_add(value, amount)));
      end
    end
  endtask

  initial begin
    longint cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 300000;
    process::self().srandom(seed);
    cycle = 0;
    errors = 0;
    epochs = 0;
    epoch_events = 0;
    clear_events = 0;
    saturated_adds = 0;
    most_in_one_counter = 0;
    reads_checked = 0;
    p_event = 80;
    p_clear = 0;
    rewrite_length = 0;
    hot_slot = 0;
    hot_index = 0;
    umon.epoch_len = 32'd0;
    init_done = 1'b0;
    check_arithmetic();
    reset_block(20);

    case (test_name)
      "random": begin
        p_clear = 1;
        rewrite_length = 1;
        run_random(cycles);
        if (epochs < 3) fail($sformatf("only %0d epochs", epochs));
        if (epoch_events == 0) fail("no event in an epoch end cycle");
        if (clear_events == 0) fail("no event in a bind write cycle");
        if (most_in_one_counter != NUM_BANKS) fail("banks never met on one counter");
      end
      "epoch": begin
        run_epoch();
        if (epoch_events < 3) fail("events in epoch end cycles not driven");
      end
      "saturation": begin
        run_saturation();
        if (saturated_adds == 0) fail("no add met the saturation");
      end
      "reset": begin
        // reset mid-epoch with counts held, then a fresh epoch from init_done
        umon.epoch_len = 32'd0;
        run_random(SHORTEST_EPOCH / 2);
        reset_block(7);
        run_random(SHORTEST_EPOCH + 100);
        if (epochs != 1) fail($sformatf("%0d epochs after the reset, expected 1", epochs));
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors != 0) $fatal(1, "FAIL tb_umon_ctr %s: %0d errors", test_name, errors);
    $display(
        "PASS tb_umon_ctr %s seed %0d banks %0d: %0d cycles, %0d epochs, %0d counters with events at an epoch end, %0d cleared with events, %0d saturating adds",
        test_name, seed, NUM_BANKS, cycle, epochs, epoch_events, clear_events, saturated_adds);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (30000000) @(posedge clk);
    $fatal(1, "FAIL tb_umon_ctr: watchdog");
  end

endmodule
