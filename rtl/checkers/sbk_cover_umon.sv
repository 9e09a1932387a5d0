module sbk_cover_umon
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    input sbk_umon_evt_t [ NUM_BANKS-1:0] evt,
    input logic                           epoch_end,
    input logic          [UMON_SLOTS-1:0] bind_write
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_BANKS-1:0] evt_valid;
  logic                 other_bank;

  always_comb begin
    other_bank = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      evt_valid[bank] = evt[bank].valid;
      if (bank > 0 && evt[bank].valid) other_bank = 1'b1;
    end
  end

  cp_monitor_update :
  cover property (|evt_valid);
  cp_monitor_update_banks_together :
  cover property ($countones(evt_valid) > 1);
  cp_epoch :
  cover property (epoch_end);
  cp_epoch_halving_with_event :
  cover property (epoch_end && |evt_valid);
  cp_monitor_rebind :
  cover property (bind_write != '0);

  dr7_sampled_outside_bank_0 :
  cover property (other_bank);

endmodule
