module sbk_port_r
  import sbk_pkg::*;
  import sbk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line arriving from a bank this cycle
    input logic                       fill,
    input logic  [        SLOT_W-1:0] fill_index,
    input logic  [        LINE_W-1:0] fill_data,
    input logic  [BEATS_PER_LINE-1:0] fill_beat_err,
    input resp_e                      fill_resp,

    // burst still being split that must not start
    input logic              hold_valid,
    input logic [SLOT_W-1:0] hold_slot,

    // read return buffer state
    input logic       [RRB_LINES-1:0]                     filled,
    input logic       [RRB_LINES-1:0]                     head_flag,
    input logic       [RRB_LINES-1:0]                     link_valid,
    input logic       [RRB_LINES-1:0][        SLOT_W-1:0] link,
    input read_desc_t [RRB_LINES-1:0]                     desc,
    input logic       [RRB_LINES-1:0]                     first_ends,
    input logic       [RRB_LINES-1:0][        PAGE_W-1:0] second_addr,
    input logic       [RRB_LINES-1:0]                     second_ends,
    input logic       [RRB_LINES-1:0]                     second_back,
    input logic       [RRB_LINES-1:0]                     revisit,
    input logic       [RRB_LINES-1:0][BEATS_PER_LINE-1:0] beat_err,
    input resp_e      [RRB_LINES-1:0]                     resp,
    input logic       [  NUM_IDS-1:0]                     id_nonempty,
    input logic       [  NUM_IDS-1:0][        SLOT_W-1:0] id_head,

    // read return buffer requests
    output logic              pop,
    output logic [SLOT_W-1:0] pop_index,
    output logic [S_ID_W-1:0] pop_id,
    output logic              free,
    output logic [SLOT_W-1:0] free_index,
    output logic              read,
    output logic [SLOT_W-1:0] read_index,
    input  logic [LINE_W-1:0] read_data,

    // beats toward the R output register
    output logic    beat_valid,
    input  logic    beat_ready,
    output r_beat_t beat
);

  localparam int unsigned LINE_SEL_W = PAGE_W - OFFSET_W;

  typedef enum logic [2:0] {
    R_IDLE,
    R_WAIT,
    R_NOSLOT,
    R_LOAD,
    R_HELD
  } r_state_e;

  // burst being sent
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [SLOT_W-1:0]     first_slot;
    logic [LINE_SEL_W-1:0] first_line;
    logic                  in_first;
    logic                  back_first;
    logic                  revisit;
    logic [S_ID_W-1:0]     id;
    logic [PAGE_W-1:0]     addr;
    logic [LEN_W-1:0]      left;
    logic [WRAP_LEN_W-1:0] len;
    logic [SIZE_W-1:0]     size;
    logic [1:0]            burst;
    logic                  part_err;
    logic                  ends_line;
    logic                  returns_first;
  } r_context_t;

  function automatic r_context_t start_context(
      input read_desc_t entry, input logic [SLOT_W-1:0] slot, input logic entry_revisit);
    r_context_t context_value;
    context_value.slot = slot;
    context_value.first_slot = slot;
    context_value.first_line = entry.addr[PAGE_W-1:OFFSET_W];
    context_value.in_first = 1'b1;
    context_value.back_first = 1'b0;
    context_value.revisit = entry_revisit;
    context_value.id = entry.id;
    context_value.addr = entry.addr;
    context_value.left = entry.len;
    context_value.len = entry.len[WRAP_LEN_W-1:0];
    context_value.size = entry.size;
    context_value.burst = entry.burst;
    context_value.part_err = entry.part_err;
    context_value.ends_line = 1'b0;
    context_value.returns_first = 1'b0;
    return context_value;
  endfunction

  // Whether the beat at this position ends its line, and whether the next line is the first line
  // come back to. They are kept with the position, off the path to the read address.
  function automatic r_context_t with_line_flags(input r_context_t position);
    r_context_t                  marked;
    logic       [LINE_SEL_W-1:0] after;
    marked = position;
    after = LINE_SEL_W'(next_beat_addr(ADDR_W'(position.addr), position.size, position.len,
                                       position.burst) >> OFFSET_W);
    marked.ends_line = position.left == '0 || position.burst == BURST_FIXED
        || after != position.addr[PAGE_W-1:OFFSET_W];
    marked.returns_first = position.revisit && !position.in_first && after == position.first_line;
    return marked;
  endfunction

  r_state_e                                            state_q;
  r_state_e                                            state_d;
  r_context_t                                          context_q;
  r_context_t                                          context_step;
  r_context_t                                          context_now;
  r_context_t                                          start_value;
  r_context_t                                          fresh_context;
  r_context_t                                          held_step;
  r_context_t                                          held_flags;
  r_context_t                                          next_context;
  logic       [        LINE_W-1:0]                     line_q;
  logic       [        LINE_W-1:0]                     line_d;
  logic       [        SLOT_W-1:0]                     start_ptr_q;
  logic       [        SLOT_W-1:0]                     start_ptr_d;

  logic       [     RRB_LINES-1:0]                     held;
  logic                                                idle_arrival;
  logic                                                wait_arrival;
  logic                                                bypass;
  logic                                                line_ready;
  logic                                                emit;
  logic       [        LINE_W-1:0]                     source_line;
  logic       [BEATS_PER_LINE-1:0]                     source_err;
  resp_e                                               source_resp;
  logic       [        BEAT_W-1:0]                     lane;
  logic       [        PAGE_W-1:0]                     next_addr;
  logic                                                burst_end;
  logic                                                line_end;
  logic       [        PAGE_W-1:0]                     held_next_addr;
  logic                                                held_burst_end;
  logic                                                held_line_end;
  logic                                                to_first;
  logic       [        SLOT_W-1:0]                     follow;
  logic       [     RRB_LINES-1:0]                     successor;
  logic       [     RRB_LINES-1:0]                     end_candidates;
  logic                                                end_found;
  logic       [        SLOT_W-1:0]                     end_index;
  logic                                                idle_found;
  logic       [        SLOT_W-1:0]                     idle_index;
  logic                                                arrival_start;
  logic                                                fresh;
  logic                                                fresh_ends;

  // Slot state padded to every value of a slot index. Slots past the last one read as zero, so
  // simulation and the netlist agree there.
  logic       [     SLOT_SPAN-1:0]                     filled_span;
  logic       [     SLOT_SPAN-1:0]                     head_flag_span;
  logic       [     SLOT_SPAN-1:0]                     held_span;
  logic       [     SLOT_SPAN-1:0]                     successor_span;
  logic       [     SLOT_SPAN-1:0]                     link_valid_span;
  logic       [     SLOT_SPAN-1:0][        SLOT_W-1:0] link_span;
  read_desc_t [     SLOT_SPAN-1:0]                     desc_span;
  logic       [     SLOT_SPAN-1:0]                     first_ends_span;
  logic       [     SLOT_SPAN-1:0][        PAGE_W-1:0] second_addr_span;
  logic       [     SLOT_SPAN-1:0]                     second_ends_span;
  logic       [     SLOT_SPAN-1:0]                     second_back_span;
  logic       [     SLOT_SPAN-1:0]                     revisit_span;
  logic       [     SLOT_SPAN-1:0][BEATS_PER_LINE-1:0] beat_err_span;
  resp_e      [     SLOT_SPAN-1:0]                     resp_span;

  assign filled_span = SLOT_SPAN'(filled);
  assign head_flag_span = SLOT_SPAN'(head_flag);
  assign held_span = SLOT_SPAN'(held);
  assign successor_span = SLOT_SPAN'(successor);
  assign link_valid_span = SLOT_SPAN'(link_valid);
  assign link_span = $bits(link_span)'(link);
  assign desc_span = $bits(desc_span)'(desc);
  assign first_ends_span = SLOT_SPAN'(first_ends);
  assign second_addr_span = $bits(second_addr_span)'(second_addr);
  assign second_ends_span = SLOT_SPAN'(second_ends);
  assign second_back_span = SLOT_SPAN'(second_back);
  assign revisit_span = SLOT_SPAN'(revisit);
  assign beat_err_span = $bits(beat_err_span)'(beat_err);
  always_comb begin
    resp_span = '{default: RESP_OKAY};
    resp_span[RRB_LINES-1:0] = resp;
  end

  // An idle generator takes a buffered head first and otherwise sends the first beat of a line
  // straight from the bank response, which keeps the hit latency at eight cycles.
  assign held = hold_valid ? (RRB_LINES'(1) << hold_slot) : '0;
  assign idle_arrival = state_q == R_IDLE && !idle_found && fill && head_flag_span[fill_index]
      && !held_span[fill_index];
  assign wait_arrival = state_q == R_WAIT && fill && fill_index == context_q.slot;
  assign bypass = idle_arrival || wait_arrival;
  assign line_ready = bypass || state_q == R_LOAD || state_q == R_HELD;
  assign emit = line_ready && beat_ready;

  assign context_now = idle_arrival ? start_context(
      desc_span[fill_index], fill_index, revisit_span[fill_index]
  ) : context_q;

  // beat contents
  always_comb begin
    if (bypass) begin
      source_line = fill_data;
      source_err  = fill_beat_err;
      source_resp = fill_resp;
    end else begin
      source_line = (state_q == R_LOAD) ? read_data : line_q;
      source_err  = beat_err_span[context_now.slot];
      source_resp = resp_span[context_now.slot];
    end
  end

  assign lane = context_now.addr[OFFSET_W-1:OFFSET_W-BEAT_W];
  assign beat_valid = emit;
  always_comb begin
    beat.id   = context_now.id;
    beat.last = context_now.left == '0;
    if (context_now.part_err) begin
      beat.data = '0;
      beat.resp = RESP_SLVERR;
    end else begin
      beat.data = source_line[lane*AXI_DATA_W+:AXI_DATA_W];
      beat.resp = beat_resp(source_err[lane], source_resp);
    end
  end

  // Position after this beat. The read of the next line starts in the cycle of the last beat, so
  // it is worked out from the registered burst, and for a first beat sent straight from a bank
  // response from what the splitter stored with the slot.
  assign held_next_addr = PAGE_W'(next_beat_addr(
      ADDR_W'(context_q.addr), context_q.size, context_q.len, context_q.burst
  ));
  assign next_addr = idle_arrival ? second_addr_span[fill_index] : held_next_addr;
  assign burst_end = idle_arrival ? desc_span[fill_index].len == '0 : held_burst_end;
  assign line_end = idle_arrival ? first_ends_span[fill_index] : held_line_end;

  assign held_burst_end = context_q.left == '0;
  assign held_line_end = context_q.ends_line;
  assign to_first = context_q.returns_first;
  assign follow = link_span[context_q.slot];

  // next burst: heads of other IDs, or the next burst of this ID behind the slot leaving now
  assign successor = (!context_q.back_first && link_valid_span[context_q.slot])
      ? (RRB_LINES'(1) << follow) : '0;
  assign end_candidates = ((head_flag & ~(context_q.back_first ? '0
      : (RRB_LINES'(1) << context_q.slot))) | successor) & filled & ~held;
  assign arrival_start = fill && !held_span[fill_index] && (successor_span[fill_index]
      || (head_flag_span[fill_index] && (context_q.back_first || fill_index != context_q.slot)));

  sbk_port_pick #(
      .WIDTH(RRB_LINES)
  ) u_end_pick (
      .request(end_candidates),
      .start  (start_ptr_q),
      .found  (end_found),
      .index  (end_index)
  );

  sbk_port_pick #(
      .WIDTH(RRB_LINES)
  ) u_idle_pick (
      .request(head_flag & filled & ~held),
      .start  (start_ptr_q),
      .found  (idle_found),
      .index  (idle_index)
  );

  // The macros want the read address early, so it comes from registered state alone and the bank
  // response only decides whether the read happens.
  always_comb begin
    if (state_q == R_IDLE) begin
      read_index = idle_index;
    end else if (state_q == R_WAIT && filled_span[context_q.slot]) begin
      read_index = context_q.slot;
    end else if (!held_burst_end) begin
      read_index = to_first ? context_q.first_slot : follow;
    end else begin
      read_index = end_index;
    end
  end

  always_comb begin
    state_d = state_q;
    context_step = context_q;
    start_value = context_q;
    line_d = line_q;
    start_ptr_d = start_ptr_q;
    pop = 1'b0;
    pop_index = context_now.slot;
    pop_id = context_now.id;
    free = 1'b0;
    free_index = context_now.slot;
    read = 1'b0;
    fresh = 1'b0;
    fresh_ends = 1'b0;

    // keep a line that arrives this cycle for its later beats
    if (bypass) begin
      line_d = fill_data;
    end else if (state_q == R_LOAD) begin
      line_d = read_data;
    end

    case (state_q)
      R_IDLE: begin
        if (idle_found) begin
          start_value = start_context(desc_span[idle_index], idle_index, revisit_span[idle_index]);
          fresh = 1'b1;
          fresh_ends = first_ends_span[idle_index];
          start_ptr_d = (idle_index == SLOT_W'(RRB_LINES - 1)) ? '0 : idle_index + 1'b1;
          read = 1'b1;
          state_d = R_LOAD;
        end else if (idle_arrival && !beat_ready) begin
          start_value = context_now;
          fresh = 1'b1;
          fresh_ends = first_ends_span[fill_index];
          state_d = R_HELD;
        end
      end
      R_WAIT: begin
        if (wait_arrival && !beat_ready) begin
          state_d = R_HELD;
        end else if (filled_span[context_q.slot]) begin
          read = 1'b1;
          state_d = R_LOAD;
        end
      end
      R_NOSLOT: begin
        if (id_nonempty[context_q.id]) begin
          context_step.slot = id_head[context_q.id];
          state_d = R_WAIT;
        end
      end
      R_LOAD: begin
        if (!beat_ready) begin
          state_d = R_HELD;
        end
      end
      default: ;
    endcase

    // advance after a beat
    if (emit) begin
      context_step = context_now;
      context_step.addr = next_addr;
      context_step.left = context_now.left - 1'b1;
      state_d = R_HELD;
      if (line_end) begin
        pop = !context_now.back_first;
        free = !(context_now.revisit && context_now.in_first);
        context_step.in_first = 1'b0;
      end
    end

    // A first beat sent straight from an idle generator starts no read in the same cycle, so the
    // next line of its burst, or the next burst, is taken up one cycle later.
    if (emit && idle_arrival && line_end) begin
      if (burst_end) begin
        state_d = R_IDLE;
      end else if (link_valid_span[fill_index]) begin
        context_step.slot = link_span[fill_index];
        state_d = R_WAIT;
      end else begin
        state_d = R_NOSLOT;
      end
    end

    if (emit && !idle_arrival && held_line_end) begin
      if (!held_burst_end) begin
        if (to_first) begin
          context_step.slot = context_q.first_slot;
          context_step.back_first = 1'b1;
          read = 1'b1;
          state_d = R_LOAD;
        end else if (!link_valid_span[context_q.slot]) begin
          state_d = R_NOSLOT;
        end else begin
          context_step.slot = follow;
          if (filled_span[follow]) begin
            read = 1'b1;
            state_d = R_LOAD;
          end else if (fill && fill_index == follow) begin
            line_d  = fill_data;
            state_d = R_HELD;
          end else begin
            state_d = R_WAIT;
          end
        end
      end else if (end_found) begin
        start_value = start_context(desc_span[end_index], end_index, revisit_span[end_index]);
        fresh = 1'b1;
        fresh_ends = first_ends_span[end_index];
        start_ptr_d = (end_index == SLOT_W'(RRB_LINES - 1)) ? '0 : end_index + 1'b1;
        read = 1'b1;
        state_d = R_LOAD;
      end else if (arrival_start) begin
        start_value = start_context(desc_span[fill_index], fill_index, revisit_span[fill_index]);
        fresh = 1'b1;
        fresh_ends = first_ends_span[fill_index];
        line_d = fill_data;
        state_d = R_HELD;
      end else begin
        state_d = R_IDLE;
      end
    end
  end

  // A burst that starts takes the first-beat line end that the splitter stored with its slot, and
  // is in its first line, so it cannot be about to return to it.
  always_comb begin
    fresh_context = start_value;
    fresh_context.ends_line = fresh_ends;
    fresh_context.returns_first = 1'b0;
  end

  // The flags of a continuing burst are worked out from the registered position alone. After a
  // first beat sent straight from the bank response they come with the slot.
  always_comb begin
    held_step = context_q;
    if (emit) begin
      held_step.addr = held_next_addr;
      held_step.left = context_q.left - 1'b1;
      if (held_line_end) held_step.in_first = 1'b0;
    end
    held_flags   = with_line_flags(held_step);
    next_context = context_step;
    if (fresh) begin
      next_context = fresh_context;
    end else if (emit && idle_arrival) begin
      next_context.ends_line = second_ends_span[fill_index];
      next_context.returns_first = second_back_span[fill_index];
    end else begin
      next_context.ends_line = held_flags.ends_line;
      next_context.returns_first = held_flags.returns_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= R_IDLE;
      context_q   <= '0;
      start_ptr_q <= '0;
    end else begin
      state_q     <= state_d;
      context_q   <= next_context;
      start_ptr_q <= start_ptr_d;
    end
  end

  always_ff @(posedge clk) begin
    line_q <= line_d;
  end

endmodule
