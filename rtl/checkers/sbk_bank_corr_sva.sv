module sbk_bank_corr_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_BANKS     = 4,
    parameter int unsigned SETS_PER_BANK = 256,
    // cycles in which D is not held, from a scrub's find at E to its correction pass leaving D
    parameter int unsigned PASS_BOUND    = 64
) (
    input logic clk,
    input logic rst_n,

    // slots and the patrol hold
    input logic [1:0]            slot_valid,
    input logic [1:0]            slot_patrol,
    input logic [1:0][SET_W-1:0] slot_set,
    input logic [1:0][WAY_W-1:0] slot_way,
    input logic                  held,
    input logic                  patrol_free,

    // requests at E and the scrub leaving D
    input logic             push,
    input logic             push_scrub,
    input logic [SET_W-1:0] push_set,
    input logic [WAY_W-1:0] push_way,
    input logic             duplicate,
    input logic             take,
    input logic             reserve,
    input logic             scrub_end,

    // stage D
    input logic       hold_d,
    input logic       dres_valid,
    input logic       dres_accept,
    input reason_e    dres_reason,
    input stage_req_t d_req
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned AGE_W = $clog2(PASS_BOUND + 1);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic patrol_slot;
  logic pass_leaves;
  logic [SET_W-1:0] pass_set;

  assign patrol_slot = (slot_valid[0] && slot_patrol[0]) || (slot_valid[1] && slot_patrol[1]);
  assign pass_leaves = dres_valid && d_req.src == SRC_CORRECT;
  assign pass_set    = line_set(d_req.req.line, BANK_BITS, SET_BITS);

  // slot use
  reads_hold_one_slot :
  assert property (!(slot_valid[0] && !slot_patrol[0] && slot_valid[1] && !slot_patrol[1]))
  else $error("sbk_bank_corr: port reads hold both correction slots");

  patrol_holds_one_slot :
  assert property (!(slot_valid[0] && slot_patrol[0] && slot_valid[1] && slot_patrol[1])
      && !(held && patrol_slot))
  else $error("sbk_bank_corr: the patrol holds more than one correction slot");

  slots_in_order :
  assert property (slot_valid[1] |-> slot_valid[0])
  else $error("sbk_bank_corr: second slot taken with the first free");

  patrol_free_level :
  assert property (patrol_free == !(held || patrol_slot))
  else $error("sbk_bank_corr: patrol slot level differs from the slots and the hold");

  // the scrub's hold of the patrol slot
  scrub_leaves_when_free :
  assert property (reserve |-> patrol_free)
  else $error("sbk_bank_corr: a scrub left D while the patrol slot was held");

  scrub_accepted_when_free :
  assert property (dres_valid && d_req.cls == CLS_SCRUB && dres_accept |-> patrol_free)
  else $error("sbk_bank_corr: a scrub was accepted at D while the patrol slot was held");

  scrub_refused_when_held :
  assert property (dres_valid && d_req.cls == CLS_SCRUB && !patrol_free
      |-> !dres_accept && dres_reason == RSN_CORRECT_BUSY)
  else $error("sbk_bank_corr: a scrub left D with the patrol slot held but was not refused for it");

  refusal_is_a_scrub :
  assert property (dres_valid && !dres_accept && dres_reason == RSN_CORRECT_BUSY
      |-> d_req.cls == CLS_SCRUB)
  else $error("sbk_bank_corr: correction slot refusal of a request that is not a scrub");

  scrub_end_when_held :
  assert property (scrub_end |-> held)
  else $error("sbk_bank_corr: a scrub reached E without holding the patrol slot");

  // a scrub that found a correctable word one cycle back, which a slot must now hold
  logic             kept_q;
  logic [SET_W-1:0] kept_set_q;
  logic [WAY_W-1:0] kept_way_q;

  always_ff @(posedge clk) begin
    kept_q     <= rst_n && push && push_scrub && !duplicate;
    kept_set_q <= push_set;
    kept_way_q <= push_way;
  end

  scrub_find_kept :
  assert property (kept_q |-> (slot_valid[0] && slot_patrol[0] && slot_set[0] == kept_set_q
      && slot_way[0] == kept_way_q) || (slot_valid[1] && slot_patrol[1]
      && slot_set[1] == kept_set_q && slot_way[1] == kept_way_q))
  else $error("sbk_bank_corr: a scrub's correctable word got no correction slot");

  // Each correction that a scrub finds is owed until a pass of its set and way leaves D. The
  // patrol waits for at most one pass, so two owed corrections of distinct ways are the most.
  logic [1:0]            owed_q;
  logic [1:0][SET_W-1:0] owed_set_q;
  logic [1:0][WAY_W-1:0] owed_way_q;
  logic [1:0][AGE_W-1:0] owed_age_q;
  logic [1:0]            owed_hit;
  logic [1:0]            owed_paid;
  logic                  find;
  logic                  find_paid;
  logic                  find_merged;
  logic                  owed_overflow;

  assign find      = push && push_scrub;
  assign find_paid = pass_leaves && pass_set == push_set && d_req.req.way == push_way;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      owed_hit[i] = owed_q[i] && owed_set_q[i] == push_set && owed_way_q[i] == push_way;
      owed_paid[i] = owed_q[i] && pass_leaves && pass_set == owed_set_q[i]
          && d_req.req.way == owed_way_q[i];
    end
  end

  assign find_merged   = |(owed_hit & ~owed_paid);
  assign owed_overflow = find && !find_paid && !find_merged && &(owed_q & ~owed_paid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q     <= '0;
      owed_set_q <= '0;
      owed_way_q <= '0;
      owed_age_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (owed_paid[i]) begin
          owed_q[i] <= 1'b0;
        end else if (owed_q[i] && !hold_d && owed_age_q[i] != AGE_W'(PASS_BOUND)) begin
          owed_age_q[i] <= owed_age_q[i] + 1'b1;
        end
      end
      if (find && !find_paid && !find_merged) begin
        if (!owed_q[0] || owed_paid[0]) begin
          owed_q[0]     <= 1'b1;
          owed_set_q[0] <= push_set;
          owed_way_q[0] <= push_way;
          owed_age_q[0] <= '0;
        end else if (!owed_q[1] || owed_paid[1]) begin
          owed_q[1]     <= 1'b1;
          owed_set_q[1] <= push_set;
          owed_way_q[1] <= push_way;
          owed_age_q[1] <= '0;
        end
      end
    end
  end

  scrub_owes_at_most_two :
  assert property (!owed_overflow)
  else $error("sbk_bank_corr: a scrub found a correctable word while two corrections were owed");

  for (genvar i = 0; i < 2; i++) begin : g_owed
    scrub_find_corrected :
    assert property (owed_q[i] |-> owed_age_q[i] != AGE_W'(PASS_BOUND))
    else
      $error(
          "sbk_bank_corr: no correction pass for set %0d way %0d within %0d cycles of a scrub",
          owed_set_q[i],
          owed_way_q[i],
          PASS_BOUND
      );
  end

endmodule
