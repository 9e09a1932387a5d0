module sbk_bank_corr
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic clk,
    input logic rst_n,

    // corrected reads and scrubs from E
    input logic             push,
    input logic             push_scrub,
    input logic [SET_W-1:0] push_set,
    input logic [WAY_W-1:0] push_way,

    // patrol slot hold, from a scrub leaving D to the same scrub at E
    input  logic reserve,
    input  logic scrub_end,
    output logic patrol_free,

    // correction pass requester
    output logic      valid,
    output sbk_req_t  req,
    input  logic      issue,
    // only the validity and source of the outcome are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sbk_dres_t dres
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned SLOTS = 2;

  // Two passes wait in arrival order. Reads hold at most one of them, so the other is always
  // there for the patrol.
  typedef struct packed {
    logic             valid;
    logic             patrol;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } slot_t;

  slot_t [SLOTS-1:0] slot_q;
  slot_t [SLOTS-1:0] slot_next;
  logic              in_flight_q;
  logic              held_q;
  logic              held_next;
  logic              patrol_free_q;
  logic              done;
  logic              duplicate;
  logic              read_held;
  logic              patrol_next;
  logic              take;

  assign done = dres.valid && dres.src == SRC_CORRECT;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_q[i].valid && slot_q[i].set == push_set && slot_q[i].way == push_way) begin
        duplicate = 1'b1;
      end
    end
  end

  // slots after the pop, whose read entries decide whether a read may take one
  slot_t [SLOTS-1:0] slot_popped;

  always_comb begin
    slot_popped = slot_q;
    // A correction pass is never rejected, so its outcome is not waited for.
    if (done) begin
      slot_popped[0]       = slot_q[1];
      slot_popped[1].valid = 1'b0;
    end
  end

  always_comb begin
    read_held = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_popped[i].valid && !slot_popped[i].patrol) read_held = 1'b1;
    end
  end

  // A read that finds the read slot taken is dropped, and the next read of the line asks again.
  // A scrub always finds room, because it held the patrol slot from D.
  assign take = push && !duplicate && (push_scrub || !read_held);

  always_comb begin
    slot_next = slot_popped;
    if (take) begin
      if (!slot_popped[0].valid) begin
        slot_next[0] = '{valid: 1'b1, patrol: push_scrub, set: push_set, way: push_way};
      end else begin
        slot_next[1] = '{valid: 1'b1, patrol: push_scrub, set: push_set, way: push_way};
      end
    end
  end

  always_comb begin
    patrol_next = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_next[i].valid && slot_next[i].patrol) patrol_next = 1'b1;
    end
  end

  assign held_next = reserve || (held_q && !scrub_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q        <= '0;
      in_flight_q   <= 1'b0;
      held_q        <= 1'b0;
      patrol_free_q <= 1'b1;
    end else begin
      slot_q        <= slot_next;
      held_q        <= held_next;
      patrol_free_q <= !held_next && !patrol_next;
      if (done) begin
        in_flight_q <= 1'b0;
      end else if (issue) begin
        in_flight_q <= 1'b1;
      end
    end
  end

  assign patrol_free = patrol_free_q;

  assign valid = slot_q[0].valid && !in_flight_q;

  always_comb begin
    req      = '0;
    req.op   = OP_CORRECT;
    req.line = way_line('0, slot_q[0].set, BANK_W'(BANK_INDEX), BANK_BITS, SET_BITS);
    req.way  = slot_q[0].way;
  end

endmodule
