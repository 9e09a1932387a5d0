module sbk_regs_pf
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
#(
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // write access phase and the address of the access in progress
    input logic                  write_access,
    input logic [REG_ADDR_W-1:0] address,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] strobe_bits,
    input logic                  count_clear,

    sbk_pfctl_if.regs pfctl,

    // miss entry limits of the banks
    output logic [     MSHR_W:0]           pf_reserve,
    output logic [MAX_PARTS-1:0][MSHR_W:0] pf_mshr_max,

    // read data of the address, zero outside these registers
    output logic [APB_DATA_W-1:0] read_data
);

  localparam int unsigned REG_W = APB_DATA_W;
  localparam int unsigned WORD_INDEX_W = REG_ADDR_W - 2;
  localparam int unsigned LEVEL_FIELD_W = REG_PF_LEVEL_P1_LSB - REG_PF_LEVEL_P0_LSB;
  localparam int unsigned LEVELS_PER_WORD = REG_W / LEVEL_FIELD_W;
  localparam int unsigned LEVEL_INDEX_W = $clog2(REG_PF_LEVEL_COUNT);

  // PF_USEFUL follows PF_ISSUED, so one word index names both counters of a partition
  if (REG_PF_USEFUL_OFFSET != REG_PF_ISSUED_OFFSET + REG_ADDR_W'(4 * REG_PF_ISSUED_COUNT) ||
      REG_PF_ISSUED_COUNT != MAX_PARTS || REG_PF_USEFUL_COUNT != MAX_PARTS) begin : g_counter_check
    $error("sbk_regs_pf: PF_USEFUL must follow PF_ISSUED, one word per partition");
  end
  if (REG_PF_LEVEL_COUNT * LEVELS_PER_WORD != MAX_PARTS) begin : g_level_check
    $error("sbk_regs_pf: PF_LEVEL must hold a field per partition");
  end

  typedef struct packed {
    logic [REG_PF_CTRL_LOW_WIDTH-1:0]     low;
    logic [REG_PF_CTRL_HIGH_WIDTH-1:0]    high;
    logic [REG_PF_CTRL_RESERVE_WIDTH-1:0] reserve;
    logic                                 enable;
  } pf_ctrl_t;

  typedef struct packed {
    logic [REG_PF_CFG_MSHR_MAX_WIDTH-1:0]  mshr_max;
    logic [REG_PF_CFG_MAX_LEVEL_WIDTH-1:0] max_level;
    logic [REG_PF_CFG_MIN_LEVEL_WIDTH-1:0] min_level;
  } pf_cfg_t;

  function automatic logic [REG_W-1:0] written(input logic [REG_W-1:0] old_value,
                                               input logic [REG_W-1:0] new_value,
                                               input logic [REG_W-1:0] strobe);
    return (old_value & ~strobe) | (new_value & strobe);
  endfunction

  function automatic logic in_range(input logic [REG_ADDR_W-1:0] word_address,
                                    input logic [REG_ADDR_W-1:0] offset, input int unsigned count);
    return word_address >= offset && word_address < offset + REG_ADDR_W'(4 * count);
  endfunction

  function automatic logic [WORD_INDEX_W-1:0] entry(input logic [REG_ADDR_W-1:0] word_address,
                                                    input logic [REG_ADDR_W-1:0] offset);
    return WORD_INDEX_W'((word_address - offset) >> 2);
  endfunction

  function automatic pf_ctrl_t ctrl_fields(input logic [REG_W-1:0] word);
    pf_ctrl_t fields;
    fields.enable  = word[REG_PF_CTRL_ENABLE_LSB];
    fields.reserve = word[REG_PF_CTRL_RESERVE_LSB+:REG_PF_CTRL_RESERVE_WIDTH];
    fields.high    = word[REG_PF_CTRL_HIGH_LSB+:REG_PF_CTRL_HIGH_WIDTH];
    fields.low     = word[REG_PF_CTRL_LOW_LSB+:REG_PF_CTRL_LOW_WIDTH];
    return fields;
  endfunction

  function automatic logic [REG_W-1:0] ctrl_word(input pf_ctrl_t fields);
    return (REG_W'(fields.enable) << REG_PF_CTRL_ENABLE_LSB) |
        (REG_W'(fields.reserve) << REG_PF_CTRL_RESERVE_LSB) |
        (REG_W'(fields.high) << REG_PF_CTRL_HIGH_LSB) |
        (REG_W'(fields.low) << REG_PF_CTRL_LOW_LSB);
  endfunction

  function automatic pf_cfg_t cfg_fields(input logic [REG_W-1:0] word);
    pf_cfg_t fields;
    fields.min_level = word[REG_PF_CFG_MIN_LEVEL_LSB+:REG_PF_CFG_MIN_LEVEL_WIDTH];
    fields.max_level = word[REG_PF_CFG_MAX_LEVEL_LSB+:REG_PF_CFG_MAX_LEVEL_WIDTH];
    fields.mshr_max  = word[REG_PF_CFG_MSHR_MAX_LSB+:REG_PF_CFG_MSHR_MAX_WIDTH];
    return fields;
  endfunction

  function automatic logic [REG_W-1:0] cfg_word(input pf_cfg_t fields);
    return (REG_W'(fields.min_level) << REG_PF_CFG_MIN_LEVEL_LSB) |
        (REG_W'(fields.max_level) << REG_PF_CFG_MAX_LEVEL_LSB) |
        (REG_W'(fields.mshr_max) << REG_PF_CFG_MSHR_MAX_LSB);
  endfunction

  // PF_CTRL
  pf_ctrl_t                            ctrl_q;
  logic     [MAX_PARTS-1:0][REG_W-1:0] cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= ctrl_fields(REG_PF_CTRL_RESET);
    end else if (write_access && address == REG_PF_CTRL_OFFSET) begin
      ctrl_q <= ctrl_fields(written(ctrl_word(ctrl_q), write_data, strobe_bits));
    end
  end

  assign pfctl.enable = ctrl_q.enable;
  assign pfctl.high = PF_THRESHOLD_W'(ctrl_q.high);
  assign pfctl.low = PF_THRESHOLD_W'(ctrl_q.low);
  assign pf_reserve = (MSHR_W + 1)'(ctrl_q.reserve);
  assign pfctl.cnt_clear = count_clear;

  // PF_CFG, and each level held in its range for PF_LEVEL
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level_shown;

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_cfg
    if (part < NUM_PARTITIONS) begin : g_built
      pf_cfg_t value_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          value_q <= cfg_fields(REG_PF_CFG_RESET);
        end else if (write_access &&
                     address == REG_PF_CFG_OFFSET + REG_ADDR_W'(REG_PF_CFG_STRIDE * part)) begin
          value_q <= cfg_fields(written(cfg_q[part], write_data, strobe_bits));
        end
      end

      assign pfctl.min_level[part] = PF_LEVEL_W'(value_q.min_level);
      assign pfctl.max_level[part] = PF_LEVEL_W'(value_q.max_level);
      assign pf_mshr_max[part] = (MSHR_W + 1)'(value_q.mshr_max);
      assign cfg_q[part] = cfg_word(value_q);

      // The prefetcher's level register takes a new range one cycle after PF_CFG does, so the
      // level is clamped here as well, and a read right after the write already sees the range.
      assign level_shown[part] = pf_in_range(pfctl.level[part], pfctl.min_level[part],
                                             pfctl.max_level[part]);
    end else begin : g_absent
      assign pfctl.min_level[part] = '0;
      assign pfctl.max_level[part] = '0;
      assign pf_mshr_max[part] = '0;
      assign cfg_q[part] = '0;
      assign level_shown[part] = '0;
    end
  end

  // PF_LEVEL, one field per partition
  logic [REG_PF_LEVEL_COUNT-1:0][REG_W-1:0] level_word;

  for (genvar word = 0; word < REG_PF_LEVEL_COUNT; word++) begin : g_level_word
    for (genvar field = 0; field < LEVELS_PER_WORD; field++) begin : g_field
      localparam int unsigned PART = word * LEVELS_PER_WORD + field;

      if (PART < NUM_PARTITIONS) begin : g_built
        assign level_word[word][field*LEVEL_FIELD_W+:LEVEL_FIELD_W] =
            LEVEL_FIELD_W'(level_shown[PART]);
      end else begin : g_absent
        assign level_word[word][field*LEVEL_FIELD_W+:LEVEL_FIELD_W] = '0;
      end
    end
  end

  // The levels of absent partitions are not read.
  logic unused_level;

  always_comb begin
    unused_level = 1'b0;
    for (int part = NUM_PARTITIONS; part < MAX_PARTS; part++) unused_level ^= ^pfctl.level[part];
  end

  // PF_ISSUED and PF_USEFUL are read from the prefetcher in the same cycle, {useful, partition}
  logic counter_block;
  logic counter_built;

  assign pfctl.read_index = (PART_W + 1)'(entry(address, REG_PF_ISSUED_OFFSET));
  assign counter_block = in_range(
      address, REG_PF_ISSUED_OFFSET, REG_PF_ISSUED_COUNT + REG_PF_USEFUL_COUNT
  );
  assign counter_built = {1'b0, pfctl.read_index[PART_W-1:0]} < (PART_W + 1)'(NUM_PARTITIONS);

  // read data; the decodes are exclusive, so the terms are ORed
  always_comb begin
    read_data = '0;
    if (address == REG_PF_CTRL_OFFSET) read_data |= ctrl_word(ctrl_q);
    if (in_range(address, REG_PF_LEVEL_OFFSET, REG_PF_LEVEL_COUNT)) begin
      read_data |= level_word[LEVEL_INDEX_W'(entry(address, REG_PF_LEVEL_OFFSET))];
    end
    if (in_range(address, REG_PF_CFG_OFFSET, REG_PF_CFG_COUNT)) begin
      read_data |= cfg_q[PART_W'(entry(address, REG_PF_CFG_OFFSET))];
    end
    if (counter_block && counter_built) read_data |= pfctl.read_data;
  end

endmodule
