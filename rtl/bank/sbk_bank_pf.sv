module sbk_bank_pf
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // request at C and the hold of C
    input logic       c_valid,
    // only the class and the partition are read
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_req_t c_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       hold_c,

    // request at D
    input logic d_valid,

    // miss entries
    input logic [MSHRS_PER_BANK-1:0]             mshr_idle,
    input logic [MSHRS_PER_BANK-1:0]             mshr_prefetch,
    input logic [MSHRS_PER_BANK-1:0][PART_W-1:0] mshr_parts,

    // prefetch limits
    input logic [     MSHR_W:0]           cfg_pf_reserve,
    input logic [MAX_PARTS-1:0][MSHR_W:0] cfg_pf_mshr_max,

    // terms of the request at D, formed at its C stage
    output logic d_room,
    output logic d_may_alloc
);

  localparam int unsigned COUNT_W = MSHR_W + 2;

  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] part_count;
  logic [COUNT_W-1:0] reserve;
  logic [COUNT_W-1:0] limit;
  logic [COUNT_W-1:0] tighten;
  logic               room;
  logic               may_alloc;
  logic               d_room_q;
  logic               d_may_alloc_q;

  // The request at D may allocate in this cycle, and this one only sees the result a cycle after
  // it, so both limits are tested one entry tighter.
  assign tighten = COUNT_W'(d_valid && d_may_alloc_q);

  assign free_count = COUNT_W'($countones(mshr_idle));
  assign reserve = COUNT_W'(cfg_pf_reserve);
  assign limit = COUNT_W'(cfg_pf_mshr_max[c_req.req.part]);

  logic [MSHRS_PER_BANK-1:0] part_prefetch;

  always_comb begin
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      part_prefetch[entry] = mshr_prefetch[entry] && mshr_parts[entry] == c_req.req.part;
    end
  end

  assign part_count = COUNT_W'($countones(part_prefetch));

  assign room = free_count > reserve + tighten && part_count + tighten < limit;
  assign may_alloc = c_req.cls inside {CLS_READ, CLS_WRITE, CLS_PRELOAD}
      || (c_req.cls == CLS_PREFETCH && room);

  // loaded as the request at D is
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_room_q      <= 1'b0;
      d_may_alloc_q <= 1'b0;
    end else if (!hold_c) begin
      d_room_q      <= c_valid && room;
      d_may_alloc_q <= c_valid && may_alloc;
    end
  end

  assign d_room = d_room_q;
  assign d_may_alloc = d_may_alloc_q;

endmodule
