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

    // corrected reads from E
    input logic             push,
    input logic [SET_W-1:0] push_set,
    input logic [WAY_W-1:0] push_way,

    // correction pass requester
    output logic      valid,
    output sbk_req_t  req,
    input  logic      issue,
    // only the validity and source of the outcome are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sbk_dres_t dres,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic pending
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned SLOTS = 2;

  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } slot_t;

  slot_t [SLOTS-1:0] slot_q;
  slot_t [SLOTS-1:0] slot_next;
  logic              in_flight_q;
  logic              done;
  logic              duplicate;

  assign done = dres.valid && dres.src == SRC_CORRECT;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_q[i].valid && slot_q[i].set == push_set && slot_q[i].way == push_way) begin
        duplicate = 1'b1;
      end
    end
  end

  // A request that finds both slots taken is dropped; the next read of the line asks again.
  always_comb begin
    slot_next = slot_q;
    // A correction pass is never rejected, so its outcome is not waited for.
    if (done) begin
      slot_next[0]       = slot_q[1];
      slot_next[1].valid = 1'b0;
    end
    if (push && !duplicate) begin
      if (!slot_next[0].valid) begin
        slot_next[0] = '{valid: 1'b1, set: push_set, way: push_way};
      end else if (!slot_next[1].valid) begin
        slot_next[1] = '{valid: 1'b1, set: push_set, way: push_way};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q      <= '0;
      in_flight_q <= 1'b0;
    end else begin
      slot_q <= slot_next;
      if (done) begin
        in_flight_q <= 1'b0;
      end else if (issue) begin
        in_flight_q <= 1'b1;
      end
    end
  end

  assign valid = slot_q[0].valid && !in_flight_q;

  always_comb begin
    req      = '0;
    req.op   = OP_CORRECT;
    req.line = way_line('0, slot_q[0].set, BANK_W'(BANK_INDEX), BANK_BITS, SET_BITS);
    req.way  = slot_q[0].way;
  end

  assign pending = slot_q[0].valid;

endmodule
