`timescale 1ns / 1ps

// Expected values come from the register table through sbk_regs_pkg (offsets, access, reset, used
// bits, field positions) and from the interface specification's rules, modelled below.
module tb_regs;
  import sbk_pkg::*;
  import sbk_regs_pkg::*;

  parameter int unsigned NUM_BANKS = 4;
  parameter int unsigned NUM_WAYS = 16;
  parameter int unsigned MSHRS_PER_BANK = 16;
  parameter int unsigned UMON_SAMPLED_SETS = 32;
  parameter int unsigned NUM_PARTITIONS = 16;

  localparam int unsigned NUM_EVT_SOURCES = NUM_BANKS + 2;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RANDOM_ACCESSES = 6000;
  localparam logic [31:0] WAY_MASK = 32'((33'(1) << NUM_WAYS) - 33'(1));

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

  sbk_apb_if apb ();
  sbk_cfg_if cfg ();
  sbk_mask_if mask_bus ();
  sbk_evt_if evt_bus[NUM_EVT_SOURCES] ();

  for (genvar source = 0; source < NUM_EVT_SOURCES; source++) begin : g_evt
    assign evt_bus[source].err  = err_drive[source];
    assign evt_bus[source].perf = '0;
  end

  assign mask_bus.alloc_commit   = alloc_commit;
  assign mask_bus.alloc_part_sel = alloc_part_sel;
  assign mask_bus.alloc_mask     = alloc_mask;

  sbk_regs #(
      .NUM_BANKS        (NUM_BANKS),
      .NUM_WAYS         (NUM_WAYS),
      .MSHRS_PER_BANK   (MSHRS_PER_BANK),
      .UMON_SAMPLED_SETS(UMON_SAMPLED_SETS),
      .NUM_PARTITIONS   (NUM_PARTITIONS),
      .NUM_EVT_SOURCES  (NUM_EVT_SOURCES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .apb      (apb),
      .cfg      (cfg),
      .mask     (mask_bus),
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
      REG_WB_OFFSET
  };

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
  endfunction

  function automatic logic [31:0] expected_read(addr_t offset);
    if (!access_of.exists(offset)) return '0;
    if (access_of[offset] == REG_ACCESS_WO) return '0;
    if (offset == REG_STATUS_OFFSET) return 32'(init_done) << REG_STATUS_INIT_DONE_LSB;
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
      end
      REG_ACCESS_RW1C: model[offset] = model[offset] & ~(data & bits & used_of[offset]);
      REG_ACCESS_WO: begin
        if (offset == REG_COMMIT_OFFSET && (data & bits) >> REG_COMMIT_COMMIT_LSB & 1) begin
          for (int part = 0; part < MAX_PARTS; part++) begin
            model[REG_MASK_ACTIVE_OFFSET+addr_t'(4*part)] =
                model[REG_MASK_SHADOW_OFFSET+addr_t'(4*part)];
          end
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
  function automatic void model_events(sbk_err_evt_t events[NUM_EVT_SOURCES]);
    logic [31:0] irq_bits;
    irq_bits = '0;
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
      expect_equal($sformatf("quota[%0d]", part), 32'(cfg.quota[part]), 32'(effective_quota(part)));
      expect_equal($sformatf("mask[%0d]", part), 32'(cfg.mask[part]),
                   model[REG_MASK_ACTIVE_OFFSET+addr_t'(4*part)]);
    end
  endtask

  // apb requester; an access holds its signals until the next access or the next falling edge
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
    access_seq++;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = paddr;
    apb.pwdata  = data;
    apb.pstrb   = write ? strobe : 4'b0;
    apb.pprot   = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    foreach (err_drive[source]) err_drive[source] = events[source];
    #1;
    checks++;
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0) begin
      fail($sformatf("access at %h: pready %b pslverr %b", paddr, apb.pready, apb.pslverr));
    end
    read_data = apb.prdata;
    @(posedge clk);
    if (write) model_write({paddr[REG_ADDR_W-1:2], 2'b00}, data, strobe);
    model_events(events);
    #1;
    foreach (err_drive[source]) err_drive[source] = '0;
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
    repeat (cycles) begin
      @(negedge clk);
      checks++;
      if (apb.pready !== 1'b0 || irq_err || irq_epoch || irq_done) begin
        fail("pready or an interrupt is high in reset");
      end
    end
    build_model();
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
      access_seq++;
      @(negedge clk);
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
  endtask

  // reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    sbk_err_evt_t events[NUM_EVT_SOURCES];
    for (int round = 0; round < 20; round++) begin
      for (int count = 0; count < 30; count++) begin
        foreach (events[source]) events[source] = random_event(1'b1);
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
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    reset_dut(4);

    case (test_name)
      "reset_values": test_reset_values();
      "random_access": test_random_access();
      "commit_race": test_commit_race();
      "error_log": test_error_log();
      "reset_mid_traffic": test_reset_mid_traffic();
      "all": begin
        test_reset_values();
        test_random_access();
        test_commit_race();
        test_error_log();
        test_reset_mid_traffic();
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
