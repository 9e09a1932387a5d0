module sbk_port_wcol
  import sbk_pkg::*;
  import sbk_port_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // burst in the AW register
    input  logic      aw_valid,
    input  axi_addr_t aw,
    output logic      aw_pop,

    // beat in the W register
    input  logic                  w_valid,
    input  logic [AXI_DATA_W-1:0] w_data,
    input  logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_pop,

    // write response tracker
    input  logic              tag_avail,
    input  logic [WTAG_W-1:0] tag_index,
    output logic              beat_done,
    output logic              beat_first,
    output logic              beat_line,
    output logic              beat_last,
    output logic [WTAG_W-1:0] beat_tag,
    output logic              burst_excl,
    output logic              burst_err,

    // line request toward the bank queues
    output logic                       push_want,
    output logic      [BANK_SEL_W-1:0] push_bank,
    output line_req_t                  push_req,
    output logic                       push_trains,
    input  logic                       push_grant,

    // slots given back when a bank accepts the write at D
    input logic [NUM_BANKS-1:0]              slot_free,
    input logic [NUM_BANKS-1:0][WSLOT_W-1:0] slot_free_index,

    // write buffer contents for the bank read mux
    output logic [WBUF_SLOTS-1:0][    LINE_W-1:0] slot_data,
    output logic [WBUF_SLOTS-1:0][LINE_BYTES-1:0] slot_strb,

    // partition error
    input  logic                   err_free,
    output logic                   err_valid,
    output logic [LINE_ADDR_W-1:0] err_line
);

  localparam int unsigned LINE_SEL_W = PAGE_W - OFFSET_W;

  logic                  started;
  logic [    ADDR_W-1:0] addr_q;
  logic [     LEN_W-1:0] left_q;
  logic [    WTAG_W-1:0] tag_q;
  logic                  in_first_q;
  logic                  open_q;
  logic [   WSLOT_W-1:0] open_slot_q;
  logic                  held_q;
  logic [   WSLOT_W-1:0] held_slot_q;
  logic [LINE_SEL_W-1:0] held_line_q;
  logic [WBUF_SLOTS-1:0] free_mask;

  logic [    ADDR_W-1:0] addr;
  logic [     LEN_W-1:0] left;
  logic [    WTAG_W-1:0] tag;
  logic                  in_first;
  logic                  part_err;
  logic                  excl;
  logic                  revisit;
  logic [    ADDR_W-1:0] next_addr;
  logic                  last;
  logic                  line_end;
  logic                  in_held;
  logic                  need_slot;
  logic                  slot_avail;
  logic [   WSLOT_W-1:0] free_slot;
  logic [   WSLOT_W-1:0] slot;
  logic                  to_held;
  logic                  emit;
  logic [LINE_BYTES-1:0] placed_strb;
  logic [LINE_BYTES-1:0] merged_strb;
  logic                  resources;
  logic                  go;

  // beat position
  assign addr = started ? addr_q : aw.addr;
  assign left = started ? left_q : aw.len;
  assign tag = started ? tag_q : tag_index;
  assign in_first = started ? in_first_q : 1'b1;
  assign part_err = {1'b0, aw.user} >= (USER_W + 1)'(NUM_PARTITIONS);
  assign excl = aw.lock && within_one_line(aw.addr[OFFSET_W-1:0], aw.len, aw.size, aw.burst);
  assign revisit = wraps_to_first_line(aw.addr[OFFSET_W-1:0], aw.len, aw.size, aw.burst);
  assign next_addr = next_beat_addr(addr, aw.size, aw.len[3:0], aw.burst);
  assign last = left == '0;
  assign line_end = last || aw.burst == BURST_FIXED || leaves_line(
      addr[PAGE_W-1:0], aw.size, aw.len[3:0], aw.burst
  );

  // A wrapping burst that returns to its first line keeps that slot open and sends it last.
  assign in_held = held_q && addr[PAGE_W-1:OFFSET_W] == held_line_q;
  assign to_held = revisit && in_first && line_end && !last;
  assign emit = !part_err && line_end && !to_held;

  // buffer slot of the line
  always_comb begin
    free_slot = '0;
    for (int index = WBUF_SLOTS - 1; index >= 0; index--) begin
      if (free_mask[index]) free_slot = WSLOT_W'(index);
    end
  end
  assign slot_avail = |free_mask;
  assign need_slot = !part_err && !in_held && !(started && open_q);
  assign slot = in_held ? held_slot_q : (started && open_q) ? open_slot_q : free_slot;

  assign placed_strb = LINE_BYTES'(w_strb & lane_mask(
      addr[3:0], aw.size
  )) << (addr[OFFSET_W-1:OFFSET_W-BEAT_W] * AXI_STRB_W);
  assign merged_strb = (need_slot ? '0 : slot_strb[slot]) | placed_strb;

  // a beat needs its slot, its response tag and room in the bank queue
  assign resources = (!need_slot || slot_avail) && (started || tag_avail)
      && (started || !part_err || err_free);
  assign push_want = aw_valid && w_valid && emit && resources;
  assign go = aw_valid && w_valid && resources && (!emit || push_grant);

  assign push_bank = bank_of(addr[ADDR_W-1:OFFSET_W], NUM_BANKS);
  always_comb begin
    push_req           = '0;
    push_req.write     = 1'b1;
    push_req.line      = addr[ADDR_W-1:OFFSET_W];
    push_req.part      = aw.user;
    push_req.axi_id    = aw.id;
    push_req.rtag      = QUEUE_TAG_W'(tag);
    push_req.wslot     = slot;
    push_req.excl      = excl;
    push_req.full_line = &merged_strb;
  end

  // only incrementing and wrapping writes that are not exclusive train the prefetcher
  assign push_trains = aw.burst != BURST_FIXED && !excl;

  assign w_pop = go;
  assign aw_pop = go && last;
  assign beat_done = go;
  assign beat_first = go && !started;
  assign beat_line = go && emit;
  assign beat_last = go && last;
  assign beat_tag = tag;
  assign burst_excl = excl;
  assign burst_err = part_err;
  assign err_valid = go && part_err && !started;
  assign err_line = aw.addr[ADDR_W-1:OFFSET_W];

  // burst walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started    <= 1'b0;
      in_first_q <= 1'b0;
      open_q     <= 1'b0;
      held_q     <= 1'b0;
    end else if (go) begin
      started    <= !last;
      in_first_q <= in_first && !line_end;
      open_q     <= !line_end && !in_held;
      if (to_held) begin
        held_q <= 1'b1;
      end else if (last) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      addr_q      <= next_addr;
      left_q      <= left - 1'b1;
      tag_q       <= tag;
      open_slot_q <= slot;
    end
    if (go && to_held) begin
      held_slot_q <= slot;
      held_line_q <= addr[PAGE_W-1:OFFSET_W];
    end
  end

  // free slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask <= '1;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (slot_free[bank]) free_mask[slot_free_index[bank]] <= 1'b1;
      end
      if (go && need_slot) begin
        free_mask[free_slot] <= 1'b0;
      end
    end
  end

  // line data and strobes
  always_ff @(posedge clk) begin
    if (go && !part_err) begin
      slot_strb[slot] <= merged_strb;
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (placed_strb[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= w_data[(byte_index%AXI_STRB_W)*8+:8];
        end
      end
    end
  end

endmodule
