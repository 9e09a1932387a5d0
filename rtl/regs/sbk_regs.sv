module sbk_regs
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
#(
    parameter int unsigned NUM_BANKS         = 4,
    parameter int unsigned NUM_WAYS          = 16,
    parameter int unsigned SETS_PER_BANK     = 256,
    parameter int unsigned MSHRS_PER_BANK    = 16,
    parameter int unsigned UMON_SAMPLED_SETS = 32,
    parameter int unsigned NUM_PARTITIONS    = 16,
    parameter int unsigned PF_STREAMS        = 8,
    parameter int unsigned NUM_EVT_SOURCES   = NUM_BANKS + 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    sbk_apb_if.slave   apb,
    sbk_cfg_if.regs    cfg,
    sbk_mask_if.regs   mask,
    sbk_umon_if.regs   umon,
    sbk_engctl_if.regs ctl,
    sbk_pfctl_if.regs  pfctl,
    sbk_evt_if.sink    evt [NUM_EVT_SOURCES],

    output logic irq_err,
    output logic irq_epoch,
    output logic irq_done
);

  localparam int unsigned REG_W = APB_DATA_W;
  localparam int unsigned QUOTA_W = MSHR_W + 1;
  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_EVT_SOURCES + 1);
  localparam logic [REG_W-1:0] WAY_MASK = REG_W'((33'(1) << NUM_WAYS) - 33'(1));
  localparam logic [REG_W-1:0] EPOCH_MIN = REG_W'(65536);
  localparam int unsigned HIGH_ADDR_W = ADDR_W - REG_W;
  localparam int unsigned CTRL_W = REG_CTRL_SCRUB_EN_LSB + REG_CTRL_SCRUB_EN_WIDTH;
  localparam int unsigned IRQ_W = REG_IRQ_STATUS_MAINT_DONE_LSB + REG_IRQ_STATUS_MAINT_DONE_WIDTH;
  localparam int unsigned WEIGHTS_W = REG_WEIGHT_ENGINE_LSB + REG_WEIGHT_ENGINE_WIDTH;
  localparam int unsigned MIN_WAYS_W = WAY_W + 1;
  localparam int unsigned WORD_INDEX_W = REG_ADDR_W - 2;
  localparam int unsigned UMON_SLOT_WORDS = REG_UMON_CNT_STRIDE0 / 4;
  localparam int unsigned UMON_TABLE_W = $clog2(UMON_SLOTS * UMON_SLOT_WORDS);
  localparam int unsigned UMON_TABLE_WORDS = 2 ** UMON_TABLE_W;

  localparam logic [REG_W-1:0] BUILD0 =
      (REG_W'(NUM_WAYS) << REG_BUILD0_NUM_WAYS_LSB) |
      (REG_W'(NUM_BANKS) << REG_BUILD0_NUM_BANKS_LSB) |
      (REG_W'(MSHRS_PER_BANK) << REG_BUILD0_MSHRS_PER_BANK_LSB) |
      (REG_W'(NUM_PARTITIONS) << REG_BUILD0_NUM_PARTITIONS_LSB);
  localparam logic [REG_W-1:0] BUILD1 =
      (REG_W'(UMON_SAMPLED_SETS) << REG_BUILD1_UMON_SAMPLED_SETS_LSB) |
      (REG_W'(UMON_SLOTS) << REG_BUILD1_UMON_SLOTS_LSB) |
      (REG_W'(EB_ENTRIES) << REG_BUILD1_EB_ENTRIES_LSB) |
      (REG_W'(NUM_PORTS) << REG_BUILD1_NUM_PORTS_LSB);
  localparam logic [REG_W-1:0] BUILD2 =
      (REG_W'(SETS_PER_BANK) << REG_BUILD2_SETS_PER_BANK_LSB) |
      (REG_W'(PF_STREAMS) << REG_BUILD2_PF_STREAMS_LSB);

  localparam logic [REG_W-1:0] PART_CFG_RESET =
      (REG_PART_CFG_RESET & ~(REG_W'((1 << REG_PART_CFG_MSHR_QUOTA_WIDTH) - 1)
                              << REG_PART_CFG_MSHR_QUOTA_LSB)) |
      (REG_W'(MSHRS_PER_BANK) << REG_PART_CFG_MSHR_QUOTA_LSB);

  localparam logic [REG_W-1:0] IRQ_ERR_BITS =
      (REG_W'(1) << REG_IRQ_STATUS_ECC_CORR_LSB) |
      (REG_W'(1) << REG_IRQ_STATUS_ECC_UNCORR_LSB) |
      (REG_W'(1) << REG_IRQ_STATUS_DN_ERR_LSB) |
      (REG_W'(1) << REG_IRQ_STATUS_FATAL_LSB) |
      (REG_W'(1) << REG_IRQ_STATUS_PART_ERR_LSB);
  localparam logic [REG_W-1:0] IRQ_EPOCH_BITS = REG_W'(1) << REG_IRQ_STATUS_EPOCH_LSB;
  localparam logic [REG_W-1:0] IRQ_DONE_BITS =
      (REG_W'(1) << REG_IRQ_STATUS_LOCK_DONE_LSB) |
      (REG_W'(1) << REG_IRQ_STATUS_MAINT_DONE_LSB);

  localparam int unsigned WEIGHT_LSB[NUM_PORTS+1] = '{
      REG_WEIGHT_PORT0_LSB,
      REG_WEIGHT_PORT1_LSB,
      REG_WEIGHT_PORT2_LSB,
      REG_WEIGHT_PORT3_LSB,
      REG_WEIGHT_PORT4_LSB,
      REG_WEIGHT_ENGINE_LSB
  };

  function automatic logic at(input logic [REG_ADDR_W-1:0] address,
                              input logic [REG_ADDR_W-1:0] offset);
    return address == offset;
  endfunction

  function automatic logic in_range(input logic [REG_ADDR_W-1:0] address,
                                    input logic [REG_ADDR_W-1:0] offset, input int unsigned count);
    return address >= offset && address < offset + REG_ADDR_W'(4 * count);
  endfunction

  function automatic logic [WORD_INDEX_W-1:0] entry(input logic [REG_ADDR_W-1:0] address,
                                                    input logic [REG_ADDR_W-1:0] offset);
    return WORD_INDEX_W'((address - offset) >> 2);
  endfunction

  // The events of a cycle are added to the low bits alone, and their carry picks the high bits or
  // their increment, which is formed from the register. The events then pass a short adder and a
  // select, not the whole carry chain, before the count register.
  function automatic logic [REG_W-1:0] count_up(input logic [REG_W-1:0] count,
                                                input logic [EVENT_COUNT_W-1:0] events);
    logic [EVENT_COUNT_W:0] low_sum;
    logic [REG_W-EVENT_COUNT_W-1:0] high;
    logic [REG_W-EVENT_COUNT_W-1:0] high_next;
    logic high_full;
    logic [REG_W-1:0] sum;
    low_sum = {1'b0, count[EVENT_COUNT_W-1:0]} + {1'b0, events};
    high = count[REG_W-1:EVENT_COUNT_W];
    high_next = high + 1'b1;
    high_full = &high;
    if (!low_sum[EVENT_COUNT_W]) begin
      sum = {high, low_sum[EVENT_COUNT_W-1:0]};
    end else if (high_full) begin
      sum = '1;
    end else begin
      sum = {high_next, low_sum[EVENT_COUNT_W-1:0]};
    end
    return sum;
  endfunction

  // slot and counter of each word of the UMON_CNT block
  typedef struct packed {
    logic                    hit;
    logic [UMON_SLOT_W-1:0]  slot;
    logic [UMON_INDEX_W-1:0] index;
  } umon_word_t;

  typedef umon_word_t [UMON_TABLE_WORDS-1:0] umon_table_t;

  function automatic umon_table_t umon_words();
    umon_table_t words;
    for (int word = 0; word < int'(UMON_TABLE_WORDS); word++) begin
      words[word] = '0;
      if (word < int'(UMON_SLOTS * UMON_SLOT_WORDS) &&
          word % int'(UMON_SLOT_WORDS) < int'(UMON_COUNTERS)) begin
        words[word].hit   = 1'b1;
        words[word].slot  = UMON_SLOT_W'(word / int'(UMON_SLOT_WORDS));
        words[word].index = UMON_INDEX_W'(word % int'(UMON_SLOT_WORDS));
      end
    end
    return words;
  endfunction

  localparam umon_table_t UMON_WORD = umon_words();

  // status registers read in the access phase
  typedef struct packed {
    logic status;
    logic irq_status;
    logic lock_status;
    logic maint_status;
  } live_select_t;

  // stored fields of the partition settings and the slot bindings
  typedef struct packed {
    logic                                     auto_alloc;
    logic [REG_PART_CFG_MIN_WAYS_WIDTH-1:0]   min_ways;
    logic [REG_PART_CFG_MSHR_QUOTA_WIDTH-1:0] quota;
  } part_cfg_t;

  typedef struct packed {
    logic                                     enable;
    logic [REG_UMON_BIND_PARTITION_WIDTH-1:0] partition;
  } umon_bind_t;

  function automatic part_cfg_t part_cfg_fields(input logic [REG_W-1:0] word);
    part_cfg_t fields;
    fields.auto_alloc = word[REG_PART_CFG_AUTO_LSB];
    fields.min_ways   = word[REG_PART_CFG_MIN_WAYS_LSB+:REG_PART_CFG_MIN_WAYS_WIDTH];
    fields.quota      = word[REG_PART_CFG_MSHR_QUOTA_LSB+:REG_PART_CFG_MSHR_QUOTA_WIDTH];
    return fields;
  endfunction

  function automatic logic [REG_W-1:0] part_cfg_word(input part_cfg_t fields);
    return (REG_W'(fields.auto_alloc) << REG_PART_CFG_AUTO_LSB) |
        (REG_W'(fields.min_ways) << REG_PART_CFG_MIN_WAYS_LSB) |
        (REG_W'(fields.quota) << REG_PART_CFG_MSHR_QUOTA_LSB);
  endfunction

  function automatic umon_bind_t umon_bind_fields(input logic [REG_W-1:0] word);
    umon_bind_t fields;
    fields.enable    = word[REG_UMON_BIND_ENABLE_LSB];
    fields.partition = word[REG_UMON_BIND_PARTITION_LSB+:REG_UMON_BIND_PARTITION_WIDTH];
    return fields;
  endfunction

  function automatic logic [REG_W-1:0] umon_bind_word(input umon_bind_t fields);
    return (REG_W'(fields.enable) << REG_UMON_BIND_ENABLE_LSB) |
        (REG_W'(fields.partition) << REG_UMON_BIND_PARTITION_LSB);
  endfunction

  // apb access
  logic                                          ready_q;
  logic         [     REG_ADDR_W-1:0]            address;
  logic                                          access;
  logic                                          write_access;
  logic                                          read_setup;
  logic         [          REG_W-1:0]            strobe_bits;
  logic         [          REG_W-1:0]            command;
  logic         [          REG_W-1:0]            read_data;
  logic         [          REG_W-1:0]            read_q;
  logic         [          REG_W-1:0]            status_word;
  logic         [          REG_W-1:0]            lock_status_word;
  logic         [          REG_W-1:0]            maint_status_word;
  live_select_t                                  live_select;
  live_select_t                                  live_select_q;
  logic         [          REG_W-1:0]            live_data;

  // register storage, up to the top field of each register
  logic         [         CTRL_W-1:0]            ctrl_q;
  logic         [          IRQ_W-1:0]            irq_status_q;
  logic         [          IRQ_W-1:0]            irq_enable_q;
  logic         [      WEIGHTS_W-1:0]            weight_q;
  logic         [          REG_W-1:0]            epoch_len_q;
  logic         [       NUM_WAYS-1:0]            alloc_pool_q;
  logic         [       NUM_WAYS-1:0]            alloc_pin_q;
  logic         [          REG_W-1:0]            scrub_interval_q;
  logic         [      MAX_PARTS-1:0][REG_W-1:0] part_cfg_q;
  logic         [     UMON_SLOTS-1:0][REG_W-1:0] umon_bind_q;
  logic         [          REG_W-1:0]            lock_start_lo_q;
  logic         [    HIGH_ADDR_W-1:0]            lock_start_hi_q;
  logic         [          REG_W-1:0]            lock_end_lo_q;
  logic         [    HIGH_ADDR_W-1:0]            lock_end_hi_q;
  logic         [          REG_W-1:0]            maint_start_lo_q;
  logic         [    HIGH_ADDR_W-1:0]            maint_start_hi_q;
  logic         [          REG_W-1:0]            maint_end_lo_q;
  logic         [    HIGH_ADDR_W-1:0]            maint_end_hi_q;

  // error log
  sbk_err_evt_t [NUM_EVT_SOURCES-1:0]            err_event;
  logic                                          err_clear;
  logic                                          first_found;
  sbk_err_evt_t                                  first_event;
  logic         [  EVENT_COUNT_W-1:0]            corr_events;
  logic         [  EVENT_COUNT_W-1:0]            uncorr_events;
  logic         [          IRQ_W-1:0]            irq_set;
  logic         [          IRQ_W-1:0]            irq_clear;
  sbk_err_evt_t                                  log_q;
  logic         [          REG_W-1:0]            corr_count_q;
  logic         [          REG_W-1:0]            uncorr_count_q;
  logic         [    LINE_ADDR_W-1:0]            log_line;

  // counters and monitor reads
  logic         [      MAX_PARTS-1:0][REG_W-1:0] occupancy;
  logic         [      MAX_PARTS-1:0][REG_W-1:0] hits;
  logic         [      MAX_PARTS-1:0][REG_W-1:0] misses;
  logic         [      MAX_PARTS-1:0][REG_W-1:0] writebacks;
  logic                                          count_clear;
  logic                                          umon_block;
  umon_word_t                                    umon_word;
  logic                                          umon_hit;
  logic         [          REG_W-1:0]            pf_read_data;

  // protection and the byte offset within a register are ignored
  logic                                          unused_apb;
  assign unused_apb = ^{apb.pprot, apb.paddr[1:0]};

  assign address = {apb.paddr[REG_ADDR_W-1:2], 2'b00};
  assign access = apb.psel && apb.penable && ready_q;
  assign write_access = access && apb.pwrite;

  for (genvar lane = 0; lane < 4; lane++) begin : g_strobe
    assign strobe_bits[lane*8+:8] = {8{apb.pstrb[lane]}};
  end

  // command registers take clear strobe bytes as 0
  assign command = apb.pwdata & strobe_bits;

  function automatic logic [REG_W-1:0] written(input logic [REG_W-1:0] old_value,
                                               input logic [REG_W-1:0] new_value,
                                               input logic [REG_W-1:0] strobe);
    return (old_value & ~strobe) | (new_value & strobe);
  endfunction

  // no wait states once out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb.pready  = ready_q && rst_n;
  assign apb.pslverr = 1'b0;

  // Read data is taken from paddr in every cycle of a read before the completing one, and is
  // cleared in every other cycle, so no APB input reaches prdata.
  // The status levels are narrow and are read in the access phase itself through a select taken
  // at the same time, so STATUS.INIT_DONE never lags the ports.
  assign read_setup  = apb.psel && !apb.pwrite && !access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q        <= '0;
      live_select_q <= '0;
    end else begin
      read_q        <= read_setup ? read_data : '0;
      live_select_q <= read_setup ? live_select : '0;
    end
  end

  assign live_select.status = at(address, REG_STATUS_OFFSET);
  assign live_select.irq_status = at(address, REG_IRQ_STATUS_OFFSET);
  assign live_select.lock_status = at(address, REG_LOCK_STATUS_OFFSET);
  assign live_select.maint_status = at(address, REG_MAINT_STATUS_OFFSET);

  assign status_word = (REG_W'(init_done) << REG_STATUS_INIT_DONE_LSB) |
      (REG_W'(ctl.lock_busy) << REG_STATUS_LOCK_BUSY_LSB) |
      (REG_W'(ctl.maint_busy) << REG_STATUS_MAINT_BUSY_LSB) |
      (REG_W'(umon.alloc_busy) << REG_STATUS_ALLOC_BUSY_LSB) |
      (REG_W'(umon.alloc_err) << REG_STATUS_ALLOC_ERR_LSB) |
      (REG_W'(ctl.scrub_busy) << REG_STATUS_SCRUB_BUSY_LSB);
  assign lock_status_word = (REG_W'(ctl.lock_busy) << REG_LOCK_STATUS_BUSY_LSB) |
      (REG_W'(ctl.lock_done) << REG_LOCK_STATUS_DONE_LSB);
  assign maint_status_word = (REG_W'(ctl.maint_busy) << REG_MAINT_STATUS_BUSY_LSB) |
      (REG_W'(ctl.maint_done) << REG_MAINT_STATUS_DONE_LSB);

  assign live_data = ({REG_W{live_select_q.status}} & status_word) |
      ({REG_W{live_select_q.irq_status}} & REG_W'(irq_status_q)) |
      ({REG_W{live_select_q.lock_status}} & lock_status_word) |
      ({REG_W{live_select_q.maint_status}} & maint_status_word);

  assign apb.prdata = read_q | live_data;

  // plain read-write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q           <= CTRL_W'(REG_CTRL_RESET);
      irq_enable_q     <= IRQ_W'(REG_IRQ_ENABLE_RESET);
      weight_q         <= WEIGHTS_W'(REG_WEIGHT_RESET);
      epoch_len_q      <= REG_EPOCH_LEN_RESET;
      alloc_pool_q     <= NUM_WAYS'(REG_ALLOC_POOL_RESET);
      alloc_pin_q      <= NUM_WAYS'(REG_ALLOC_PIN_RESET);
      scrub_interval_q <= REG_SCRUB_INTERVAL_RESET;
      lock_start_lo_q  <= REG_LOCK_START_LO_RESET;
      lock_start_hi_q  <= HIGH_ADDR_W'(REG_LOCK_START_HI_RESET);
      lock_end_lo_q    <= REG_LOCK_END_LO_RESET;
      lock_end_hi_q    <= HIGH_ADDR_W'(REG_LOCK_END_HI_RESET);
      maint_start_lo_q <= REG_MAINT_START_LO_RESET;
      maint_start_hi_q <= HIGH_ADDR_W'(REG_MAINT_START_HI_RESET);
      maint_end_lo_q   <= REG_MAINT_END_LO_RESET;
      maint_end_hi_q   <= HIGH_ADDR_W'(REG_MAINT_END_HI_RESET);
    end else if (write_access) begin
      if (at(address, REG_CTRL_OFFSET)) begin
        ctrl_q <= CTRL_W'(written(REG_W'(ctrl_q), apb.pwdata, strobe_bits) & REG_CTRL_USED);
      end
      if (at(address, REG_IRQ_ENABLE_OFFSET)) begin
        irq_enable_q <=
            IRQ_W'(written(REG_W'(irq_enable_q), apb.pwdata, strobe_bits) & REG_IRQ_ENABLE_USED);
      end
      if (at(address, REG_WEIGHT_OFFSET)) begin
        weight_q <=
            WEIGHTS_W'(written(REG_W'(weight_q), apb.pwdata, strobe_bits) & REG_WEIGHT_USED);
      end
      if (at(address, REG_EPOCH_LEN_OFFSET)) begin
        epoch_len_q <= written(epoch_len_q, apb.pwdata, strobe_bits) & REG_EPOCH_LEN_USED;
      end
      if (at(address, REG_ALLOC_POOL_OFFSET)) begin
        alloc_pool_q <=
            NUM_WAYS'(written(REG_W'(alloc_pool_q), apb.pwdata, strobe_bits) & REG_ALLOC_POOL_USED);
      end
      if (at(address, REG_ALLOC_PIN_OFFSET)) begin
        alloc_pin_q <=
            NUM_WAYS'(written(REG_W'(alloc_pin_q), apb.pwdata, strobe_bits) & REG_ALLOC_PIN_USED);
      end
      if (at(address, REG_SCRUB_INTERVAL_OFFSET)) begin
        scrub_interval_q <= written(scrub_interval_q, apb.pwdata, strobe_bits) &
            REG_SCRUB_INTERVAL_USED;
      end
      if (at(address, REG_LOCK_START_LO_OFFSET)) begin
        lock_start_lo_q <= written(lock_start_lo_q, apb.pwdata, strobe_bits) &
            REG_LOCK_START_LO_USED;
      end
      if (at(address, REG_LOCK_START_HI_OFFSET)) begin
        lock_start_hi_q <= HIGH_ADDR_W
            '(written(REG_W'(lock_start_hi_q), apb.pwdata, strobe_bits) & REG_LOCK_START_HI_USED);
      end
      if (at(address, REG_LOCK_END_LO_OFFSET)) begin
        lock_end_lo_q <= written(lock_end_lo_q, apb.pwdata, strobe_bits) & REG_LOCK_END_LO_USED;
      end
      if (at(address, REG_LOCK_END_HI_OFFSET)) begin
        lock_end_hi_q <= HIGH_ADDR_W
            '(written(REG_W'(lock_end_hi_q), apb.pwdata, strobe_bits) & REG_LOCK_END_HI_USED);
      end
      if (at(address, REG_MAINT_START_LO_OFFSET)) begin
        maint_start_lo_q <= written(maint_start_lo_q, apb.pwdata, strobe_bits) &
            REG_MAINT_START_LO_USED;
      end
      if (at(address, REG_MAINT_START_HI_OFFSET)) begin
        maint_start_hi_q <= HIGH_ADDR_W
            '(written(REG_W'(maint_start_hi_q), apb.pwdata, strobe_bits) & REG_MAINT_START_HI_USED);
      end
      if (at(address, REG_MAINT_END_LO_OFFSET)) begin
        maint_end_lo_q <= written(maint_end_lo_q, apb.pwdata, strobe_bits) & REG_MAINT_END_LO_USED;
      end
      if (at(address, REG_MAINT_END_HI_OFFSET)) begin
        maint_end_hi_q <= HIGH_ADDR_W
            '(written(REG_W'(maint_end_hi_q), apb.pwdata, strobe_bits) & REG_MAINT_END_HI_USED);
      end
    end
  end

  // partition configuration
  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part_cfg
    if (part < NUM_PARTITIONS) begin : g_built
      part_cfg_t               value_q;
      logic      [QUOTA_W-1:0] quota;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          value_q <= part_cfg_fields(PART_CFG_RESET);
        end else if (write_access && at(
                address, REG_PART_CFG_OFFSET + REG_ADDR_W'(REG_PART_CFG_STRIDE * part)
            )) begin
          value_q <= part_cfg_fields(written(part_cfg_q[part], apb.pwdata, strobe_bits));
        end
      end

      // 0 acts as 1 and the quota never exceeds the entries built
      assign quota = QUOTA_W'(value_q.quota);
      assign cfg.quota[part] = (quota == '0) ? QUOTA_W'(1) :
          (quota > QUOTA_W'(MSHRS_PER_BANK)) ? QUOTA_W'(MSHRS_PER_BANK) : quota;
      assign part_cfg_q[part] = part_cfg_word(value_q);
    end else begin : g_absent
      assign cfg.quota[part]  = QUOTA_W'(MSHRS_PER_BANK);
      assign part_cfg_q[part] = '0;
    end
  end

  // monitor slot bindings
  for (genvar slot = 0; slot < UMON_SLOTS; slot++) begin : g_umon_bind
    umon_bind_t value_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_q <= umon_bind_fields(REG_UMON_BIND_RESET);
      end else if (write_access && at(
              address, REG_UMON_BIND_OFFSET + REG_ADDR_W'(REG_UMON_BIND_STRIDE * slot)
          )) begin
        value_q <= umon_bind_fields(written(umon_bind_q[slot], apb.pwdata, strobe_bits));
      end
    end

    assign umon_bind_q[slot] = umon_bind_word(value_q);
  end

  // port and engine weights, 0 acts as 1
  for (genvar source = 0; source <= NUM_PORTS; source++) begin : g_weight
    logic [WEIGHT_W-1:0] weight;

    assign weight = weight_q[WEIGHT_LSB[source]+:WEIGHT_W];
    assign cfg.weight[source] = (weight == '0) ? WEIGHT_W'(1) : weight;
  end

  // monitor and allocation settings
  for (genvar slot = 0; slot < UMON_SLOTS; slot++) begin : g_umon_out
    assign umon.bind_enable[slot] = umon_bind_q[slot][REG_UMON_BIND_ENABLE_LSB];
    assign umon.bind_part[slot] = umon_bind_q[slot][REG_UMON_BIND_PARTITION_LSB+:PART_W];
    assign umon.bind_write[slot] = write_access && at(
        address, REG_UMON_BIND_OFFSET + REG_ADDR_W'(REG_UMON_BIND_STRIDE * slot)
    );
  end

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_alloc_out
    assign umon.min_ways[part]  = part_cfg_q[part][REG_PART_CFG_MIN_WAYS_LSB+:MIN_WAYS_W];
    assign umon.part_auto[part] = part_cfg_q[part][REG_PART_CFG_AUTO_LSB];
  end

  // the effective values of the epoch length and the scrub interval
  assign umon.epoch_len = (epoch_len_q < EPOCH_MIN) ? EPOCH_MIN : epoch_len_q;
  assign umon.auto_alloc = ctrl_q[REG_CTRL_AUTO_ALLOC_EN_LSB];
  assign umon.pool = MAX_WAYS'(alloc_pool_q);
  assign umon.pin = MAX_WAYS'(alloc_pin_q);

  assign ctl.scrub_enable = ctrl_q[REG_CTRL_SCRUB_EN_LSB];
  assign ctl.scrub_interval = (scrub_interval_q == '0) ? REG_W'(1) : scrub_interval_q;

  // engine commands
  assign ctl.lock_cmd_valid = write_access && at(
      address, REG_LOCK_CMD_OFFSET
  ) && command[REG_LOCK_CMD_CMD_LSB+:REG_LOCK_CMD_CMD_WIDTH] != '0;
  assign ctl.lock_cmd = command[REG_LOCK_CMD_CMD_LSB+:REG_LOCK_CMD_CMD_WIDTH];
  assign ctl.lock_part = command[REG_LOCK_CMD_PARTITION_LSB+:PART_W];
  assign ctl.lock_start = {lock_start_hi_q[HIGH_ADDR_W-1:0], lock_start_lo_q};
  assign ctl.lock_end = {lock_end_hi_q[HIGH_ADDR_W-1:0], lock_end_lo_q};

  assign ctl.maint_cmd_valid = write_access && at(address, REG_MAINT_CMD_OFFSET);
  assign ctl.maint_op = command[REG_MAINT_CMD_OP_LSB+:REG_MAINT_CMD_OP_WIDTH];
  assign ctl.maint_scope = command[REG_MAINT_CMD_SCOPE_LSB+:REG_MAINT_CMD_SCOPE_WIDTH];
  assign ctl.maint_part = command[REG_MAINT_CMD_PARTITION_LSB+:PART_W];
  assign ctl.maint_bank = command[REG_MAINT_CMD_BANK_LSB+:BANK_W];
  assign ctl.maint_set = command[REG_MAINT_CMD_SET_LSB+:SET_W];
  assign ctl.maint_way = command[REG_MAINT_CMD_WAY_LSB+:WAY_W];
  assign ctl.maint_start = {maint_start_hi_q[HIGH_ADDR_W-1:0], maint_start_lo_q};
  assign ctl.maint_end = {maint_end_hi_q[HIGH_ADDR_W-1:0], maint_end_lo_q};

  // mask table access
  assign mask.shadow_write = write_access && in_range(
      address, REG_MASK_SHADOW_OFFSET, NUM_PARTITIONS
  );
  assign mask.shadow_part = PART_W'(entry(address, REG_MASK_SHADOW_OFFSET));
  assign mask.shadow_data = MAX_WAYS'(written(
      REG_W'(mask.shadow[mask.shadow_part]), apb.pwdata, strobe_bits
  ) & REG_MASK_SHADOW_USED & WAY_MASK);
  assign mask.commit = write_access && at(
      address, REG_COMMIT_OFFSET
  ) && command[REG_COMMIT_COMMIT_LSB];

  // per-partition counters from the bank events
  sbk_perf_evt_t [NUM_BANKS-1:0] perf_event;

  assign count_clear = write_access && at(
      address, REG_CNT_CLEAR_OFFSET
  ) && command[REG_CNT_CLEAR_CLEAR_LSB];

  sbk_perf #(
      .NUM_BANKS     (NUM_BANKS),
      .SETS_PER_BANK (SETS_PER_BANK),
      .NUM_WAYS      (NUM_WAYS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_perf (
      .clk       (clk),
      .rst_n     (rst_n),
      .perf      (perf_event),
      .clear     (count_clear),
      .occupancy (occupancy),
      .hits      (hits),
      .misses    (misses),
      .writebacks(writebacks)
  );

  // prefetcher settings, levels and counters
  sbk_regs_pf #(
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_pf (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_access(write_access),
      .address     (address),
      .write_data  (apb.pwdata),
      .strobe_bits (strobe_bits),
      .count_clear (count_clear),
      .pfctl       (pfctl),
      .pf_reserve  (cfg.pf_reserve),
      .pf_mshr_max (cfg.pf_mshr_max),
      .read_data   (pf_read_data)
  );

  // error events of this cycle, lowest source first
  for (genvar source = 0; source < NUM_EVT_SOURCES; source++) begin : g_event
    assign err_event[source] = evt[source].err;
    if (source < NUM_BANKS) begin : g_bank
      assign perf_event[source] = evt[source].perf;
    end else begin : g_other
      // only the banks count
      logic unused_perf;
      assign unused_perf = ^evt[source].perf;
    end
  end

  always_comb begin
    first_found   = 1'b0;
    first_event   = '0;
    corr_events   = '0;
    uncorr_events = '0;
    irq_set       = '0;
    for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
      if (err_event[source].valid && err_event[source].etype != ERR_NONE) begin
        if (!first_found) begin
          first_found = 1'b1;
          first_event = err_event[source];
        end
        case (err_event[source].etype)
          ERR_DATA_CORR, ERR_TAG_CORR: begin
            corr_events = corr_events + 1'b1;
            irq_set[REG_IRQ_STATUS_ECC_CORR_LSB] = 1'b1;
          end
          ERR_DATA_UNCORR, ERR_TAG_UNCORR: begin
            uncorr_events = uncorr_events + 1'b1;
            irq_set[REG_IRQ_STATUS_ECC_UNCORR_LSB] = 1'b1;
          end
          ERR_DN_WRITEBACK, ERR_DN_FILL: begin
            uncorr_events = uncorr_events + 1'b1;
            irq_set[REG_IRQ_STATUS_DN_ERR_LSB] = 1'b1;
          end
          ERR_POISON_FULL: begin
            uncorr_events = uncorr_events + 1'b1;
            irq_set[REG_IRQ_STATUS_FATAL_LSB] = 1'b1;
          end
          ERR_PARTITION: begin
            irq_set[REG_IRQ_STATUS_PART_ERR_LSB] = 1'b1;
          end
          default: begin
          end
        endcase
      end
    end
    irq_set[REG_IRQ_STATUS_EPOCH_LSB]      = umon.epoch_irq;
    irq_set[REG_IRQ_STATUS_LOCK_DONE_LSB]  = ctl.lock_done_event;
    irq_set[REG_IRQ_STATUS_MAINT_DONE_LSB] = ctl.maint_done_event;
  end

  assign err_clear = write_access && at(
      address, REG_ERR_CLEAR_OFFSET
  ) && command[REG_ERR_CLEAR_CLEAR_LSB];

  // a clear is applied before the events of its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_q          <= '0;
      corr_count_q   <= '0;
      uncorr_count_q <= '0;
    end else begin
      if (first_found && (err_clear || !log_q.valid)) begin
        log_q <= first_event;
      end else if (err_clear) begin
        log_q <= '0;
      end
      // the clear only picks the result, so the APB inputs stay off the adders
      corr_count_q <= err_clear ? REG_W'(corr_events) : count_up(corr_count_q, corr_events);
      uncorr_count_q <= err_clear ? REG_W'(uncorr_events) : count_up(uncorr_count_q, uncorr_events);
    end
  end

  assign log_line = log_q.line;

  // interrupt status, an event wins over a clear in the same cycle
  assign irq_clear = (write_access && at(
      address, REG_IRQ_STATUS_OFFSET
  )) ? IRQ_W'(command & REG_IRQ_STATUS_USED) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= IRQ_W'(REG_IRQ_STATUS_RESET);
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | (irq_set & IRQ_W'(REG_IRQ_STATUS_USED));
    end
  end

  assign irq_err   = |(irq_status_q & irq_enable_q & IRQ_W'(IRQ_ERR_BITS)) && rst_n;
  assign irq_epoch = |(irq_status_q & irq_enable_q & IRQ_W'(IRQ_EPOCH_BITS)) && rst_n;
  assign irq_done  = |(irq_status_q & irq_enable_q & IRQ_W'(IRQ_DONE_BITS)) && rst_n;

  // UMON_CNT slot and counter
  // The slot and counter come from a table of the block's words, indexed by the low word bits,
  // because the slot stride of 18 words would otherwise put range compares and a subtract between
  // paddr and the counter block.
  if (REG_UMON_CNT_OFFSET[UMON_TABLE_W+1:0] != '0) begin : g_umon_align_check
    $error("sbk_regs: UMON_CNT must be aligned to its table");
  end

  assign umon_block = address[REG_ADDR_W-1:UMON_TABLE_W+2] ==
      REG_UMON_CNT_OFFSET[REG_ADDR_W-1:UMON_TABLE_W+2];
  assign umon_word = UMON_WORD[address[UMON_TABLE_W+1:2]];
  assign umon_hit = umon_block && umon_word.hit;

  // The slot and counter go out straight from the table, because the counter block selects in
  // the same cycle and the block compare would only delay it. The data is used on a hit alone.
  assign umon.read_slot = umon_word.slot;
  assign umon.read_index = umon_word.index;

  // registered read data of the address in paddr; the decodes are exclusive, so the terms are ORed
  always_comb begin
    read_data = '0;
    if (at(address, REG_ID_OFFSET)) read_data |= REG_ID_RESET;
    if (at(address, REG_BUILD0_OFFSET)) read_data |= BUILD0;
    if (at(address, REG_BUILD1_OFFSET)) read_data |= BUILD1;
    if (at(address, REG_BUILD2_OFFSET)) read_data |= BUILD2;
    if (at(address, REG_CTRL_OFFSET)) read_data |= REG_W'(ctrl_q);
    if (at(address, REG_IRQ_ENABLE_OFFSET)) read_data |= REG_W'(irq_enable_q);
    if (at(address, REG_WEIGHT_OFFSET)) read_data |= REG_W'(weight_q);
    if (at(address, REG_ERR_INFO_OFFSET)) begin
      read_data |= (REG_W'(log_q.valid) << REG_ERR_INFO_VALID_LSB) |
          (REG_W'(log_q.etype) << REG_ERR_INFO_TYPE_LSB) |
          (REG_W'(log_q.bank) << REG_ERR_INFO_BANK_LSB) |
          (REG_W'(log_q.set) << REG_ERR_INFO_SET_LSB) |
          (REG_W'(log_q.way) << REG_ERR_INFO_WAY_LSB);
    end
    if (at(address, REG_ERR_ADDR_LO_OFFSET)) read_data |= REG_W'({log_line, {OFFSET_W{1'b0}}});
    if (at(address, REG_ERR_ADDR_HI_OFFSET)) begin
      read_data |= REG_W'(log_line[LINE_ADDR_W-1:REG_W-OFFSET_W]);
    end
    if (at(address, REG_ERR_CORR_CNT_OFFSET)) read_data |= corr_count_q;
    if (at(address, REG_ERR_UNCORR_CNT_OFFSET)) read_data |= uncorr_count_q;
    if (at(address, REG_EPOCH_LEN_OFFSET)) read_data |= epoch_len_q;
    if (at(address, REG_ALLOC_POOL_OFFSET)) read_data |= REG_W'(alloc_pool_q);
    if (at(address, REG_ALLOC_PIN_OFFSET)) read_data |= REG_W'(alloc_pin_q);
    if (at(address, REG_SCRUB_INTERVAL_OFFSET)) read_data |= scrub_interval_q;
    if (in_range(address, REG_MASK_SHADOW_OFFSET, REG_MASK_SHADOW_COUNT)) begin
      read_data |= REG_W'(mask.shadow[PART_W'(entry(address, REG_MASK_SHADOW_OFFSET))]);
    end
    if (in_range(address, REG_MASK_ACTIVE_OFFSET, REG_MASK_ACTIVE_COUNT)) begin
      read_data |= REG_W'(mask.active[PART_W'(entry(address, REG_MASK_ACTIVE_OFFSET))]);
    end
    if (in_range(address, REG_PART_CFG_OFFSET, REG_PART_CFG_COUNT)) begin
      read_data |= part_cfg_q[PART_W'(entry(address, REG_PART_CFG_OFFSET))];
    end
    if (in_range(address, REG_UMON_BIND_OFFSET, REG_UMON_BIND_COUNT)) begin
      read_data |= umon_bind_q[UMON_SLOT_W'(entry(address, REG_UMON_BIND_OFFSET))];
    end
    if (at(address, REG_LOCK_START_LO_OFFSET)) read_data |= lock_start_lo_q;
    if (at(address, REG_LOCK_START_HI_OFFSET)) read_data |= REG_W'(lock_start_hi_q);
    if (at(address, REG_LOCK_END_LO_OFFSET)) read_data |= lock_end_lo_q;
    if (at(address, REG_LOCK_END_HI_OFFSET)) read_data |= REG_W'(lock_end_hi_q);
    if (at(address, REG_LOCK_FAIL_CNT_OFFSET)) read_data |= ctl.lock_fail_count;
    if (at(address, REG_MAINT_START_LO_OFFSET)) read_data |= maint_start_lo_q;
    if (at(address, REG_MAINT_START_HI_OFFSET)) read_data |= REG_W'(maint_start_hi_q);
    if (at(address, REG_MAINT_END_LO_OFFSET)) read_data |= maint_end_lo_q;
    if (at(address, REG_MAINT_END_HI_OFFSET)) read_data |= REG_W'(maint_end_hi_q);
    if (in_range(address, REG_OCC_OFFSET, REG_OCC_COUNT)) begin
      read_data |= occupancy[PART_W'(entry(address, REG_OCC_OFFSET))];
    end
    if (in_range(address, REG_HIT_OFFSET, REG_HIT_COUNT)) begin
      read_data |= hits[PART_W'(entry(address, REG_HIT_OFFSET))];
    end
    if (in_range(address, REG_MISS_OFFSET, REG_MISS_COUNT)) begin
      read_data |= misses[PART_W'(entry(address, REG_MISS_OFFSET))];
    end
    if (in_range(address, REG_WB_OFFSET, REG_WB_COUNT)) begin
      read_data |= writebacks[PART_W'(entry(address, REG_WB_OFFSET))];
    end
    if (umon_hit) read_data |= REG_W'(umon.read_data);
    read_data |= pf_read_data;
  end

endmodule
