module sbk_mshr_entry
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation and merge at D
    input logic                           alloc,
    input logic                           merge,
    input logic                           alloc_preload,
    input logic                           alloc_prefetch,
    input logic         [LINE_ADDR_W-1:0] alloc_line,
    input logic         [     PART_W-1:0] alloc_part,
    input line_source_e                   alloc_source,
    input logic         [       EB_W-1:0] alloc_eb_idx,
    input mshr_target_t                   target,
    input logic         [     LINE_W-1:0] wdata,
    input logic         [ LINE_BYTES-1:0] wstrb,

    // fill pass at D
    input logic pass_done,
    input logic pass_bypass,

    // line arrival
    input logic                      ar_done,
    input logic                      beat,
    input logic [    AXI_DATA_W-1:0] beat_data,
    input logic                      beat_last,
    input logic                      beat_err,
    input logic [               1:0] beat_poison,
    input logic                      forward,
    input logic [        LINE_W-1:0] forward_data,
    input logic [WORDS_PER_LINE-1:0] forward_poison,
    input logic                      eb_busy,

    // response emission
    input logic emit,

    // state
    output mshr_state_e                       state,
    output logic         [   LINE_ADDR_W-1:0] line,
    output logic         [        PART_W-1:0] part,
    output logic         [          EB_W-1:0] eb_idx,
    output logic                              preload,
    output logic                              prefetch,
    output logic                              visible,
    output logic                              has_read,
    output logic                              has_write,
    output logic                              full,
    output logic         [        LINE_W-1:0] data,
    output logic         [    LINE_BYTES-1:0] wr_bytes,
    output logic         [WORDS_PER_LINE-1:0] poison,
    output logic                              failed,
    output mshr_target_t [   MAX_TARGETS-1:0] targets,
    output logic         [   MAX_TARGETS-1:0] target_valid,
    output mshr_target_t                      emit_target,
    output logic                              emit_last,
    output logic                              leaving,
    output logic                              pass_ends_bypass,
    output logic                              pass_ends_install,
    output logic                              fill_failed
);

  localparam int unsigned COUNT_W = TARGET_W + 1;
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned WORDS_PER_BEAT = WORDS_PER_LINE / BEATS_PER_LINE;

  mshr_state_e                       state_q;
  logic         [   LINE_ADDR_W-1:0] line_q;
  logic         [        PART_W-1:0] part_q;
  logic         [          EB_W-1:0] eb_idx_q;
  logic         [        LINE_W-1:0] data_q;
  logic         [    LINE_BYTES-1:0] wr_bytes_q;
  logic         [WORDS_PER_LINE-1:0] poison_q;
  logic                              failed_q;
  logic                              has_read_q;
  logic                              has_write_q;
  logic                              preload_q;
  logic                              prefetch_q;
  logic         [       COUNT_W-1:0] count_q;
  logic         [       COUNT_W-1:0] writes_q;
  logic         [      TARGET_W-1:0] next_q;
  logic         [        BEAT_W-1:0] beat_q;
  mshr_slot_t   [   MAX_TARGETS-1:0] targets_q;

  logic                              add;
  logic                              no_target;
  logic                              add_target;
  logic         [    LINE_BYTES-1:0] add_bytes;
  logic                              failed_now;
  logic                              fill_dropped;
  logic         [       COUNT_W-1:0] first_emit;

  // a preload or a prefetch allocates with no target
  assign add        = alloc || merge;
  assign no_target  = alloc_preload || alloc_prefetch;
  assign add_target = (alloc && !no_target) || merge;
  assign add_bytes  = (add && target.is_write) ? wstrb : '0;
  assign failed_now = failed_q || beat_err;
  assign first_emit = pass_bypass ? writes_q : '0;

  // A prefetch whose fill fails frees at once, unless a demand merges in that very cycle.
  assign fill_dropped = beat && beat_last && failed_now && prefetch_q && !merge;

  // Writes act on the line in merge order. A word written whole by one target is good for every
  // later write, so each target keeps only the words it leaves open to the fill's poison.
  logic [WORDS_PER_LINE-1:0]                     whole_q;
  logic [WORDS_PER_LINE-1:0]                     add_whole;
  logic [WORDS_PER_LINE-1:0]                     add_partial;
  logic [   MAX_TARGETS-1:0][WORDS_PER_LINE-1:0] partial_q;

  assign add_whole   = full_words(add_bytes);
  assign add_partial = touched_words(add_bytes) & ~add_whole & (alloc ? '1 : ~whole_q);

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= MS_IDLE;
    end else if (alloc) begin
      case (alloc_source)
        SRC_LINE_NONE:    state_q <= MS_PASS;
        SRC_LINE_FORWARD: state_q <= MS_FWD_WAIT;
        SRC_LINE_WAIT_EB: state_q <= MS_WAIT_EB;
        default:          state_q <= MS_FILL_REQ;
      endcase
    end else begin
      case (state_q)
        MS_WAIT_EB:  if (!eb_busy) state_q <= MS_FILL_REQ;
        MS_FILL_REQ: if (ar_done) state_q <= MS_FILL_WAIT;
        MS_FILL_WAIT: begin
          // A failed preload still makes its pass, which reports the failure.
          if (fill_dropped) begin
            state_q <= MS_IDLE;
          end else if (beat && beat_last) begin
            state_q <= (failed_now && !preload_q) ? MS_RESPOND : MS_PASS;
          end
        end
        MS_FWD_WAIT: if (forward) state_q <= MS_PASS;
        MS_PASS: begin
          if (pass_done) state_q <= (first_emit == count_q) ? MS_IDLE : MS_RESPOND;
        end
        MS_RESPOND:  if (emit && emit_last) state_q <= MS_IDLE;
        default:     state_q <= MS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preload_q <= 1'b0;
    end else if (alloc) begin
      preload_q <= alloc_preload;
    end
  end

  // the first demand merge makes a prefetch entry a demand entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_q <= 1'b0;
    end else if (alloc) begin
      prefetch_q <= alloc_prefetch;
    end else if (merge) begin
      prefetch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      writes_q    <= '0;
      has_read_q  <= 1'b0;
      has_write_q <= 1'b0;
      failed_q    <= 1'b0;
      next_q      <= '0;
      beat_q      <= '0;
    end else if (alloc) begin
      count_q     <= COUNT_W'(!no_target);
      writes_q    <= COUNT_W'(target.is_write && !no_target);
      has_read_q  <= !target.is_write && !no_target;
      has_write_q <= target.is_write && !no_target;
      failed_q    <= 1'b0;
      next_q      <= '0;
      beat_q      <= '0;
    end else begin
      if (merge) begin
        count_q     <= count_q + 1'b1;
        writes_q    <= writes_q + COUNT_W'(target.is_write);
        has_read_q  <= has_read_q || !target.is_write;
        has_write_q <= has_write_q || target.is_write;
      end
      if (beat) begin
        beat_q   <= beat_q + 1'b1;
        failed_q <= failed_now;
      end
      if (pass_done) next_q <= TARGET_W'(first_emit);
      if (emit) next_q <= next_q + 1'b1;
    end
  end

  // line, owner and targets
  mshr_slot_t stored_target;

  assign stored_target.is_write = target.is_write;
  assign stored_target.port     = target.port;
  assign stored_target.rtag     = target.rtag;
  assign stored_target.exokay   = target.resp == RESP_EXOKAY;

  always_ff @(posedge clk) begin
    if (alloc) begin
      line_q   <= alloc_line;
      part_q   <= alloc_part;
      eb_idx_q <= alloc_eb_idx;
    end
    if (add_target) begin
      targets_q[alloc?'0 : count_q[TARGET_W-1:0]] <= stored_target;
      partial_q[alloc?'0 : count_q[TARGET_W-1:0]] <= add_partial;
    end
  end

  // Written bytes always win over fetched or forwarded bytes.
  always_ff @(posedge clk) begin
    if (alloc) begin
      wr_bytes_q <= add_bytes;
      whole_q    <= add_whole;
      poison_q   <= '0;
    end else begin
      wr_bytes_q <= wr_bytes_q | add_bytes;
      whole_q    <= whole_q | add_whole;
      if (beat) poison_q[beat_q*WORDS_PER_BEAT+:WORDS_PER_BEAT] <= beat_poison;
      if (forward) poison_q <= forward_poison;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (add_bytes[i]) begin
        data_q[i*8+:8] <= wdata[i*8+:8];
      end else if (!alloc && !wr_bytes_q[i]) begin
        if (forward) begin
          data_q[i*8+:8] <= forward_data[i*8+:8];
        end else if (beat && i / BEAT_BYTES == int'(beat_q)) begin
          data_q[i*8+:8] <= beat_data[(i%BEAT_BYTES)*8+:8];
        end
      end
    end
  end

  // outputs
  assign state     = state_q;
  assign line      = line_q;
  assign part      = part_q;
  assign eb_idx    = eb_idx_q;
  assign preload   = preload_q;
  assign prefetch  = prefetch_q && state_q != MS_IDLE;
  assign visible   = state_q inside {MS_WAIT_EB, MS_FILL_REQ, MS_FILL_WAIT, MS_FWD_WAIT, MS_PASS};
  assign has_read  = has_read_q;
  assign has_write = has_write_q;
  assign full      = count_q == COUNT_W'(MAX_TARGETS);
  assign data      = data_q;
  assign wr_bytes  = wr_bytes_q;
  assign poison    = poison_q & ~whole_q;
  assign failed    = failed_q;

  // a partial write into a word that the line brought poisoned fails
  always_comb begin
    for (int i = 0; i < MAX_TARGETS; i++) begin
      targets[i].is_write = targets_q[i].is_write;
      targets[i].port     = targets_q[i].port;
      targets[i].rtag     = targets_q[i].rtag;
      targets[i].resp     = targets_q[i].exokay ? RESP_EXOKAY : RESP_OKAY;
      if (targets_q[i].is_write && |(partial_q[i] & poison_q)) targets[i].resp = RESP_SLVERR;
    end
  end

  always_comb begin
    for (int i = 0; i < MAX_TARGETS; i++) begin
      target_valid[i] = COUNT_W'(i) < count_q;
    end
  end

  assign emit_target = targets[next_q];
  assign emit_last   = COUNT_W'(next_q) + 1'b1 == count_q;

  // The entry goes idle at the next edge unless it is allocated again. A pass that leaves no
  // target to answer is given for either kind of pass, because the pass itself is decided late.
  always_comb begin
    case (state_q)
      MS_IDLE, MS_WAIT_EB, MS_FILL_REQ, MS_FWD_WAIT, MS_PASS: leaving = 1'b0;
      MS_FILL_WAIT: leaving = fill_dropped;
      MS_RESPOND: leaving = emit && emit_last;
      default: leaving = 1'b1;
    endcase
  end

  assign pass_ends_bypass = state_q == MS_PASS && writes_q == count_q;
  assign pass_ends_install = state_q == MS_PASS && count_q == '0;

  assign fill_failed = beat && beat_last && failed_now && !fill_dropped;

endmodule
