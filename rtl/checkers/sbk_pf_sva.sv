module sbk_pf_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_PORTS-1:0]                 head_valid,
    input logic [NUM_PORTS-1:0]                 take,
    input logic [NUM_BANKS-1:0][ NUM_PORTS-1:0] bank_take,
    input logic                                 epoch_end,
    input logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] min_level,
    input logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] max_level,
    input logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level
);

  function automatic logic [PF_LEVEL_W-1:0] limited(input logic [PF_LEVEL_W-1:0] value);
    return (value > PF_TOP_LEVEL) ? PF_TOP_LEVEL : value;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // candidate buffers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_BANKS-1:0] takers;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign takers[bank] = bank_take[bank][port];
    end

    take_only_valid :
    assert property (take[port] |-> head_valid[port])
    else $error("sbk_pf: port %0d candidate taken from an empty buffer", port);

    one_bank_takes :
    assert property ($onehot0(takers))
    else $error("sbk_pf: port %0d candidate taken by more than one bank", port);
  end

  // levels
  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part
    level_at_most_top :
    assert property (level[part] <= PF_TOP_LEVEL)
    else $error("sbk_pf: level %0d of partition %0d above 4", level[part], part);

    if (part < NUM_PARTITIONS) begin : g_used
      logic [PF_LEVEL_W-1:0] top;
      logic [PF_LEVEL_W-1:0] bottom;

      assign top    = limited(max_level[part]);
      assign bottom = (limited(min_level[part]) > top) ? top : limited(min_level[part]);

      // Every operand below is a register, so each check sees one consistent cycle whatever the
      // simulator samples at the edge.
      logic [PF_LEVEL_W-1:0] top_before;
      logic [PF_LEVEL_W-1:0] bottom_before;
      logic [PF_LEVEL_W-1:0] top_earlier;
      logic [PF_LEVEL_W-1:0] bottom_earlier;
      logic [PF_LEVEL_W-1:0] level_before;
      logic                  epoch_before;
      logic                  out_of_reset;
      logic                  running;
      logic                  range_kept;
      logic                  one_step_away;

      always_ff @(posedge clk) begin
        top_before     <= top;
        bottom_before  <= bottom;
        top_earlier    <= top_before;
        bottom_earlier <= bottom_before;
        level_before   <= level[part];
        epoch_before   <= epoch_end;
      end

      // two cycles out of reset, so that the level before was itself formed out of reset
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_of_reset <= 1'b0;
          running      <= 1'b0;
        end else begin
          out_of_reset <= 1'b1;
          running      <= out_of_reset;
        end
      end

      assign range_kept = top_before == top_earlier && bottom_before == bottom_earlier;
      assign one_step_away = level[part] <= level_before + 1'b1 &&
          level[part] + 1'b1 >= level_before;

      level_in_range :
      assert property (!running || (level[part] >= bottom_before && level[part] <= top_before))
      else $error("sbk_pf: level %0d of partition %0d outside its range", level[part], part);

      level_held :
      assert property (!running || epoch_before || !range_kept || level[part] == level_before)
      else $error("sbk_pf: level of partition %0d moved between epoch ends", part);

      one_step :
      assert property (!running || !epoch_before || !range_kept || one_step_away)
      else $error("sbk_pf: level of partition %0d moved by more than one step", part);
    end else begin : g_absent
      logic unused_range;

      assign unused_range = ^{min_level[part], max_level[part]};

      level_zero :
      assert property (level[part] == '0)
      else $error("sbk_pf: level of absent partition %0d is not 0", part);
    end
  end

  empty_levels_after_reset :
  assert property (@(posedge clk) !rst_n |=> level == '0)
  else $error("sbk_pf: levels not 0 after reset");

endmodule
