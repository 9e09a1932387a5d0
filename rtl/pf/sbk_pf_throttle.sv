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

  // The rules compare the trigger count with 16 alone, so it is kept only up to 16. The triggers
  // arrive late in the cycle, and a five-bit count leaves them a short add.
  localparam int unsigned TRIGGER_CNT_W = $clog2(PF_EPOCH_MIN) + 1;
  localparam logic [TRIGGER_CNT_W-1:0] TRIGGERS_ENOUGH = TRIGGER_CNT_W'(PF_EPOCH_MIN);

  // Each counter keeps its upper half plus one in a register, picked by the carry of the lower
  // half, because synthesis turns an increment formed in the same cycle into one long carry
  // chain. That register lags by a cycle after a carry, a clear or an epoch end, when the lower
  // half holds only the few events of one cycle and cannot carry again.
  localparam int unsigned EPOCH_LOW_W = 16;
  localparam int unsigned SOFT_LOW_W = 16;
  localparam int unsigned EPOCH_HIGH_W = PF_EPOCH_CNT_W - EPOCH_LOW_W;
  localparam int unsigned SOFT_HIGH_W = SOFT_W - SOFT_LOW_W;

  function automatic logic [PF_EPOCH_CNT_W-1:0] saturating_add(
      input logic [PF_EPOCH_CNT_W-1:0] value, input logic [EPOCH_HIGH_W-1:0] upper_next,
      input logic [ADD_W-1:0] amount);
    logic [EPOCH_LOW_W:0] low_sum;
    logic [EPOCH_HIGH_W-1:0] upper;
    low_sum = {1'b0, value[EPOCH_LOW_W-1:0]} + (EPOCH_LOW_W + 1)'(amount);
    upper   = value[PF_EPOCH_CNT_W-1:EPOCH_LOW_W];
    if (!low_sum[EPOCH_LOW_W]) begin
      return {upper, low_sum[EPOCH_LOW_W-1:0]};
    end else if (&upper) begin
      return '1;
    end
    return {upper_next, low_sum[EPOCH_LOW_W-1:0]};
  endfunction

  function automatic logic [SOFT_W-1:0] wrapping_add(input logic [SOFT_W-1:0] value,
                                                     input logic [SOFT_HIGH_W-1:0] upper_next,
                                                     input logic [ADD_W-1:0] amount);
    logic [SOFT_LOW_W:0] low_sum;
    low_sum = {1'b0, value[SOFT_LOW_W-1:0]} + (SOFT_LOW_W + 1)'(amount);
    return {low_sum[SOFT_LOW_W] ? upper_next : value[SOFT_W-1:SOFT_LOW_W], low_sum[SOFT_LOW_W-1:0]};
  endfunction

  // count x threshold in sixteenths, the threshold held at 16
  // The five gated copies are summed in one expression, so that synthesis adds them in a tree
  // after the late threshold instead of in a chain.
  function automatic logic [PRODUCT_W-1:0] scaled(input logic [PF_EPOCH_CNT_W-1:0] count,
                                                  input logic [PF_THRESHOLD_W-1:0] threshold);
    logic [PRODUCT_W-1:0] wide;
    logic whole;
    wide  = PRODUCT_W'(count);
    whole = threshold >= WHOLE;
    return ((threshold[0] && !whole) ? wide : '0) + ((threshold[1] && !whole) ? wide << 1 : '0) +
        ((threshold[2] && !whole) ? wide << 2 : '0) + ((threshold[3] && !whole) ? wide << 3 : '0) +
        (whole ? wide << 4 : '0);
  endfunction

  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level_q;
  logic [MAX_PARTS-1:0][SOFT_W-1:0] issued_count_q;
  logic [MAX_PARTS-1:0][SOFT_W-1:0] useful_count_q;

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part
    if (part < NUM_PARTITIONS) begin : g_used
      logic [ADD_W-1:0] trigger_add;
      logic [ADD_W-1:0] issued_add;
      logic [ADD_W-1:0] useful_add;
      logic [TRIGGER_CNT_W-1:0] triggers_q;
      logic [TRIGGER_CNT_W:0] triggers_sum;
      logic [PF_EPOCH_CNT_W-1:0] issued_q;
      logic [PF_EPOCH_CNT_W-1:0] useful_q;
      logic [PF_LEVEL_W-1:0] stepped;
      logic [PF_LEVEL_W-1:0] proposed;
      logic [PF_LEVEL_W-1:0] clamped;
      logic [PRODUCT_W-1:0] useful_whole;
      logic below_low;
      logic at_high;
      logic [PF_LEVEL_W-1:0] level_reg;
      logic [SOFT_W-1:0] issued_soft_q;
      logic [SOFT_W-1:0] useful_soft_q;
      logic [EPOCH_HIGH_W-1:0] issued_next_q;
      logic [EPOCH_HIGH_W-1:0] useful_next_q;
      logic [SOFT_HIGH_W-1:0] issued_soft_next_q;
      logic [SOFT_HIGH_W-1:0] useful_soft_next_q;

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
      assign triggers_sum = {1'b0, triggers_q} + (TRIGGER_CNT_W + 1)'(trigger_add);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          triggers_q <= '0;
          issued_q   <= '0;
          useful_q   <= '0;
        end else if (epoch_end) begin
          triggers_q <= TRIGGER_CNT_W'(trigger_add);
          issued_q   <= PF_EPOCH_CNT_W'(issued_add);
          useful_q   <= PF_EPOCH_CNT_W'(useful_add);
        end else begin
          triggers_q <= triggers_sum >= (TRIGGER_CNT_W + 1)'(PF_EPOCH_MIN) ? TRIGGERS_ENOUGH :
              triggers_sum[TRIGGER_CNT_W-1:0];
          issued_q <= saturating_add(issued_q, issued_next_q, issued_add);
          useful_q <= saturating_add(useful_q, useful_next_q, useful_add);
        end
      end

      always_ff @(posedge clk) begin
        issued_next_q      <= issued_q[PF_EPOCH_CNT_W-1:EPOCH_LOW_W] + 1'b1;
        useful_next_q      <= useful_q[PF_EPOCH_CNT_W-1:EPOCH_LOW_W] + 1'b1;
        issued_soft_next_q <= issued_soft_q[SOFT_W-1:SOFT_LOW_W] + 1'b1;
        useful_soft_next_q <= useful_soft_q[SOFT_W-1:SOFT_LOW_W] + 1'b1;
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
          issued_soft_q <= wrapping_add(issued_soft_q, issued_soft_next_q, issued_add);
          useful_soft_q <= wrapping_add(useful_soft_q, useful_soft_next_q, useful_add);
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
          if (triggers_q >= TRIGGERS_ENOUGH) stepped = PF_LEVEL_W'(1);
        end else if (triggers_q < TRIGGERS_ENOUGH || below_low) begin
          stepped = level_reg - 1'b1;
        end else if (issued_q >= ENOUGH && at_high && level_reg != PF_TOP_LEVEL) begin
          stepped = level_reg + 1'b1;
        end
      end

      // range of PF_CFG, every cycle
      assign proposed = epoch_end ? stepped : level_reg;
      assign clamped  = pf_in_range(proposed, min_level[part], max_level[part]);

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
