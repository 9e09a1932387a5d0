module sbk_cover_evict
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    // entries
    input logic [EB_ENTRIES-1:0] free_vec,
    input logic [EB_ENTRIES-1:0] full_q,
    input logic [EB_ENTRIES-1:0] acked,
    input logic [EB_ENTRIES-1:0] pred_valid_q,
    input logic [EB_ENTRIES-1:0] claim_q,
    input logic [EB_ENTRIES-1:0] claim_set,
    input logic [EB_ENTRIES-1:0] ack_set,
    input logic [EB_ENTRIES-1:0] pending_targets,

    // banks
    input logic          [NUM_BANKS-1:0] alloc,
    input sbk_eb_alloc_t                 alloc_rec   [NUM_BANKS],
    input logic          [EB_ENTRIES-1:0] alloc_hit  [NUM_BANKS],
    input logic          [NUM_BANKS-1:0] data_valid,
    input logic                          forward_take,

    // write responses
    input logic            b_valid,
    input logic            b_err,
    input logic [EB_W-1:0] b_idx
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic bypass_behind_full;
  logic second_entry;

  always_comb begin
    bypass_behind_full = 1'b0;
    second_entry       = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (alloc[bank] && alloc_hit[bank] != '0) second_entry = 1'b1;
      if (alloc[bank] && alloc_rec[bank].kind == EB_BYPASS
          && |(alloc_hit[bank] & full_q & ~acked)) begin
        bypass_behind_full = 1'b1;
      end
    end
  end

  cp_eb_full :
  cover property (free_vec == '0);
  cp_eb_forward :
  cover property (forward_take);
  cp_eb_newest :
  cover property (second_entry);
  cp_eb_newest_claimed :
  cover property (|(claim_set & pred_valid_q));
  cp_write_error_writeback :
  cover property (b_valid && b_err && !pending_targets[b_idx]);
  cp_write_error_bypass :
  cover property (b_valid && b_err && pending_targets[b_idx]);

  dr10_banks_write_victims_together :
  cover property ($countones(data_valid) > 1);
  dr12_bypass_behind_full_entry :
  cover property (bypass_behind_full);
  dr13_claim_meets_write_response :
  cover property (|((acked | ack_set) & (claim_q | claim_set)));

endmodule
