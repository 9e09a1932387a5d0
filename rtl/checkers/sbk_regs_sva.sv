module sbk_regs_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pslverr,
    input logic                  commit,
    input logic                  shadow_write,
    input logic                  lock_cmd_valid,
    input logic [           1:0] lock_cmd,
    input logic                  maint_cmd_valid,
    input logic [UMON_SLOTS-1:0] bind_write,
    input logic                  count_clear,
    input logic                  irq_err,
    input logic                  irq_epoch,
    input logic                  irq_done,

    // prefetcher settings and clear
    input logic                                      pf_cnt_clear,
    input logic                                      pf_enable,
    input logic [PF_THRESHOLD_W-1:0]                 pf_high,
    input logic [PF_THRESHOLD_W-1:0]                 pf_low,
    input logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pf_min_level,
    input logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pf_max_level,
    input logic [          MSHR_W:0]                 pf_reserve,
    input logic [     MAX_PARTS-1:0][      MSHR_W:0] pf_mshr_max
);

  logic                             out_of_reset_q;
  logic [APB_ADDR_W+APB_DATA_W+4:0] request;
  logic                             read_data_unknown;
  logic                             write_access;
  logic [                      5:0] commands;

  assign request = {paddr, pwrite, pwdata, pstrb};
  assign read_data_unknown = $isunknown(prdata);
  assign write_access = psel && penable && pwrite;
  assign commands = {
    commit, shadow_write, lock_cmd_valid, maint_cmd_valid, |bind_write, count_clear
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // requester side of the handshake
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(request));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  // completer side
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && out_of_reset_q |-> pready);

  a_never_slverr :
  assert property (@(posedge clk) !pslverr);

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite |-> !read_data_unknown);

  a_read_data_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable && !pwrite) |-> prdata == '0);

  // side effects only from write accesses
  a_commit_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> psel && penable && pwrite);

  a_shadow_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |-> psel && penable && pwrite);

  a_lock_cmd_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) lock_cmd_valid |-> write_access);

  a_lock_cmd_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lock_cmd_valid |-> lock_cmd != 2'd0);

  a_maint_cmd_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) maint_cmd_valid |-> write_access);

  a_bind_write_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) bind_write != '0 |-> write_access);

  a_bind_write_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_write));

  a_count_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) count_clear |-> write_access);

  // one register per access, and an access phase never follows another at once
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commands));

  a_commands_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) commands != '0 |=> commands == '0);

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq_err, irq_epoch, irq_done}));

  // prefetcher settings: the clear goes with CNT_CLEAR, settings change only after a write, and
  // partitions outside the build hold 0
  localparam int unsigned PF_CFG_FIELDS_W = 2 * PF_LEVEL_W + MSHR_W + 1;

  logic [2*PF_THRESHOLD_W+MSHR_W+1:0]                      pf_ctrl_fields;
  logic [2*PF_THRESHOLD_W+MSHR_W+1:0]                      pf_ctrl_fields_q;
  logic [              MAX_PARTS-1:0][PF_CFG_FIELDS_W-1:0] pf_cfg_fields;
  logic [              MAX_PARTS-1:0][PF_CFG_FIELDS_W-1:0] pf_cfg_fields_q;
  logic                                                    pf_changed;
  logic                                                    write_access_q;

  assign pf_ctrl_fields = {pf_enable, pf_high, pf_low, pf_reserve};
  always_comb begin
    for (int part = 0; part < MAX_PARTS; part++) begin
      pf_cfg_fields[part] = {pf_min_level[part], pf_max_level[part], pf_mshr_max[part]};
    end
  end

  always_ff @(posedge clk) begin
    pf_ctrl_fields_q <= pf_ctrl_fields;
    pf_cfg_fields_q  <= pf_cfg_fields;
    write_access_q   <= write_access;
  end

  assign pf_changed = pf_ctrl_fields != pf_ctrl_fields_q || pf_cfg_fields != pf_cfg_fields_q;

  a_pf_clear_with_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pf_cnt_clear == count_clear);

  a_pf_settings_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && pf_changed |-> write_access_q);

  if (NUM_PARTITIONS < MAX_PARTS) begin : g_pf_absent
    a_pf_cfg_absent_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_cfg_fields[MAX_PARTS-1:NUM_PARTITIONS] == '0);
  end

  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite);
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite);
  c_lock_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) lock_cmd_valid);
  c_maint_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) maint_cmd_valid);
  c_bind_write :
  cover property (@(posedge clk) disable iff (!rst_n) bind_write != '0);
  c_count_clear :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable ##1 psel && !penable);

endmodule

bind sbk_regs sbk_regs_sva #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
) u_regs_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr          (apb.paddr),
    .psel           (apb.psel),
    .penable        (apb.penable),
    .pwrite         (apb.pwrite),
    .pwdata         (apb.pwdata),
    .pstrb          (apb.pstrb),
    .pready         (apb.pready),
    .prdata         (apb.prdata),
    .pslverr        (apb.pslverr),
    .commit         (mask.commit),
    .shadow_write   (mask.shadow_write),
    .lock_cmd_valid (ctl.lock_cmd_valid),
    .lock_cmd       (ctl.lock_cmd),
    .maint_cmd_valid(ctl.maint_cmd_valid),
    .bind_write     (umon.bind_write),
    .count_clear    (count_clear),
    .pf_cnt_clear   (pfctl.cnt_clear),
    .pf_enable      (pfctl.enable),
    .pf_high        (pfctl.high),
    .pf_low         (pfctl.low),
    .pf_min_level   (pfctl.min_level),
    .pf_max_level   (pfctl.max_level),
    .pf_reserve     (cfg.pf_reserve),
    .pf_mshr_max    (cfg.pf_mshr_max),
    .irq_err        (irq_err),
    .irq_epoch      (irq_epoch),
    .irq_done       (irq_done)
);
