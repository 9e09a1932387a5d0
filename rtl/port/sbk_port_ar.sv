module sbk_port_ar
  import sbk_pkg::*;
  import sbk_port_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // burst in the AR register
    input  logic      ar_valid,
    input  axi_addr_t ar,
    input  logic      ar_excl,
    output logic      ar_pop,

    // read return buffer slot
    input  logic                    slot_avail,
    input  logic       [SLOT_W-1:0] slot_index,
    output logic                    slot_alloc,
    output read_desc_t              slot_desc,
    output logic                    slot_first_ends,
    output logic       [PAGE_W-1:0] slot_second_addr,
    output logic                    slot_second_ends,
    output logic                    slot_second_back,
    output logic                    slot_revisit,

    // line request toward the bank queues
    output logic                       push_want,
    output logic      [BANK_SEL_W-1:0] push_bank,
    output line_req_t                  push_req,
    output logic                       push_trains,
    input  logic                       push_grant,

    // burst that the beat generator must not start yet
    output logic              hold_valid,
    output logic [SLOT_W-1:0] hold_slot,

    // partition error
    input  logic                   err_free,
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line
);

  logic                    started;
  logic                    hold_q;
  logic [      SLOT_W-1:0] first_slot_q;
  logic [ LINE_ADDR_W-1:0] line_q;
  logic [LINE_COUNT_W-1:0] left_q;
  logic [ LINE_ADDR_W-1:0] line;
  logic [LINE_COUNT_W-1:0] left;
  logic                    last;
  logic                    part_err;
  logic                    go;

  // current line of the burst
  assign line = started ? line_q : ar.addr[ADDR_W-1:OFFSET_W];
  assign left = started ? left_q : line_count(
      ar.addr[OFFSET_W-1:0], ar.len, ar.size, ar.burst
  ) - 1'b1;
  assign last = left == '0;
  assign part_err = {1'b0, ar.user} >= (USER_W + 1)'(NUM_PARTITIONS);

  // A line with a partition error takes a return slot but no bank request, so its SLVERR beats
  // keep their place in the ID order.
  assign push_want = ar_valid && slot_avail && !part_err;
  assign go = ar_valid && slot_avail && (part_err ? (started || err_free) : push_grant);

  assign push_bank = bank_of(line, NUM_BANKS);
  always_comb begin
    push_req        = '0;
    push_req.write  = 1'b0;
    push_req.line   = line;
    push_req.part   = ar.user;
    push_req.axi_id = ar.id;
    push_req.rtag   = QUEUE_TAG_W'(slot_index);
    push_req.excl   = ar_excl;
  end

  // only incrementing and wrapping reads that are not exclusive train the prefetcher
  assign push_trains = ar.burst != BURST_FIXED && !ar_excl;

  assign slot_alloc = go;
  // The first beat's line end is worked out here, off the path of the bank response that the
  // beat generator may send straight on.
  assign slot_second_addr = PAGE_W'(next_beat_addr(ar.addr, ar.size, ar.len[3:0], ar.burst));
  assign slot_revisit = wraps_to_first_line(ar.addr[OFFSET_W-1:0], ar.len, ar.size, ar.burst);
  assign slot_desc = '{
          id: ar.id,
          addr: ar.addr[PAGE_W-1:0],
          len: ar.len,
          size: ar.size,
          burst: ar.burst,
          part_err: part_err
      };
  assign slot_first_ends = ar.len == '0 || ar.burst == BURST_FIXED
      || slot_second_addr[PAGE_W-1:OFFSET_W] != ar.addr[PAGE_W-1:OFFSET_W];

  // the same for the second beat, for a first beat sent straight from the bank response
  logic [PAGE_W-1:0] third_addr;
  assign third_addr = PAGE_W'(next_beat_addr(
      ADDR_W'(slot_second_addr), ar.size, ar.len[3:0], ar.burst
  ));
  assign slot_second_ends = ar.len == LEN_W'(1) || ar.burst == BURST_FIXED
      || third_addr[PAGE_W-1:OFFSET_W] != slot_second_addr[PAGE_W-1:OFFSET_W];
  assign slot_second_back = slot_revisit && slot_first_ends
      && third_addr[PAGE_W-1:OFFSET_W] == ar.addr[PAGE_W-1:OFFSET_W];
  assign ar_pop = go && last;

  // A wrapping burst that returns to its first line keeps that line's slot until its last beat.
  // Were its beats sent before all its lines had slots, a full buffer held by other IDs behind it
  // would never free one, so the beat generator waits until the walk is over.
  // The flag is registered with the walk, so the beat generator's start does not wait for the
  // burst arithmetic on the AR register.
  assign hold_valid = hold_q;
  assign hold_slot = first_slot_q;

  assign err_valid = go && part_err && !started;
  assign err_line = line;

  // walk over the lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      hold_q  <= 1'b0;
    end else if (go) begin
      started <= !last;
      hold_q  <= !last && slot_revisit;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      line_q <= next_line(line, ar.len[3:0], ar.size, ar.burst);
      left_q <= left - 1'b1;
    end
    if (go && !started) begin
      first_slot_q <= slot_index;
    end
  end

endmodule
