module sbk_cover_alloc
  import sbk_pkg::*;
  import sbk_alloc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // steps of an allocation
    input logic                                   pinning,
    input logic                                   counting,
    input logic                                   checking,
    input logic                                   granting,
    input logic                                   committing,
    input logic                                   over_pool,
    input logic            [UMON_SLOTS-1:0]       member,
    input logic            [UMON_SLOTS-1:0][MAX_WAYS-1:0] old_mask,
    input logic            [UMON_SLOTS-1:0][MAX_WAYS-1:0] assigned,
    input logic            [UMON_SLOTS-1:0][COUNT_W-1:0]  min_ways,
    input logic            [MAX_WAYS-1:0]         pool,
    input logic            [MAX_WAYS-1:0]         pin,
    input sbk_alloc_best_t [UMON_SLOTS-1:0]       candidates,
    input sbk_alloc_best_t                        winner
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic pin_held;
  logic pin_unheld;
  logic below_minimum;
  logic shared_ways;
  logic tie;

  always_comb begin
    logic [MAX_WAYS-1:0] held;
    held          = '0;
    below_minimum = 1'b0;
    shared_ways   = 1'b0;
    tie           = 1'b0;
    for (int slot = 0; slot < UMON_SLOTS; slot++) begin
      if (member[slot]) begin
        if ((held & old_mask[slot] & pool) != '0) shared_ways = 1'b1;
        held = held | (old_mask[slot] & pool);
        if (32'(min_ways[slot]) > $countones(assigned[slot])) below_minimum = 1'b1;
        // equal utility per way to the winner's, compared as cross products
        if (candidates[slot].valid && candidates[slot].slot != winner.slot && winner.sum != '0
            && 32'(candidates[slot].sum) * 32'(winner.extent)
               == 32'(winner.sum) * 32'(candidates[slot].extent)) begin
          tie = 1'b1;
        end
      end
    end
    pin_held   = (pin & held) != '0;
    pin_unheld = (pin & ~held) != '0;
  end

  cp_alloc_error :
  cover property (checking && over_pool);
  cp_alloc_pin :
  cover property (pinning && pin_held);
  cp_alloc_pin_unheld :
  cover property (pinning && pin_unheld);
  cp_alloc_minimum :
  cover property (counting && below_minimum);
  cp_alloc_tie :
  cover property (granting && winner.valid && tie);
  cp_reallocation :
  cover property (committing);

  dr15_members_share_ways :
  cover property (pinning && shared_ways);

endmodule
