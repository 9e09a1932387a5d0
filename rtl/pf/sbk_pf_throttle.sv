module sbk_pf_throttle
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // triggers of this cycle's training
    input logic [NUM_PORTS-1:0]             trigger,
    input logic [NUM_PORTS-1:0][PART_W-1:0] trigger_part,

    // registered bank events, epoch end and CNT_CLEAR
    input logic [NUM_BANKS-1:0]             issued,
    input logic [NUM_BANKS-1:0]             useful,
    input logic [NUM_BANKS-1:0][PART_W-1:0] event_part,
    input logic                             epoch_end,
    input logic                             cnt_clear,

    input  logic [PF_THRESHOLD_W-1:0]                 high,
    input  logic [PF_THRESHOLD_W-1:0]                 low,
    input  logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] min_level,
    input  logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] max_level,
    output logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] level,
    input  logic [          PART_W:0]                 read_index,
    output logic [    APB_DATA_W-1:0]                 read_data
);

  localparam int unsigned ADD_W = 3;
  localparam int unsigned SOFT_W = APB_DATA_W;
  localparam int unsigned PRODUCT_W = PF_EPOCH_CNT_W + 4;
  localparam logic [PF_THRESHOLD_W-1:0] WHOLE = PF_THRESHOLD_W'(16);
  localparam logic [PF_EPOCH_CNT_W-1:0] ENOUGH = PF_EPOCH_CNT_W'(PF_EPOCH_MIN);

  // The amount enters the low bits, and the high bits take only a carry. Their increment and
  // all-ones test come from the register, so only the low add follows the late events.
  function automatic logic [PF_EPOCH_CNT_W-1:0] saturating_add(
      input logic [PF_EPOCH_CNT_W-1:0] value, input logic [ADD_W-1:0] amount);
    logic [ADD_W:0] low_sum;
    logic [PF_EPOCH_CNT_W-ADD_W-1:0] upper;
    low_sum = {1'b0, value[ADD_W-1:0]} + {1'b0, amount};
    upper   = value[PF_EPOCH_CNT_W-1:ADD_W];
    if (!low_sum[ADD_W]) begin
      return {upper, low_sum[ADD_W-1:0]};
    end else if (&upper) begin
      return '1;
    end
    return {upper + 1'b1, low_sum[ADD_W-1:0]};
  endfunction

  function automatic logic [SOFT_W-1:0] wrapping_add(input logic [SOFT_W-1:0] value,
                                                     input logic [ADD_W-1:0] amount);
    logic [ADD_W:0] low_sum;
    logic [SOFT_W-ADD_W-1:0] upper;
    low_sum = {1'b0, value[ADD_W-1:0]} + {1'b0, amount};
    upper   = value[SOFT_W-1:ADD_W];
    if (low_sum[ADD_W]) begin
      return {upper + 1'b1, low_sum[ADD_W-1:0]};
    end
    return {upper, low_sum[ADD_W-1:0]};
  endfunction

  // count x threshold in sixteenths, the threshold held at 16
  function automatic logic [PRODUCT_W-1:0] scaled(input logic [PF_EPOCH_CNT_W-1:0] count,
                                                  input logic [PF_THRESHOLD_W-1:0] threshold);
    logic [PRODUCT_W-1:0] sum;
    if (threshold >= WHOLE) begin
      return {count, 4'b0000};
    end
    sum = '0;
    for (int shift = 0; shift < 4; shift++) begin
      if (threshold[shift]) sum = sum + (PRODUCT_W'(count) << shift);
    end
    return sum;
  endfunction

  function automatic logic [PF_LEVEL_W-1:0] limited(input logic [PF_LEVEL_W-1:0] value);
    return (value > PF_TOP_LEVEL) ? PF_TOP_LEVEL : value;
  endfunction

  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level_q;
  logic [MAX_PARTS-1:0][SOFT_W-1:0] issued_count_q;
  logic [MAX_PARTS-1:0][SOFT_W-1:0] useful_count_q;

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part
    if (part < NUM_PARTITIONS) begin : g_used
      logic [ADD_W-1:0] trigger_add;
      logic [ADD_W-1:0] issued_add;
      logic [ADD_W-1:0] useful_add;
      logic [PF_EPOCH_CNT_W-1:0] triggers_q;
      logic [PF_EPOCH_CNT_W-1:0] issued_q;
      logic [PF_EPOCH_CNT_W-1:0] useful_q;
      logic [PF_LEVEL_W-1:0] stepped;
      logic [PF_LEVEL_W-1:0] top;
      logic [PF_LEVEL_W-1:0] bottom;
      logic [PF_LEVEL_W-1:0] proposed;
      logic [PF_LEVEL_W-1:0] clamped;
      logic [PRODUCT_W-1:0] useful_whole;
      logic below_low;
      logic at_high;
      logic [PF_LEVEL_W-1:0] level_reg;
      logic [SOFT_W-1:0] issued_soft_q;
      logic [SOFT_W-1:0] useful_soft_q;

      // events of the cycle
      always_comb begin
        trigger_add = '0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (trigger[port] && trigger_part[port] == PART_W'(part)) begin
            trigger_add = trigger_add + 1'b1;
          end
        end
        issued_add = '0;
        useful_add = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (event_part[bank] == PART_W'(part)) begin
            issued_add = issued_add + ADD_W'(issued[bank]);
            useful_add = useful_add + ADD_W'(useful[bank]);
          end
        end
      end

      // epoch counts
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          triggers_q <= '0;
          issued_q   <= '0;
          useful_q   <= '0;
        end else if (epoch_end) begin
          triggers_q <= PF_EPOCH_CNT_W'(trigger_add);
          issued_q   <= PF_EPOCH_CNT_W'(issued_add);
          useful_q   <= PF_EPOCH_CNT_W'(useful_add);
        end else begin
          triggers_q <= saturating_add(triggers_q, trigger_add);
          issued_q   <= saturating_add(issued_q, issued_add);
          useful_q   <= saturating_add(useful_q, useful_add);
        end
      end

      // software counters
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          issued_soft_q <= '0;
          useful_soft_q <= '0;
        end else if (cnt_clear) begin
          issued_soft_q <= '0;
          useful_soft_q <= '0;
        end else begin
          issued_soft_q <= wrapping_add(issued_soft_q, issued_add);
          useful_soft_q <= wrapping_add(useful_soft_q, useful_add);
        end
      end

      assign issued_count_q[part] = issued_soft_q;
      assign useful_count_q[part] = useful_soft_q;

      // level step at the epoch end
      assign useful_whole         = {useful_q, 4'b0000};
      assign below_low            = useful_whole < scaled(issued_q, low);
      assign at_high              = useful_whole >= scaled(issued_q, high);

      always_comb begin
        stepped = level_reg;
        if (level_reg == '0) begin
          if (triggers_q >= ENOUGH) stepped = PF_LEVEL_W'(1);
        end else if (triggers_q < ENOUGH || below_low) begin
          stepped = level_reg - 1'b1;
        end else if (issued_q >= ENOUGH && at_high && level_reg != PF_TOP_LEVEL) begin
          stepped = level_reg + 1'b1;
        end
      end

      // range of PF_CFG, every cycle
      assign top      = limited(max_level[part]);
      assign bottom   = (limited(min_level[part]) > top) ? top : limited(min_level[part]);
      assign proposed = epoch_end ? stepped : level_reg;
      assign clamped  = (proposed > top) ? top : (proposed < bottom) ? bottom : proposed;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          level_reg <= '0;
        end else begin
          level_reg <= clamped;
        end
      end

      assign level_q[part] = level_reg;
    end else begin : g_absent
      logic unused_range;

      assign unused_range         = ^{min_level[part], max_level[part]};
      assign level_q[part]        = '0;
      assign issued_count_q[part] = '0;
      assign useful_count_q[part] = '0;
    end
  end

  assign level = level_q;

  always_comb begin
    if (read_index[PART_W]) begin
      read_data = useful_count_q[read_index[PART_W-1:0]];
    end else begin
      read_data = issued_count_q[read_index[PART_W-1:0]];
    end
  end

endmodule
