module sbk_mask
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    sbk_mask_if.mask_table regs,
    sbk_cfg_if.mask_table  cfg
);

  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part
    if (part < NUM_PARTITIONS) begin : g_built
      logic [MAX_WAYS-1:0] shadow_q;
      logic [MAX_WAYS-1:0] active_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          shadow_q <= WAY_MASK;
        end else if (regs.shadow_write && regs.shadow_part == PART_W'(part)) begin
          shadow_q <= regs.shadow_data & WAY_MASK;
        end
      end

      // the engine's value wins over a software commit in the same cycle
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          active_q <= WAY_MASK;
        end else if (regs.alloc_commit && regs.alloc_part_sel[part]) begin
          active_q <= regs.alloc_mask[part] & WAY_MASK;
        end else if (regs.commit) begin
          active_q <= shadow_q;
        end
      end

      assign regs.shadow[part] = shadow_q;
      assign regs.active[part] = active_q;
      assign cfg.mask[part]    = active_q;
    end else begin : g_absent
      logic unused_engine;

      // engine words of partitions not built are ignored
      assign unused_engine = regs.alloc_part_sel[part] ^ (^regs.alloc_mask[part]);

      assign regs.shadow[part] = '0;
      assign regs.active[part] = '0;
      assign cfg.mask[part]    = '0;
    end
  end

endmodule
