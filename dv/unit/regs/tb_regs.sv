`timescale 1ns / 1ps

// Expected values come from the register table through sbk_regs_pkg (offsets, access, reset, used
// bits, field positions) and from the interface specification's rules, modelled below. The
// testbench stands in for the monitor counters and the engines.
module tb_regs;
  import sbk_pkg::*;
  import sbk_regs_pkg::*;

  parameter int unsigned NUM_BANKS = 4;
  parameter int unsigned NUM_WAYS = 16;
  parameter int unsigned SETS_PER_BANK = 256;
  parameter int unsigned MSHRS_PER_BANK = 16;
  parameter int unsigned UMON_SAMPLED_SETS = 32;
  parameter int unsigned NUM_PARTITIONS = 16;
  parameter int unsigned PF_STREAMS = 8;

  localparam int unsigned NUM_EVT_SOURCES = NUM_BANKS + 2;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RANDOM_ACCESSES = 6000;
  localparam logic [31:0] WAY_MASK = 32'((33'(1) << NUM_WAYS) - 33'(1));
  localparam longint LINES = longint'(NUM_BANKS) * longint'(SETS_PER_BANK) * longint'(NUM_WAYS);
  localparam int unsigned UMON_SLOT_WORDS = REG_UMON_CNT_STRIDE0 / 4;

  typedef logic [REG_ADDR_W-1:0] addr_t;

  // dut and its surroundings
  logic clk;
  logic rst_n;
  logic init_done;
  logic irq_err;
  logic irq_epoch;
  logic irq_done;
  logic alloc_commit;
  logic [MAX_PARTS-1:0] alloc_part_sel;
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] alloc_mask;
  sbk_err_evt_t err_drive[NUM_EVT_SOURCES];
  sbk_err_evt_t no_events[NUM_EVT_SOURCES] = '{default: '0};
  sbk_perf_evt_t perf_drive[NUM_EVT_SOURCES];

  // what the engines and the allocation engine report
  typedef struct {
    bit          lock_busy;
    bit          lock_done;
    logic [31:0] lock_fail_count;
    bit          maint_busy;
    bit          maint_done;
    bit          scrub_busy;
    bit          alloc_busy;
    bit          alloc_err;
  } unit_status_t;

  // one-cycle events of the units, set in the access phase of the next access
  typedef struct {
    bit epoch;
    bit lock_done;
    bit maint_done;
  } unit_events_t;

  unit_status_t status_drive;
  unit_events_t unit_event_drive;
  unit_events_t pending_unit_events;
  logic [UMON_CNT_W-1:0] umon_counts[UMON_SLOTS][UMON_COUNTERS];

  // what the prefetcher reports: level registers, and PF_ISSUED and PF_USEFUL by
  // {useful, partition}
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] pf_levels;
  logic [31:0] pf_counts[2][MAX_PARTS];

  sbk_apb_if apb ();
  sbk_cfg_if cfg ();
  sbk_mask_if mask_bus ();
  sbk_umon_if umon_bus ();
  sbk_engctl_if engctl ();
  sbk_pfctl_if pfctl ();
  sbk_evt_if evt_bus[NUM_EVT_SOURCES] ();

  for (genvar source = 0; source < NUM_EVT_SOURCES; source++) begin : g_evt
    assign evt_bus[source].err  = err_drive[source];
    assign evt_bus[source].perf = perf_drive[source];
  end

  // prefetcher stand-in, read like the real one in the same cycle
  assign pfctl.level = pf_levels;
  assign pfctl.read_data = pf_counts[pfctl.read_index[PART_W]][pfctl.read_index[PART_W-1:0]];

  // counter block stand-in, read like the real one in the same cycle
  always_comb begin
    umon_bus.read_data = '0;
    if (umon_bus.read_index < UMON_INDEX_W'(UMON_COUNTERS)) begin
      umon_bus.read_data = umon_counts[umon_bus.read_slot][umon_bus.read_index];
    end
  end

  assign umon_bus.epoch_end      = 1'b0;
  assign umon_bus.count          = '0;
  assign umon_bus.alloc_busy     = status_drive.alloc_busy;
  assign umon_bus.alloc_err      = status_drive.alloc_err;
  assign umon_bus.epoch_irq      = unit_event_drive.epoch;
  assign engctl.lock_busy        = status_drive.lock_busy;
  assign engctl.lock_done        = status_drive.lock_done;
  assign engctl.lock_fail_count  = status_drive.lock_fail_count;
  assign engctl.lock_done_event  = unit_event_drive.lock_done;
  assign engctl.maint_busy       = status_drive.maint_busy;
  assign engctl.maint_done       = status_drive.maint_done;
  assign engctl.maint_done_event = unit_event_drive.maint_done;
  assign engctl.scrub_busy       = status_drive.scrub_busy;

  assign mask_bus.alloc_commit   = alloc_commit;
  assign mask_bus.alloc_part_sel = alloc_part_sel;
  assign mask_bus.alloc_mask     = alloc_mask;

  sbk_regs #(
      .NUM_BANKS        (NUM_BANKS),
      .NUM_WAYS         (NUM_WAYS),
      .SETS_PER_BANK    (SETS_PER_BANK),
      .MSHRS_PER_BANK   (MSHRS_PER_BANK),
      .UMON_SAMPLED_SETS(UMON_SAMPLED_SETS),
      .NUM_PARTITIONS   (NUM_PARTITIONS),
      .PF_STREAMS       (PF_STREAMS),
      .NUM_EVT_SOURCES  (NUM_EVT_SOURCES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .apb      (apb),
      .cfg      (cfg),
      .mask     (mask_bus),
      .umon     (umon_bus),
      .ctl      (engctl),
      .pfctl    (pfctl),
      .evt      (evt_bus),
      .irq_err  (irq_err),
      .irq_epoch(irq_epoch),
      .irq_done (irq_done)
  );

  sbk_mask #(
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (mask_bus),
      .cfg  (cfg)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int access_seq = 0;
  string test_name;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_regs: cycle watchdog expired at %0d", cycle);
  end

  task automatic fail(input string message);
    errors++;
    $error("tb_regs: %s", message);
  endtask

  task automatic expect_equal(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s: read %h, expected %h", what, actual, expected));
  endtask

  // register model built from the table
  reg_access_e access_of[addr_t];
  logic [31:0] used_of[addr_t];
  logic [31:0] model[addr_t];
  addr_t mapped[$];

  // partition arrays, masks first
  addr_t partition_bases[] = '{
      REG_MASK_SHADOW_OFFSET,
      REG_MASK_ACTIVE_OFFSET,
      REG_PART_CFG_OFFSET,
      REG_OCC_OFFSET,
      REG_HIT_OFFSET,
      REG_MISS_OFFSET,
      REG_WB_OFFSET,
      REG_PF_CFG_OFFSET,
      REG_PF_ISSUED_OFFSET,
      REG_PF_USEFUL_OFFSET
  };

  // counter model, written from the bus and the bank events in the always block below
  logic [31:0] occ_model[MAX_PARTS];
  logic [31:0] hit_model[MAX_PARTS];
  logic [31:0] miss_model[MAX_PARTS];
  logic [31:0] writeback_model[MAX_PARTS];

  // bank events and unit events that the next access drives in its setup or access phase
  sbk_perf_evt_t setup_perf[NUM_EVT_SOURCES];
  sbk_perf_evt_t access_perf[NUM_EVT_SOURCES];

  // commands seen at the outputs and commands the model expects
  typedef struct packed {
    logic [1:0]        cmd;
    logic [PART_W-1:0] part;
    logic [ADDR_W-1:0] start;
    logic [ADDR_W-1:0] last;
  } lock_cmd_t;

  typedef struct packed {
    logic [1:0]        op;
    logic [1:0]        scope;
    logic [PART_W-1:0] part;
    logic [BANK_W-1:0] bank;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [ADDR_W-1:0] start;
    logic [ADDR_W-1:0] last;
  } maint_cmd_t;

  lock_cmd_t lock_seen[$];
  lock_cmd_t lock_expected[$];
  maint_cmd_t maint_seen[$];
  maint_cmd_t maint_expected[$];
  logic [UMON_SLOTS-1:0] bind_seen[$];
  logic [UMON_SLOTS-1:0] bind_expected[$];

  always @(posedge clk) begin
    if (engctl.lock_cmd_valid) begin
      lock_seen.push_back({engctl.lock_cmd, engctl.lock_part, engctl.lock_start, engctl.lock_end});
    end
    if (engctl.maint_cmd_valid) begin
      maint_seen.push_back({
                           engctl.maint_op,
                           engctl.maint_scope,
                           engctl.maint_part,
                           engctl.maint_bank,
                           engctl.maint_set,
                           engctl.maint_way,
                           engctl.maint_start,
                           engctl.maint_end
                           });
    end
    if (umon_bus.bind_write != '0) bind_seen.push_back(umon_bus.bind_write);
  end

  // A CNT_CLEAR access clears HIT, MISS and WB before the bank events of its own cycle count, and
  // the prefetcher's clear goes out in that same cycle.
  int pf_clears = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit clearing;
      clearing = apb.psel && apb.penable && apb.pwrite &&
          {apb.paddr[REG_ADDR_W-1:2], 2'b00} == REG_CNT_CLEAR_OFFSET &&
          apb.pstrb[REG_CNT_CLEAR_CLEAR_LSB / 8] && apb.pwdata[REG_CNT_CLEAR_CLEAR_LSB];
      checks++;
      if (pfctl.cnt_clear !== clearing) begin
        fail(
            $sformatf(
            "prefetcher clear %b in a cycle whose CNT_CLEAR access is %b", pfctl.cnt_clear, clearing
            ));
      end
      if (clearing) pf_clears++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int part = 0; part < MAX_PARTS; part++) begin
        occ_model[part]       = '0;
        hit_model[part]       = '0;
        miss_model[part]      = '0;
        writeback_model[part] = '0;
      end
    end else begin
      if (apb.psel && apb.penable && apb.pwrite &&
          {apb.paddr[REG_ADDR_W-1:2], 2'b00} == REG_CNT_CLEAR_OFFSET &&
          ((apb.pwdata & strobe_bits(
              apb.pstrb
          )) >> REG_CNT_CLEAR_CLEAR_LSB & 1)) begin
        for (int part = 0; part < MAX_PARTS; part++) begin
          hit_model[part]       = '0;
          miss_model[part]      = '0;
          writeback_model[part] = '0;
        end
      end
      for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
        sbk_perf_evt_t event_record;
        event_record = perf_drive[bank];
        if (event_record.hit) hit_model[event_record.req_part]++;
        if (event_record.miss) miss_model[event_record.req_part]++;
        if (event_record.writeback) writeback_model[event_record.writeback_part]++;
        if (event_record.occ_inc) occ_model[event_record.occ_inc_part]++;
        for (int way = 0; way < int'(NUM_WAYS); way++) begin
          if (event_record.occ_dec[way]) occ_model[event_record.occ_dec_part[way]]--;
        end
      end
    end
  end

  // error log model
  bit log_valid;
  sbk_err_evt_t log_event;
  longint corr_count;
  longint uncorr_count;

  function automatic bit is_partition_array(addr_t offset, addr_t base);
    return offset >= base && offset < base + addr_t'(4 * MAX_PARTS);
  endfunction

  function automatic int partition_of(addr_t offset, addr_t base);
    return int'((offset - base) >> 2);
  endfunction

  // parts of the map that depend on the build
  function automatic logic [31:0] build_value(addr_t offset, logic [31:0] value);
    if (offset == REG_BUILD0_OFFSET) begin
      return (32'(NUM_WAYS) << REG_BUILD0_NUM_WAYS_LSB) |
          (32'(NUM_BANKS) << REG_BUILD0_NUM_BANKS_LSB) |
          (32'(MSHRS_PER_BANK) << REG_BUILD0_MSHRS_PER_BANK_LSB) |
          (32'(NUM_PARTITIONS) << REG_BUILD0_NUM_PARTITIONS_LSB);
    end
    if (offset == REG_BUILD1_OFFSET) begin
      return (32'(UMON_SAMPLED_SETS) << REG_BUILD1_UMON_SAMPLED_SETS_LSB) |
          (32'(UMON_SLOTS) << REG_BUILD1_UMON_SLOTS_LSB) |
          (32'(EB_ENTRIES) << REG_BUILD1_EB_ENTRIES_LSB) |
          (32'(NUM_PORTS) << REG_BUILD1_NUM_PORTS_LSB);
    end
    if (offset == REG_BUILD2_OFFSET) begin
      return (32'(SETS_PER_BANK) << REG_BUILD2_SETS_PER_BANK_LSB) |
          (32'(PF_STREAMS) << REG_BUILD2_PF_STREAMS_LSB);
    end
    if (offset == REG_ALLOC_POOL_OFFSET || offset == REG_ALLOC_PIN_OFFSET) return value & WAY_MASK;
    foreach (partition_bases[index]) begin
      if (is_partition_array(offset, partition_bases[index])) begin
        if (partition_of(offset, partition_bases[index]) >= int'(NUM_PARTITIONS)) return '0;
        if (index < 2) return value & WAY_MASK;
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] reset_value(addr_t offset, logic [31:0] table_reset);
    logic [31:0] value;
    value = table_reset;
    if (is_partition_array(offset, REG_PART_CFG_OFFSET)) begin
      value[REG_PART_CFG_MSHR_QUOTA_LSB+:REG_PART_CFG_MSHR_QUOTA_WIDTH] =
          REG_PART_CFG_MSHR_QUOTA_WIDTH'(MSHRS_PER_BANK);
    end
    return build_value(offset, value);
  endfunction

  function automatic void build_model();
    access_of.delete();
    used_of.delete();
    model.delete();
    mapped.delete();
    foreach (REG_TABLE[index]) begin
      for (int outer = 0; outer < int'(REG_TABLE[index].count0); outer++) begin
        for (int inner = 0; inner < int'(REG_TABLE[index].count1); inner++) begin
          addr_t offset;
          offset = REG_TABLE[index].offset + addr_t'(outer) * REG_TABLE[index].stride0 +
              addr_t'(inner) * REG_TABLE[index].stride1;
          if (access_of.exists(offset)) $fatal(1, "tb_regs: offset %h listed twice", offset);
          access_of[offset] = REG_TABLE[index].access;
          used_of[offset]   = REG_TABLE[index].used;
          model[offset]     = reset_value(offset, REG_TABLE[index].reset);
          mapped.push_back(offset);
        end
      end
    end
    log_valid    = 1'b0;
    log_event    = '0;
    corr_count   = 0;
    uncorr_count = 0;
    lock_expected.delete();
    maint_expected.delete();
    bind_expected.delete();
  endfunction

  function automatic logic [ADDR_W-1:0] address_pair(addr_t low, addr_t high);
    return {model[high][7:0], model[low]};
  endfunction

  function automatic logic [31:0] status_value();
    return (32'(init_done) << REG_STATUS_INIT_DONE_LSB) |
        (32'(status_drive.lock_busy) << REG_STATUS_LOCK_BUSY_LSB) |
        (32'(status_drive.maint_busy) << REG_STATUS_MAINT_BUSY_LSB) |
        (32'(status_drive.alloc_busy) << REG_STATUS_ALLOC_BUSY_LSB) |
        (32'(status_drive.alloc_err) << REG_STATUS_ALLOC_ERR_LSB) |
        (32'(status_drive.scrub_busy) << REG_STATUS_SCRUB_BUSY_LSB);
  endfunction

  function automatic logic [31:0] counter_read(addr_t offset, addr_t base,
                                               logic [31:0] values[MAX_PARTS]);
    int part;
    part = partition_of(offset, base);
    return part < int'(NUM_PARTITIONS) ? values[part] : '0;
  endfunction

  // PF_LEVEL holds the level in the range of PF_CFG as it stands, with both fields taken as 4
  // above 4 and a minimum above the maximum taken as the maximum
  function automatic int unsigned shown_level(int part);
    logic [31:0] setting;
    int unsigned top;
    int unsigned bottom;
    int unsigned level;
    setting = model[REG_PF_CFG_OFFSET+addr_t'(4*part)];
    top = setting[REG_PF_CFG_MAX_LEVEL_LSB+:REG_PF_CFG_MAX_LEVEL_WIDTH];
    bottom = setting[REG_PF_CFG_MIN_LEVEL_LSB+:REG_PF_CFG_MIN_LEVEL_WIDTH];
    level = pf_levels[part];
    if (top > 4) top = 4;
    if (bottom > 4) bottom = 4;
    if (bottom > top) bottom = top;
    if (level > top) return top;
    if (level < bottom) return bottom;
    return level;
  endfunction

  function automatic logic [31:0] expected_read(addr_t offset);
    if (!access_of.exists(offset)) return '0;
    if (access_of[offset] == REG_ACCESS_WO) return '0;
    if (offset == REG_STATUS_OFFSET) return status_value();
    if (offset == REG_LOCK_STATUS_OFFSET) begin
      return (32'(status_drive.lock_busy) << REG_LOCK_STATUS_BUSY_LSB) |
          (32'(status_drive.lock_done) << REG_LOCK_STATUS_DONE_LSB);
    end
    if (offset == REG_LOCK_FAIL_CNT_OFFSET) return status_drive.lock_fail_count;
    if (offset == REG_MAINT_STATUS_OFFSET) begin
      return (32'(status_drive.maint_busy) << REG_MAINT_STATUS_BUSY_LSB) |
          (32'(status_drive.maint_done) << REG_MAINT_STATUS_DONE_LSB);
    end
    if (is_partition_array(offset, REG_OCC_OFFSET))
      return counter_read(offset, REG_OCC_OFFSET, occ_model);
    if (is_partition_array(offset, REG_HIT_OFFSET))
      return counter_read(offset, REG_HIT_OFFSET, hit_model);
    if (is_partition_array(offset, REG_MISS_OFFSET)) begin
      return counter_read(offset, REG_MISS_OFFSET, miss_model);
    end
    if (is_partition_array(offset, REG_WB_OFFSET)) begin
      return counter_read(offset, REG_WB_OFFSET, writeback_model);
    end
    if (is_partition_array(offset, REG_PF_ISSUED_OFFSET)) begin
      return counter_read(offset, REG_PF_ISSUED_OFFSET, pf_counts[0]);
    end
    if (is_partition_array(offset, REG_PF_USEFUL_OFFSET)) begin
      return counter_read(offset, REG_PF_USEFUL_OFFSET, pf_counts[1]);
    end
    if (offset >= REG_PF_LEVEL_OFFSET &&
        offset < REG_PF_LEVEL_OFFSET + addr_t'(4 * REG_PF_LEVEL_COUNT)) begin
      logic [31:0] levels;
      int first;
      levels = '0;
      first  = int'(offset - REG_PF_LEVEL_OFFSET) / 4 * 8;
      for (int field = 0; field < 8; field++) begin
        if (first + field < int'(NUM_PARTITIONS)) levels[4*field+:3] = 3'(shown_level(first + field));
      end
      return levels;
    end
    if (offset >= REG_UMON_CNT_OFFSET && offset < REG_UMON_CNT_OFFSET + addr_t'(4 * UMON_SLOTS * UMON_SLOT_WORDS)) begin
      int word;
      word = int'(offset - REG_UMON_CNT_OFFSET) / 4;
      return 32'(umon_counts[word/UMON_SLOT_WORDS][word%UMON_SLOT_WORDS]);
    end
    if (offset == REG_ERR_INFO_OFFSET) begin
      if (!log_valid) return '0;
      return (32'(1) << REG_ERR_INFO_VALID_LSB) | (32'(log_event.etype) << REG_ERR_INFO_TYPE_LSB) |
          (32'(log_event.bank) << REG_ERR_INFO_BANK_LSB) |
          (32'(log_event.set) << REG_ERR_INFO_SET_LSB) |
          (32'(log_event.way) << REG_ERR_INFO_WAY_LSB);
    end
    if (offset == REG_ERR_ADDR_LO_OFFSET) return log_valid ? 32'({log_event.line, 6'b0}) : '0;
    if (offset == REG_ERR_ADDR_HI_OFFSET) return log_valid ? 32'(log_event.line >> 26) : '0;
    if (offset == REG_ERR_CORR_CNT_OFFSET) return 32'(corr_count);
    if (offset == REG_ERR_UNCORR_CNT_OFFSET) return 32'(uncorr_count);
    return model[offset];
  endfunction

  function automatic logic [31:0] strobe_bits(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // effect of a completed write access on the model
  function automatic void model_write(addr_t offset, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] bits;
    bits = strobe_bits(strobe);
    if (!access_of.exists(offset)) return;
    case (access_of[offset])
      REG_ACCESS_RW: begin
        model[offset] =
            build_value(offset, ((model[offset] & ~bits) | (data & bits)) & used_of[offset]);
        if (offset >= REG_UMON_BIND_OFFSET && offset < REG_UMON_BIND_OFFSET + addr_t'(4 * UMON_SLOTS)) begin
          bind_expected.push_back(UMON_SLOTS'(1) << ((offset - REG_UMON_BIND_OFFSET) >> 2));
        end
      end
      REG_ACCESS_RW1C: model[offset] = model[offset] & ~(data & bits & used_of[offset]);
      REG_ACCESS_WO: begin
        if (offset == REG_COMMIT_OFFSET && (data & bits) >> REG_COMMIT_COMMIT_LSB & 1) begin
          for (int part = 0; part < MAX_PARTS; part++) begin
            model[REG_MASK_ACTIVE_OFFSET+addr_t'(4*part)] =
                model[REG_MASK_SHADOW_OFFSET+addr_t'(4*part)];
          end
        end
        if (offset == REG_LOCK_CMD_OFFSET && ((data & bits) >> REG_LOCK_CMD_CMD_LSB & 3) != 0) begin
          lock_expected.push_back({
                                  2'((data & bits) >> REG_LOCK_CMD_CMD_LSB),
                                  PART_W'((data & bits) >> REG_LOCK_CMD_PARTITION_LSB),
                                  address_pair(REG_LOCK_START_LO_OFFSET, REG_LOCK_START_HI_OFFSET),
                                  address_pair(REG_LOCK_END_LO_OFFSET, REG_LOCK_END_HI_OFFSET)
                                  });
        end
        if (offset == REG_MAINT_CMD_OFFSET) begin
          maint_expected.push_back({
                                   2'((data & bits) >> REG_MAINT_CMD_OP_LSB),
                                   2'((data & bits) >> REG_MAINT_CMD_SCOPE_LSB),
                                   PART_W'((data & bits) >> REG_MAINT_CMD_PARTITION_LSB),
                                   BANK_W'((data & bits) >> REG_MAINT_CMD_BANK_LSB),
                                   SET_W'((data & bits) >> REG_MAINT_CMD_SET_LSB),
                                   WAY_W'((data & bits) >> REG_MAINT_CMD_WAY_LSB),
                                   address_pair(
                                       REG_MAINT_START_LO_OFFSET, REG_MAINT_START_HI_OFFSET
                                   ),
                                   address_pair(REG_MAINT_END_LO_OFFSET, REG_MAINT_END_HI_OFFSET)
                                   });
        end
        if (offset == REG_ERR_CLEAR_OFFSET && (data & bits) >> REG_ERR_CLEAR_CLEAR_LSB & 1) begin
          log_valid    = 1'b0;
          log_event    = '0;
          corr_count   = 0;
          uncorr_count = 0;
        end
      end
      default: begin
      end
    endcase
  endfunction

  // error events, applied after any clear of the same cycle
  function automatic void model_events(sbk_err_evt_t events[NUM_EVT_SOURCES],
                                       unit_events_t unit_events);
    logic [31:0] irq_bits;
    irq_bits = '0;
    irq_bits[REG_IRQ_STATUS_EPOCH_LSB] = unit_events.epoch;
    irq_bits[REG_IRQ_STATUS_LOCK_DONE_LSB] = unit_events.lock_done;
    irq_bits[REG_IRQ_STATUS_MAINT_DONE_LSB] = unit_events.maint_done;
    for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
      if (events[source].valid && events[source].etype != ERR_NONE) begin
        if (!log_valid) begin
          log_valid = 1'b1;
          log_event = events[source];
        end
        case (events[source].etype)
          ERR_DATA_CORR, ERR_TAG_CORR: begin
            corr_count = (corr_count == 64'hFFFF_FFFF) ? corr_count : corr_count + 1;
            irq_bits[REG_IRQ_STATUS_ECC_CORR_LSB] = 1'b1;
          end
          ERR_DATA_UNCORR, ERR_TAG_UNCORR: begin
            uncorr_count = (uncorr_count == 64'hFFFF_FFFF) ? uncorr_count : uncorr_count + 1;
            irq_bits[REG_IRQ_STATUS_ECC_UNCORR_LSB] = 1'b1;
          end
          ERR_DN_WRITEBACK, ERR_DN_FILL: begin
            uncorr_count = (uncorr_count == 64'hFFFF_FFFF) ? uncorr_count : uncorr_count + 1;
            irq_bits[REG_IRQ_STATUS_DN_ERR_LSB] = 1'b1;
          end
          ERR_POISON_FULL: begin
            uncorr_count = (uncorr_count == 64'hFFFF_FFFF) ? uncorr_count : uncorr_count + 1;
            irq_bits[REG_IRQ_STATUS_FATAL_LSB] = 1'b1;
          end
          ERR_PARTITION: irq_bits[REG_IRQ_STATUS_PART_ERR_LSB] = 1'b1;
          default: begin
          end
        endcase
      end
    end
    model[REG_IRQ_STATUS_OFFSET] |= irq_bits;
  endfunction

  // outputs that follow the registers
  function automatic logic [3:0] effective_weight(int source);
    logic [3:0] weight;
    int lsb[6] = '{
        REG_WEIGHT_PORT0_LSB,
        REG_WEIGHT_PORT1_LSB,
        REG_WEIGHT_PORT2_LSB,
        REG_WEIGHT_PORT3_LSB,
        REG_WEIGHT_PORT4_LSB,
        REG_WEIGHT_ENGINE_LSB
    };
    weight = model[REG_WEIGHT_OFFSET][lsb[source]+:4];
    return weight == 0 ? 4'd1 : weight;
  endfunction

  function automatic int effective_quota(int part);
    int quota;
    if (part >= int'(NUM_PARTITIONS)) return int'(MSHRS_PER_BANK);
    quota = int'(model[REG_PART_CFG_OFFSET+addr_t'(4*part)][REG_PART_CFG_MSHR_QUOTA_LSB+:
        REG_PART_CFG_MSHR_QUOTA_WIDTH]);
    if (quota == 0) return 1;
    if (quota > int'(MSHRS_PER_BANK)) return int'(MSHRS_PER_BANK);
    return quota;
  endfunction

  // settings that the monitors, the allocation engine and the engines take from the registers
  task automatic check_unit_settings();
    logic [31:0] ctrl;
    logic [31:0] epoch_len;
    logic [31:0] interval;
    ctrl = model[REG_CTRL_OFFSET];
    epoch_len = model[REG_EPOCH_LEN_OFFSET];
    interval = model[REG_SCRUB_INTERVAL_OFFSET];
    expect_equal("auto_alloc", 32'(umon_bus.auto_alloc), 32'(ctrl[REG_CTRL_AUTO_ALLOC_EN_LSB]));
    expect_equal("scrub_enable", 32'(engctl.scrub_enable), 32'(ctrl[REG_CTRL_SCRUB_EN_LSB]));
    expect_equal("epoch_len", umon_bus.epoch_len, epoch_len < 65536 ? 32'd65536 : epoch_len);
    expect_equal("scrub_interval", engctl.scrub_interval, interval == 0 ? 32'd1 : interval);
    expect_equal("pool", 32'(umon_bus.pool), model[REG_ALLOC_POOL_OFFSET]);
    expect_equal("pin", 32'(umon_bus.pin), model[REG_ALLOC_PIN_OFFSET]);
    for (int slot = 0; slot < UMON_SLOTS; slot++) begin
      logic [31:0] binding;
      binding = model[REG_UMON_BIND_OFFSET+addr_t'(4*slot)];
      expect_equal($sformatf("bind_enable[%0d]", slot), 32'(umon_bus.bind_enable[slot]),
                   32'(binding[REG_UMON_BIND_ENABLE_LSB]));
      expect_equal($sformatf("bind_part[%0d]", slot), 32'(umon_bus.bind_part[slot]),
                   32'(binding[REG_UMON_BIND_PARTITION_LSB+:REG_UMON_BIND_PARTITION_WIDTH]));
    end
    checks++;
    if (engctl.lock_start !== address_pair(
            REG_LOCK_START_LO_OFFSET, REG_LOCK_START_HI_OFFSET
        ) || engctl.lock_end !== address_pair(
            REG_LOCK_END_LO_OFFSET, REG_LOCK_END_HI_OFFSET
        ) || engctl.maint_start !== address_pair(
            REG_MAINT_START_LO_OFFSET, REG_MAINT_START_HI_OFFSET
        ) || engctl.maint_end !== address_pair(
            REG_MAINT_END_LO_OFFSET, REG_MAINT_END_HI_OFFSET
        )) begin
      fail($sformatf(
           "engine addresses %h %h %h %h",
           engctl.lock_start,
           engctl.lock_end,
           engctl.maint_start,
           engctl.maint_end
           ));
    end
  endtask

  // PF_CTRL and PF_CFG fields go out as written, and absent partitions give 0
  task automatic check_prefetch_settings();
    logic [31:0] ctrl;
    ctrl = model[REG_PF_CTRL_OFFSET];
    expect_equal("pf enable", 32'(pfctl.enable), 32'(ctrl[REG_PF_CTRL_ENABLE_LSB]));
    expect_equal("pf reserve", 32'(cfg.pf_reserve),
                 32'(ctrl[REG_PF_CTRL_RESERVE_LSB+:REG_PF_CTRL_RESERVE_WIDTH]));
    expect_equal("pf high", 32'(pfctl.high),
                 32'(ctrl[REG_PF_CTRL_HIGH_LSB+:REG_PF_CTRL_HIGH_WIDTH]));
    expect_equal("pf low", 32'(pfctl.low), 32'(ctrl[REG_PF_CTRL_LOW_LSB+:REG_PF_CTRL_LOW_WIDTH]));
    for (int part = 0; part < MAX_PARTS; part++) begin
      logic [31:0] setting;
      setting = part < int'(NUM_PARTITIONS) ? model[REG_PF_CFG_OFFSET+addr_t'(4*part)] : '0;
      expect_equal($sformatf("pf min_level[%0d]", part), 32'(pfctl.min_level[part]),
                   32'(setting[REG_PF_CFG_MIN_LEVEL_LSB+:REG_PF_CFG_MIN_LEVEL_WIDTH]));
      expect_equal($sformatf("pf max_level[%0d]", part), 32'(pfctl.max_level[part]),
                   32'(setting[REG_PF_CFG_MAX_LEVEL_LSB+:REG_PF_CFG_MAX_LEVEL_WIDTH]));
      expect_equal($sformatf("pf mshr_max[%0d]", part), 32'(cfg.pf_mshr_max[part]),
                   32'(setting[REG_PF_CFG_MSHR_MAX_LSB+:REG_PF_CFG_MSHR_MAX_WIDTH]));
    end
  endtask

  // every pulse seen since the last check against the ones the model expects
  task automatic check_commands();
    checks++;
    if (lock_seen.size() != lock_expected.size()) begin
      fail($sformatf("%0d lock commands, expected %0d", lock_seen.size(), lock_expected.size()));
    end else begin
      foreach (lock_seen[index]) begin
        if (lock_seen[index] !== lock_expected[index]) begin
          fail($sformatf("lock command %h, expected %h", lock_seen[index], lock_expected[index]));
        end
      end
    end
    if (maint_seen.size() != maint_expected.size()) begin
      fail($sformatf(
           "%0d maintenance commands, expected %0d", maint_seen.size(), maint_expected.size()));
    end else begin
      foreach (maint_seen[index]) begin
        if (maint_seen[index] !== maint_expected[index]) begin
          fail($sformatf(
               "maintenance command %h, expected %h", maint_seen[index], maint_expected[index]));
        end
      end
    end
    if (bind_seen.size() != bind_expected.size()) begin
      fail($sformatf("%0d bind writes, expected %0d", bind_seen.size(), bind_expected.size()));
    end else begin
      foreach (bind_seen[index]) begin
        if (bind_seen[index] !== bind_expected[index]) begin
          fail($sformatf("bind write %b, expected %b", bind_seen[index], bind_expected[index]));
        end
      end
    end
    lock_seen.delete();
    lock_expected.delete();
    maint_seen.delete();
    maint_expected.delete();
    bind_seen.delete();
    bind_expected.delete();
  endtask

  task automatic check_outputs();
    logic [31:0] status;
    logic [31:0] enable;
    status = model[REG_IRQ_STATUS_OFFSET];
    enable = model[REG_IRQ_ENABLE_OFFSET];
    expect_equal("irq_err", 32'(irq_err), 32'(|(status[4:0] & enable[4:0])));
    expect_equal("irq_epoch", 32'(irq_epoch), 32'(status[5] & enable[5]));
    expect_equal("irq_done", 32'(irq_done), 32'(|(status[7:6] & enable[7:6])));
    for (int source = 0; source <= NUM_PORTS; source++) begin
      expect_equal($sformatf("weight[%0d]", source), 32'(cfg.weight[source]), 32'(effective_weight(
                   source)));
    end
    for (int part = 0; part < MAX_PARTS; part++) begin
      logic [31:0] part_cfg;
      part_cfg = model[REG_PART_CFG_OFFSET+addr_t'(4*part)];
      expect_equal($sformatf("quota[%0d]", part), 32'(cfg.quota[part]), 32'(effective_quota(part)));
      expect_equal($sformatf("mask[%0d]", part), 32'(cfg.mask[part]),
                   model[REG_MASK_ACTIVE_OFFSET+addr_t'(4*part)]);
      expect_equal($sformatf("min_ways[%0d]", part), 32'(umon_bus.min_ways[part]),
                   32'(part_cfg[REG_PART_CFG_MIN_WAYS_LSB+:REG_PART_CFG_MIN_WAYS_WIDTH]));
      expect_equal($sformatf("part_auto[%0d]", part), 32'(umon_bus.part_auto[part]),
                   32'(part_cfg[REG_PART_CFG_AUTO_LSB]));
    end
    check_unit_settings();
    check_prefetch_settings();
    check_commands();
  endtask

  // apb requester; an access holds its signals until the next access or the next falling edge,
  // and a new access counts itself only at its own falling edge, so that a caller that idles
  // up to that edge cannot keep the last access phase alive
  task automatic apb_release_later();
    int mine;
    mine = access_seq;
    fork
      begin
        @(negedge clk);
        if (access_seq == mine) begin
          apb.psel    = 1'b0;
          apb.penable = 1'b0;
        end
      end
    join_none
  endtask

  task automatic apb_access(input bit write, input logic [REG_ADDR_W-1:0] paddr,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data,
                            input sbk_err_evt_t events[NUM_EVT_SOURCES]);
    @(negedge clk);
    access_seq++;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = paddr;
    apb.pwdata  = data;
    apb.pstrb   = write ? strobe : 4'b0;
    apb.pprot   = 3'($urandom);
    foreach (perf_drive[source]) perf_drive[source] = setup_perf[source];
    @(negedge clk);
    apb.penable = 1'b1;
    foreach (err_drive[source]) err_drive[source] = events[source];
    foreach (perf_drive[source]) perf_drive[source] = access_perf[source];
    unit_event_drive = pending_unit_events;
    #1;
    checks++;
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0) begin
      fail($sformatf("access at %h: pready %b pslverr %b", paddr, apb.pready, apb.pslverr));
    end
    read_data = apb.prdata;
    @(posedge clk);
    if (write) model_write({paddr[REG_ADDR_W-1:2], 2'b00}, data, strobe);
    model_events(events, pending_unit_events);
    #1;
    foreach (err_drive[source]) err_drive[source] = '0;
    foreach (perf_drive[source]) perf_drive[source] = '0;
    foreach (setup_perf[source]) setup_perf[source] = '0;
    foreach (access_perf[source]) access_perf[source] = '0;
    unit_event_drive = '{default: 0};
    pending_unit_events = '{default: 0};
    apb_release_later();
    check_outputs();
  endtask

  task automatic write_reg(input logic [REG_ADDR_W-1:0] paddr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    apb_access(1'b1, paddr, data, strobe, ignored, no_events);
  endtask

  task automatic check_reg(input logic [REG_ADDR_W-1:0] paddr);
    logic [31:0] value;
    logic [31:0] expected;
    expected = expected_read({paddr[REG_ADDR_W-1:2], 2'b00});
    apb_access(1'b0, paddr, 32'($urandom), 4'hF, value, no_events);
    expect_equal($sformatf("register %h", paddr), value, expected);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n          = 1'b0;
    apb.psel       = 1'b0;
    apb.penable    = 1'b0;
    alloc_commit   = 1'b0;
    alloc_part_sel = '0;
    alloc_mask     = '0;
    foreach (err_drive[source]) err_drive[source] = '0;
    foreach (perf_drive[source]) perf_drive[source] = '0;
    foreach (setup_perf[source]) setup_perf[source] = '0;
    foreach (access_perf[source]) access_perf[source] = '0;
    unit_event_drive = '{default: 0};
    pending_unit_events = '{default: 0};
    status_drive = '{default: 0};
    foreach (umon_counts[slot, index]) umon_counts[slot][index] = '0;
    pf_levels = '0;
    foreach (pf_counts[kind, part]) pf_counts[kind][part] = '0;
    repeat (cycles) begin
      @(negedge clk);
      checks++;
      if (apb.pready !== 1'b0 || irq_err || irq_epoch || irq_done) begin
        fail("pready or an interrupt is high in reset");
      end
    end
    build_model();
    check_commands();
    rst_n = 1'b1;
  endtask

  function automatic addr_t random_mapped();
    return mapped[$urandom_range(mapped.size()-1)];
  endfunction

  // every listed register and a sample of the unlisted offsets
  task automatic check_all();
    foreach (mapped[index]) check_reg(mapped[index]);
    for (int offset = 0; offset < (1 << REG_ADDR_W); offset += 4) begin
      if (!access_of.exists(addr_t'(offset)) && ($urandom_range(7) == 0 || offset >= 12'hFF0)) begin
        check_reg(addr_t'(offset));
      end
    end
  endtask

  // tests
  task automatic test_reset_values();
    check_all();
    init_done = 1'b1;
    check_reg(REG_STATUS_OFFSET);
    check_outputs();
  endtask

  task automatic test_random_access();
    for (int count = 0; count < RANDOM_ACCESSES; count++) begin
      logic [REG_ADDR_W-1:0] paddr;
      int pick;
      pick = $urandom_range(99);
      if (pick < 85) paddr = random_mapped();
      else if (pick < 95) paddr = addr_t'($urandom) & ~addr_t'(3);
      else paddr = random_mapped() | addr_t'($urandom_range(3));
      if ($urandom_range(1)) begin
        write_reg(paddr, $urandom, 4'($urandom));
      end else begin
        check_reg(paddr);
      end
      if ($urandom_range(15) == 0) init_done = ~init_done;
      if ($urandom_range(15) == 0) status_drive = random_status();
      if ($urandom_range(63) == 0) randomize_umon_counts();
      if ($urandom_range(63) == 0) randomize_prefetcher();
    end
    check_all();
  endtask

  // a software commit and an engine commit land in the same cycle
  task automatic test_commit_race();
    logic [MAX_PARTS-1:0] select;
    logic [MAX_PARTS-1:0][MAX_WAYS-1:0] engine_mask;
    logic [31:0] ignored;
    for (int round = 0; round < 40; round++) begin
      for (int part = 0; part < MAX_PARTS; part++) begin
        write_reg(REG_MASK_SHADOW_OFFSET + addr_t'(4 * part), $urandom, 4'($urandom));
      end
      select = MAX_PARTS'($urandom);
      for (int part = 0; part < MAX_PARTS; part++) engine_mask[part] = MAX_WAYS'($urandom);

      // the engine pulse shares the access phase of COMMIT, or comes alone
      @(negedge clk);
      access_seq++;
      apb.psel    = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite  = 1'b1;
      apb.paddr   = REG_COMMIT_OFFSET;
      apb.pwdata  = round % 4 == 3 ? 32'h0 : 32'h1;
      apb.pstrb   = 4'h1;
      @(negedge clk);
      apb.penable    = 1'b1;
      alloc_commit   = 1'b1;
      alloc_part_sel = select;
      alloc_mask     = engine_mask;
      @(posedge clk);
      for (int part = 0; part < MAX_PARTS; part++) begin
        addr_t active;
        active = REG_MASK_ACTIVE_OFFSET + addr_t'(4 * part);
        if (part >= int'(NUM_PARTITIONS)) continue;
        if (select[part]) model[active] = 32'(engine_mask[part]) & WAY_MASK;
        else if (apb.pwdata[0]) model[active] = model[REG_MASK_SHADOW_OFFSET+addr_t'(4*part)];
      end
      #1;
      alloc_commit = 1'b0;
      apb_release_later();
      check_outputs();
      for (int part = 0; part < MAX_PARTS; part++) begin
        check_reg(REG_MASK_ACTIVE_OFFSET + addr_t'(4 * part));
        check_reg(REG_MASK_SHADOW_OFFSET + addr_t'(4 * part));
      end
    end
    apb_access(1'b0, REG_ID_OFFSET, '0, '0, ignored, no_events);
  endtask

  function automatic sbk_err_evt_t random_event(bit allow_none);
    sbk_err_evt_t event_record;
    event_record = '0;
    if (allow_none && $urandom_range(2) == 0) return event_record;
    event_record.valid = 1'b1;
    event_record.etype = err_type_e'($urandom_range(allow_none ? 0 : 1, 8));
    event_record.line  = LINE_ADDR_W'({$urandom, $urandom});
    event_record.bank  = BANK_W'($urandom);
    event_record.set   = SET_W'($urandom);
    event_record.way   = WAY_W'($urandom);
    return event_record;
  endfunction

  // error events alone, with register accesses, with clears and with interrupt enables
  task automatic test_error_log();
    sbk_err_evt_t events[NUM_EVT_SOURCES];
    logic [31:0] ignored;
    for (int round = 0; round < 400; round++) begin
      int kind;
      addr_t target;
      logic [31:0] data;
      foreach (events[source]) events[source] = '0;
      if ($urandom_range(3) != 0) begin
        foreach (events[source]) events[source] = random_event(1'b1);
      end
      kind = $urandom_range(5);
      data = $urandom;
      case (kind)
        0: target = REG_ERR_CLEAR_OFFSET;
        1: target = REG_IRQ_STATUS_OFFSET;
        2: target = REG_IRQ_ENABLE_OFFSET;
        default: target = REG_ID_OFFSET;
      endcase
      apb_access(kind < 3, target, data, 4'($urandom), ignored, events);
      if ($urandom_range(3) == 0) begin
        check_reg(REG_ERR_INFO_OFFSET);
        check_reg(REG_ERR_ADDR_LO_OFFSET);
        check_reg(REG_ERR_ADDR_HI_OFFSET);
        check_reg(REG_ERR_CORR_CNT_OFFSET);
        check_reg(REG_ERR_UNCORR_CNT_OFFSET);
        check_reg(REG_IRQ_STATUS_OFFSET);
      end
    end

    // the first of several events in one cycle is the lowest source
    write_reg(REG_ERR_CLEAR_OFFSET, 32'h1);
    foreach (events[source]) events[source] = random_event(1'b0);
    apb_access(1'b0, REG_ID_OFFSET, '0, '0, ignored, events);
    check_reg(REG_ERR_INFO_OFFSET);
    check_reg(REG_ERR_ADDR_LO_OFFSET);
    check_reg(REG_ERR_ADDR_HI_OFFSET);

    // saturation: both counts start a few events below 2**32
    idle(2);
    force u_regs.corr_count_q = 32'hFFFF_FFEB;
    force u_regs.uncorr_count_q = 32'hFFFF_FFD7;
    @(negedge clk);
    release u_regs.corr_count_q;
    release u_regs.uncorr_count_q;
    corr_count   = 32'hFFFF_FFEB;
    uncorr_count = 32'hFFFF_FFD7;
    for (int round = 0; round < 40; round++) begin
      foreach (events[source]) events[source] = random_event(1'b0);
      apb_access(1'b0, REG_ID_OFFSET, '0, '0, ignored, events);
      check_reg(REG_ERR_CORR_CNT_OFFSET);
      check_reg(REG_ERR_UNCORR_CNT_OFFSET);
    end
    if (corr_count != 64'hFFFF_FFFF || uncorr_count != 64'hFFFF_FFFF) begin
      fail($sformatf("error counts %0d and %0d short of saturation", corr_count, uncorr_count));
    end
  endtask

  // status levels of the units
  function automatic unit_status_t random_status();
    unit_status_t status;
    status.lock_busy       = 1'($urandom);
    status.lock_done       = 1'($urandom);
    status.lock_fail_count = $urandom_range(3) == 0 ? 32'hFFFF_FFFF : $urandom;
    status.maint_busy      = 1'($urandom);
    status.maint_done      = 1'($urandom);
    status.scrub_busy      = 1'($urandom);
    status.alloc_busy      = 1'($urandom);
    status.alloc_err       = 1'($urandom);
    return status;
  endfunction

  task automatic randomize_prefetcher();
    foreach (pf_levels[part]) pf_levels[part] = PF_LEVEL_W'($urandom);
    foreach (pf_counts[kind, part]) begin
      pf_counts[kind][part] = $urandom_range(7) == 0 ? '1 : $urandom;
    end
  endtask

  task automatic randomize_umon_counts();
    foreach (umon_counts[slot, index]) begin
      umon_counts[slot][index] = $urandom_range(7) == 0 ? '1 : UMON_CNT_W'($urandom);
    end
  endtask

  // a random bank event; occupancy leaves only partitions whose model count allows it
  function automatic sbk_perf_evt_t random_perf(ref longint available[MAX_PARTS], ref longint total,
                                                input int inc_weight, input int dec_density);
    sbk_perf_evt_t event_record;
    int kind;
    event_record = '0;
    event_record.req_part = PART_W'($urandom_range(NUM_PARTITIONS - 1));
    event_record.req_line = LINE_ADDR_W'({$urandom, $urandom});
    kind = $urandom_range(2);
    event_record.hit = kind == 1;
    event_record.miss = kind == 2;
    if ($urandom_range(99) < inc_weight && total < LINES) begin
      event_record.occ_inc = 1'b1;
      event_record.occ_inc_part = PART_W'($urandom_range(NUM_PARTITIONS - 1));
      total++;
    end
    event_record.writeback = 1'($urandom);
    event_record.writeback_part = PART_W'($urandom_range(NUM_PARTITIONS - 1));
    // the owners of ways not flagged are noise that must be ignored
    for (int way = 0; way < MAX_WAYS; way++) begin
      event_record.occ_dec_part[way] = PART_W'($urandom);
    end
    for (int way = 0; way < int'(NUM_WAYS); way++) begin
      if ($urandom_range(99) < dec_density) begin
        int part;
        part = $urandom_range(NUM_PARTITIONS - 1);
        for (int step = 0; step < int'(NUM_PARTITIONS) && available[part] == 0; step++) begin
          part = (part + 1) % int'(NUM_PARTITIONS);
        end
        if (available[part] != 0) begin
          available[part]--;
          total--;
          event_record.occ_dec[way] = 1'b1;
          event_record.occ_dec_part[way] = PART_W'(part);
        end
      end
    end
    return event_record;
  endfunction

  // one cycle's events of every bank, drawn against the model as it stands
  function automatic void random_bank_events(output sbk_perf_evt_t events[NUM_EVT_SOURCES],
                                             input int inc_weight, input int dec_density);
    longint available[MAX_PARTS];
    longint total;
    total = 0;
    for (int part = 0; part < MAX_PARTS; part++) begin
      available[part] = longint'(occ_model[part]);
      total += available[part];
    end
    foreach (events[source]) events[source] = '0;
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      events[bank] = random_perf(available, total, inc_weight, dec_density);
    end
  endfunction

  // Drive bank events at every falling edge. The model sees them at the next rising edge, one
  // cycle ahead of the falling edge that draws the next ones.
  task automatic drive_bank_events(input int cycles, input int inc_weight, input int dec_density);
    sbk_perf_evt_t events[NUM_EVT_SOURCES];
    repeat (cycles) begin
      @(negedge clk);
      random_bank_events(events, inc_weight, dec_density);
      foreach (perf_drive[source]) perf_drive[source] = events[source];
    end
    @(negedge clk);
    foreach (perf_drive[source]) perf_drive[source] = '0;
  endtask

  task automatic check_counters();
    idle(2);
    for (int part = 0; part < MAX_PARTS; part++) begin
      check_reg(REG_OCC_OFFSET + addr_t'(4 * part));
      check_reg(REG_HIT_OFFSET + addr_t'(4 * part));
      check_reg(REG_MISS_OFFSET + addr_t'(4 * part));
      check_reg(REG_WB_OFFSET + addr_t'(4 * part));
    end
  endtask

  // writes to the command registers and their address registers
  task automatic test_commands();
    addr_t targets[] = '{
        REG_LOCK_CMD_OFFSET,
        REG_LOCK_START_LO_OFFSET,
        REG_LOCK_START_HI_OFFSET,
        REG_LOCK_END_LO_OFFSET,
        REG_LOCK_END_HI_OFFSET,
        REG_MAINT_CMD_OFFSET,
        REG_MAINT_START_LO_OFFSET,
        REG_MAINT_START_HI_OFFSET,
        REG_MAINT_END_LO_OFFSET,
        REG_MAINT_END_HI_OFFSET,
        REG_UMON_BIND_OFFSET,
        REG_CTRL_OFFSET,
        REG_EPOCH_LEN_OFFSET,
        REG_SCRUB_INTERVAL_OFFSET,
        REG_ALLOC_POOL_OFFSET,
        REG_ALLOC_PIN_OFFSET,
        REG_PART_CFG_OFFSET
    };
    for (int count = 0; count < 3000; count++) begin
      addr_t target;
      logic [31:0] data;
      target = targets[$urandom_range(targets.size()-1)];
      if (target == REG_UMON_BIND_OFFSET) target += addr_t'(4 * $urandom_range(UMON_SLOTS - 1));
      if (target == REG_PART_CFG_OFFSET) target += addr_t'(4 * $urandom_range(MAX_PARTS - 1));
      data = $urandom;
      // short lengths and intervals, and command fields at their ends
      if (target == REG_EPOCH_LEN_OFFSET && $urandom_range(1)) data = $urandom_range(70000);
      if (target == REG_SCRUB_INTERVAL_OFFSET && $urandom_range(1)) data = $urandom_range(2);
      if ((target == REG_LOCK_CMD_OFFSET || target == REG_MAINT_CMD_OFFSET) && $urandom_range(
              3
          ) == 0) begin
        data = $urandom_range(1) ? 32'h0 : 32'hFFFF_FFFF;
      end
      if ($urandom_range(4) == 0) begin
        check_reg(target);
      end else begin
        write_reg(target, data, $urandom_range(3) == 0 ? 4'($urandom) : 4'hF);
      end
    end
    check_all();
  endtask

  // status levels, and the unit events of IRQ_STATUS against clears in the same cycle
  task automatic test_status();
    addr_t status_regs[] = '{
        REG_STATUS_OFFSET,
        REG_LOCK_STATUS_OFFSET,
        REG_LOCK_FAIL_CNT_OFFSET,
        REG_MAINT_STATUS_OFFSET
    };
    logic [31:0] ignored;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      status_drive = '{default: 0};
      case (bit_index)
        0: status_drive.lock_busy = 1'b1;
        1: status_drive.lock_done = 1'b1;
        2: status_drive.maint_busy = 1'b1;
        3: status_drive.maint_done = 1'b1;
        4: status_drive.scrub_busy = 1'b1;
        5: status_drive.alloc_busy = 1'b1;
        6: status_drive.alloc_err = 1'b1;
        default: status_drive.lock_fail_count = 32'h8000_0001;
      endcase
      foreach (status_regs[index]) check_reg(status_regs[index]);
    end
    for (int round = 0; round < 300; round++) begin
      status_drive = random_status();
      if ($urandom_range(3) == 0) init_done = ~init_done;
      check_reg(status_regs[$urandom_range(status_regs.size()-1)]);
    end

    // a status register shows its level in the access phase, whatever it was in the setup phase
    for (int round = 0; round < 200; round++) begin
      addr_t target;
      logic [31:0] value;
      logic [31:0] expected;
      bit irq_round;
      irq_round = $urandom_range(3) == 0;
      target = irq_round ? REG_IRQ_STATUS_OFFSET :
          status_regs[$urandom_range(status_regs.size()-1)];
      if (target == REG_LOCK_FAIL_CNT_OFFSET) target = REG_STATUS_OFFSET;
      status_drive = random_status();
      @(negedge clk);
      access_seq++;
      apb.psel    = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite  = 1'b0;
      apb.paddr   = target;
      apb.pstrb   = 4'b0;
      if (irq_round) begin
        unit_event_drive.epoch      = 1'($urandom);
        unit_event_drive.lock_done  = 1'($urandom);
        unit_event_drive.maint_done = 1'($urandom);
      end
      @(posedge clk);
      model_events(no_events, unit_event_drive);
      @(negedge clk);
      apb.penable = 1'b1;
      unit_event_drive = '{default: 0};
      status_drive = random_status();
      if ($urandom_range(3) == 0) init_done = ~init_done;
      expected = expected_read(target);
      #1;
      value = apb.prdata;
      expect_equal($sformatf("register %h read in its access phase", target), value, expected);
      @(posedge clk);
      #1;
      apb_release_later();
      check_outputs();
    end

    write_reg(REG_IRQ_ENABLE_OFFSET, 32'hFF);
    for (int round = 0; round < 400; round++) begin
      int kind;
      pending_unit_events.epoch      = $urandom_range(2) == 0;
      pending_unit_events.lock_done  = $urandom_range(2) == 0;
      pending_unit_events.maint_done = $urandom_range(2) == 0;
      kind                           = $urandom_range(3);
      case (kind)
        0: apb_access(1'b1, REG_IRQ_STATUS_OFFSET, 32'hFF, 4'h1, ignored, no_events);
        1: apb_access(1'b1, REG_IRQ_STATUS_OFFSET, $urandom, 4'($urandom), ignored, no_events);
        2: apb_access(1'b1, REG_IRQ_ENABLE_OFFSET, $urandom, 4'($urandom), ignored, no_events);
        default: apb_access(1'b0, REG_IRQ_STATUS_OFFSET, '0, '0, ignored, no_events);
      endcase
      if ($urandom_range(2) == 0) check_reg(REG_IRQ_STATUS_OFFSET);
    end

    // each event against a clear of its own bit in the same cycle
    for (
        int bit_index = REG_IRQ_STATUS_EPOCH_LSB;
        bit_index <= REG_IRQ_STATUS_MAINT_DONE_LSB;
        bit_index++
    ) begin
      write_reg(REG_IRQ_STATUS_OFFSET, 32'hFF);
      check_reg(REG_IRQ_STATUS_OFFSET);
      pending_unit_events.epoch      = bit_index == REG_IRQ_STATUS_EPOCH_LSB;
      pending_unit_events.lock_done  = bit_index == REG_IRQ_STATUS_LOCK_DONE_LSB;
      pending_unit_events.maint_done = bit_index == REG_IRQ_STATUS_MAINT_DONE_LSB;
      apb_access(1'b1, REG_IRQ_STATUS_OFFSET, 32'(1) << bit_index, 4'hF, ignored, no_events);
      expect_equal("event against its clear", expected_read(REG_IRQ_STATUS_OFFSET),
                   32'(1) << bit_index);
      check_reg(REG_IRQ_STATUS_OFFSET);
      write_reg(REG_IRQ_STATUS_OFFSET, 32'(1) << bit_index);
      check_reg(REG_IRQ_STATUS_OFFSET);
    end
    write_reg(REG_IRQ_ENABLE_OFFSET, 32'h0);
  endtask

  // monitor counters through the read port of the counter block
  task automatic test_umon_read();
    for (int round = 0; round < 4; round++) begin
      addr_t order[$];
      randomize_umon_counts();
      for (int offset = REG_UMON_CNT_OFFSET; offset < 'h800; offset += 4)
      order.push_back(addr_t'(offset));
      order.shuffle();
      foreach (order[index]) begin
        check_reg(order[index]);
        // a change between reads is seen by the next one
        if ($urandom_range(15) == 0) randomize_umon_counts();
      end
    end
  endtask

  // per-partition counters
  task automatic test_counters();
    logic [31:0] ignored;
    sbk_perf_evt_t events[NUM_EVT_SOURCES];

    // lines arrive, then mixed traffic with sparse and dense removal
    drive_bank_events(300, 90, 0);
    check_counters();
    for (int round = 0; round < 6; round++) begin
      drive_bank_events(200, 60, round % 2 == 0 ? 5 : 40);
      check_counters();
    end

    // every way of every bank leaves in one cycle, each from its own owner
    drive_bank_events(100, 100, 0);
    for (int cycles = 0; cycles < 20; cycles++) begin
      drive_bank_events(1, 0, 100);
    end
    check_counters();

    // clears under traffic: events in the cycles before a clear are cleared, and those of its
    // own cycle count
    fork
      drive_bank_events(600, 50, 10);
      begin
        repeat (40) begin
          idle($urandom_range(5));
          write_reg(REG_CNT_CLEAR_OFFSET, $urandom_range(3) == 0 ? 32'h2 : 32'h1, 4'($urandom_range(
                    1, 15)));
        end
      end
    join
    check_counters();

    // the same, one event at a time on partition 0 and partition NUM_PARTITIONS-1
    for (int phase = 0; phase < 3; phase++) begin
      write_reg(REG_CNT_CLEAR_OFFSET, 32'h1);
      foreach (events[source]) events[source] = '0;
      events[0].hit = 1'b1;
      events[0].req_part = '0;
      if (NUM_BANKS > 1) begin
        events[NUM_BANKS-1].miss = 1'b1;
        events[NUM_BANKS-1].req_part = PART_W'(NUM_PARTITIONS - 1);
      end
      events[NUM_BANKS-1].writeback = 1'b1;
      events[NUM_BANKS-1].writeback_part = PART_W'(NUM_PARTITIONS - 1);
      if (phase == 0) setup_perf = events;
      if (phase == 1) access_perf = events;
      if (phase == 2) begin
        setup_perf  = events;
        access_perf = events;
      end
      apb_access(1'b1, REG_CNT_CLEAR_OFFSET, 32'h1, 4'h1, ignored, no_events);
      expect_equal("hits after a clear", hit_model[0], phase == 0 ? 32'd0 : 32'd1);
      check_counters();
    end

    // an event is read by an access whose setup phase is two cycles after it
    for (int round = 0; round < 8; round++) begin
      logic [31:0] value;
      int part;
      part = $urandom_range(NUM_PARTITIONS - 1);
      @(negedge clk);
      foreach (perf_drive[source]) perf_drive[source] = '0;
      perf_drive[0].hit = 1'b1;
      perf_drive[0].req_part = PART_W'(part);
      perf_drive[0].occ_inc = 1'b1;
      perf_drive[0].occ_inc_part = PART_W'(part);
      @(negedge clk);
      perf_drive[0] = '0;
      apb_access(1'b0, REG_HIT_OFFSET + addr_t'(4 * part), '0, '0, value, no_events);
      expect_equal("hit read two cycles after its event", value, hit_model[part]);
      apb_access(1'b0, REG_OCC_OFFSET + addr_t'(4 * part), '0, '0, value, no_events);
      expect_equal("occupancy read after its event", value, occ_model[part]);
    end

    // wrap: the counters of the first and last partition start just below 2**32
    idle(2);
    force u_regs.u_perf.g_part[0].g_built.hit_q = 32'hFFFF_FFFD;
    force u_regs.u_perf.g_part[0].g_built.miss_q = 32'hFFFF_FFFE;
    force u_regs.u_perf.g_part[NUM_PARTITIONS-1].g_built.writeback_q = 32'hFFFF_FFFC;
    @(negedge clk);
    release u_regs.u_perf.g_part[0].g_built.hit_q;
    release u_regs.u_perf.g_part[0].g_built.miss_q;
    release u_regs.u_perf.g_part[NUM_PARTITIONS-1].g_built.writeback_q;
    hit_model[0] = 32'hFFFF_FFFD;
    miss_model[0] = 32'hFFFF_FFFE;
    writeback_model[NUM_PARTITIONS-1] = 32'hFFFF_FFFC;
    check_counters();
    for (int cycles = 0; cycles < 3; cycles++) begin
      @(negedge clk);
      foreach (perf_drive[source]) perf_drive[source] = '0;
      for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
        perf_drive[bank].hit = bank % 2 == 0;
        perf_drive[bank].miss = bank % 2 == 1 || NUM_BANKS == 1;
        perf_drive[bank].hit = perf_drive[bank].hit && !perf_drive[bank].miss;
        perf_drive[bank].req_part = '0;
        perf_drive[bank].writeback = 1'b1;
        perf_drive[bank].writeback_part = PART_W'(NUM_PARTITIONS - 1);
      end
    end
    @(negedge clk);
    foreach (perf_drive[source]) perf_drive[source] = '0;
    check_counters();
    drive_bank_events(100, 50, 20);
    check_counters();
  endtask

  // prefetch settings, levels and counters, and CNT_CLEAR toward the prefetcher
  task automatic test_prefetch();
    addr_t targets[$];
    int clears;
    logic [31:0] ignored;
    for (int word = 0; word < int'(REG_PF_LEVEL_COUNT); word++) begin
      targets.push_back(REG_PF_LEVEL_OFFSET + addr_t'(4 * word));
    end
    for (int part = 0; part < MAX_PARTS; part++) begin
      targets.push_back(REG_PF_CFG_OFFSET + addr_t'(4 * part));
      targets.push_back(REG_PF_ISSUED_OFFSET + addr_t'(4 * part));
      targets.push_back(REG_PF_USEFUL_OFFSET + addr_t'(4 * part));
    end
    targets.push_back(REG_PF_CTRL_OFFSET);

    // reset values first, then every register with the prefetcher's values changing between reads
    foreach (targets[index]) check_reg(targets[index]);
    for (int round = 0; round < 4; round++) begin
      addr_t order[$];
      randomize_prefetcher();
      order = targets;
      order.shuffle();
      foreach (order[index]) begin
        check_reg(order[index]);
        if ($urandom_range(7) == 0) randomize_prefetcher();
      end
    end

    // writes with random strobes, field values past their limits, and reads between them
    for (int count = 0; count < 2000; count++) begin
      addr_t target;
      logic [31:0] data;
      target = targets[$urandom_range(targets.size()-1)];
      data   = $urandom_range(3) == 0 ? 32'hFFFF_FFFF : $urandom;
      if ($urandom_range(2) == 0) begin
        check_reg(target);
      end else begin
        write_reg(target, data, $urandom_range(3) == 0 ? 4'($urandom) : 4'hF);
      end
      if ($urandom_range(15) == 0) randomize_prefetcher();
    end

    // PF_LEVEL read in the transfer right after a PF_CFG write, with levels outside the range
    for (int count = 0; count < 400; count++) begin
      int part;
      part = $urandom_range(MAX_PARTS - 1);
      randomize_prefetcher();
      write_reg(REG_PF_CFG_OFFSET + addr_t'(4 * part), $urandom);
      check_reg(REG_PF_LEVEL_OFFSET + addr_t'(4 * (part / 8)));
    end

    // CNT_CLEAR pulses the prefetcher's clear once per access with bit 0 set
    clears = pf_clears;
    write_reg(REG_CNT_CLEAR_OFFSET, 32'h1);
    write_reg(REG_CNT_CLEAR_OFFSET, 32'h2);
    write_reg(REG_CNT_CLEAR_OFFSET, 32'h1, 4'h2);
    write_reg(REG_CNT_CLEAR_OFFSET, 32'hFFFF_FFFF, 4'h1);
    apb_access(1'b0, REG_CNT_CLEAR_OFFSET, 32'h1, 4'hF, ignored, no_events);
    expect_equal("prefetcher clears", 32'(pf_clears - clears), 32'd2);
    check_all();
  endtask

  // reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    sbk_err_evt_t events[NUM_EVT_SOURCES];
    for (int round = 0; round < 20; round++) begin
      for (int count = 0; count < 30; count++) begin
        foreach (events[source]) events[source] = random_event(1'b1);
        random_bank_events(access_perf, 80, 5);
        apb_access(1'b1, random_mapped(), $urandom, 4'($urandom), value, events);
      end
      write_reg(REG_COMMIT_OFFSET, 32'h1);
      reset_dut($urandom_range(1, 4));
      apb_access(1'b0, REG_MASK_ACTIVE_OFFSET, '0, '0, value, no_events);
      expect_equal("first access after reset", value, expected_read(REG_MASK_ACTIVE_OFFSET));
      check_all();
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    init_done      = 1'b0;
    alloc_commit   = 1'b0;
    alloc_part_sel = '0;
    alloc_mask     = '0;
    apb.psel       = 1'b0;
    apb.penable    = 1'b0;
    apb.pwrite     = 1'b0;
    apb.paddr      = '0;
    apb.pwdata     = '0;
    apb.pstrb      = '0;
    apb.pprot      = '0;
    foreach (err_drive[source]) err_drive[source] = '0;
    foreach (perf_drive[source]) perf_drive[source] = '0;
    foreach (setup_perf[source]) setup_perf[source] = '0;
    foreach (access_perf[source]) access_perf[source] = '0;
    status_drive = '{default: 0};
    unit_event_drive = '{default: 0};
    pending_unit_events = '{default: 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    reset_dut(4);

    case (test_name)
      "reset_values": test_reset_values();
      "random_access": test_random_access();
      "commit_race": test_commit_race();
      "error_log": test_error_log();
      "reset_mid_traffic": test_reset_mid_traffic();
      "commands": test_commands();
      "status": test_status();
      "umon_read": test_umon_read();
      "counters": test_counters();
      "prefetch": test_prefetch();
      "all": begin
        test_reset_values();
        test_random_access();
        test_commit_race();
        test_error_log();
        test_reset_mid_traffic();
        test_commands();
        test_status();
        test_umon_read();
        test_counters();
        test_prefetch();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(2);
    $display("tb_regs: test %s, %0d checks, %0d cycles", test_name, checks, cycle);
    if (errors != 0) $fatal(1, "tb_regs: test %s failed with %0d errors", test_name, errors);
    $display("PASS tb_regs %s", test_name);
    $finish;
  end

endmodule
