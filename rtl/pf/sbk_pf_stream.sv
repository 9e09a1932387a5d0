module sbk_pf_stream
  import sbk_pkg::*;
  import sbk_pf_pkg::*;
#(
    parameter  int unsigned PF_STREAMS = 8,
    localparam int unsigned ENTRY_W    = $clog2(PF_STREAMS),
    localparam int unsigned RANK_W     = $clog2(PF_STREAMS)
) (
    input logic clk,
    input logic rst_n,

    // registered training record of the port
    input sbk_pf_train_t train,

    input logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level,

    // the candidate buffer held fewer than two lines at the start of the cycle
    input logic room,

    output logic              trigger,
    output logic [PART_W-1:0] trigger_part,

    output logic         send,
    output sbk_pf_cand_t send_cand
);

  localparam logic [RANK_W-1:0] OLDEST = RANK_W'(PF_STREAMS - 1);
  localparam logic [PF_CONF_W-1:0] FULL_CONF = '1;
  localparam logic [PF_CONF_W-1:0] TRIGGER_CONF = PF_CONF_W'(2);
  localparam int unsigned LEVEL_SLOTS = 2 ** PF_LEVEL_W;

  // lines still owed by the last trigger, from pos + stride on
  typedef struct packed {
    logic                   valid;
    logic [ENTRY_W-1:0]     entry;
    logic [PF_INDEX_W-1:0]  pos;
    logic [PF_DEGREE_W-1:0] left;
    logic [PF_INDEX_W-1:0]  limit;
  } owed_t;

  sbk_pf_entry_t [PF_STREAMS-1:0] entry_q;
  logic [PF_STREAMS-1:0][RANK_W-1:0] rank_q;
  owed_t owed_q;

  // A line is usable when it lies in the page and not beyond the limit, which is clipped to the
  // page so that the owed list keeps only six bits of it.
  function automatic logic line_ok(input logic signed [PF_POS_W-1:0] line,
                                   input logic [PF_INDEX_W-1:0] limit,
                                   input logic [PF_STRIDE_W-1:0] stride);
    logic in_page;
    in_page = line[PF_POS_W-1:PF_INDEX_W] == '0;
    if (stride[PF_STRIDE_W-1]) begin
      return in_page && line[PF_INDEX_W-1:0] >= limit;
    end
    return in_page && line[PF_INDEX_W-1:0] <= limit;
  endfunction

  function automatic logic [PF_INDEX_W-1:0] clip_limit(input logic signed [PF_LIMIT_W-1:0] limit);
    if (limit < 0) begin
      return '0;
    end else if (limit > PF_LIMIT_W'(PF_PAGE_LINES - 1)) begin
      return '1;
    end
    return limit[PF_INDEX_W-1:0];
  endfunction

  // Whether below + 1 equals above, without an increment. The two differ exactly in a run of low
  // bits, in which below holds ones under a zero at the top of the run.
  function automatic logic next_page(input logic [PF_PAGE_W-1:0] below,
                                     input logic [PF_PAGE_W-1:0] above);
    logic [PF_PAGE_W:0] differ;
    logic               fits;
    differ = {1'b0, below ^ above};
    fits   = differ[0];
    for (int bit_index = 0; bit_index < PF_PAGE_W; bit_index++) begin
      if (differ[bit_index]) begin
        fits = fits && below[bit_index] == differ[bit_index+1];
      end else begin
        fits = fits && !differ[bit_index+1];
      end
    end
    return fits;
  endfunction

  function automatic logic signed [PF_POS_W-1:0] position(input logic [PF_INDEX_W-1:0] index);
    return $signed({2'b00, index});
  endfunction

  function automatic logic signed [PF_POS_W-1:0] step(input logic [PF_STRIDE_W-1:0] stride);
    return PF_POS_W'($signed(stride));
  endfunction

  // access
  logic [ PF_PAGE_W-1:0] page;
  logic [PF_INDEX_W-1:0] index;
  logic [PF_LEVEL_W-1:0] trigger_level;

  assign page          = train.line[LINE_ADDR_W-1:PF_INDEX_W];
  assign index         = train.line[PF_INDEX_W-1:0];
  assign trigger_level = level[train.part];

  // per entry, all from registers
  logic [PF_STREAMS-1:0] match;
  logic [PF_STREAMS-1:0] takeover;
  logic [PF_STREAMS-1:0] same_line;
  logic [PF_STREAMS-1:0] same_stride;
  logic [PF_STREAMS-1:0][PF_STRIDE_W-1:0] delta;
  logic [PF_STREAMS-1:0][PF_CONF_W-1:0] conf_up;
  logic [PF_STREAMS-1:0][PF_INDEX_W-1:0] base;
  logic [PF_STREAMS-1:0][PF_POS_W-1:0] first;
  logic [PF_STREAMS-1:0][PF_INDEX_W-1:0] limit;
  logic [PF_STREAMS-1:0] first_ok;

  for (genvar e = 0; e < PF_STREAMS; e++) begin : g_entry
    logic signed [   PF_POS_W-1:0]                 next_pos;
    logic                                          part_equal;
    logic                                          beyond;
    logic                                          ran_up;
    logic                                          ran_down;
    logic signed [   PF_POS_W-1:0]                 first_from_index;
    logic signed [   PF_POS_W-1:0]                 first_from_furthest;
    logic        [LEVEL_SLOTS-1:0][PF_INDEX_W-1:0] limit_at;
    logic        [LEVEL_SLOTS-1:0]                 furthest_within;
    logic        [PF_STRIDE_W-1:0]                 ahead;
    logic                                          from_furthest;
    logic                                          in_limit;

    assign part_equal = entry_q[e].valid && entry_q[e].part == train.part;
    assign match[e] = train.valid && part_equal && entry_q[e].page == page;

    // takeover: the stream ran off its page onto this one
    assign next_pos = position(entry_q[e].last) + step(entry_q[e].stride);
    assign ran_up = next_pos[PF_POS_W-1:PF_INDEX_W] == 2'b01 && next_page(entry_q[e].page, page);
    assign ran_down = next_pos[PF_POS_W-1] && next_page(page, entry_q[e].page);
    assign takeover[e] = train.valid && part_equal && entry_q[e].stride != '0 &&
        next_pos[PF_INDEX_W-1:0] == index && (ran_up || ran_down);

    // training
    // i - last lies within -63 to 63, so seven bits hold it. It equals the stride exactly when
    // last + stride is the access's index, which needs no subtraction.
    assign delta[e] = {1'b0, index} - {1'b0, entry_q[e].last};
    assign same_line[e] = index == entry_q[e].last;
    assign same_stride[e] = next_pos[PF_POS_W-1:PF_INDEX_W] == '0 &&
        next_pos[PF_INDEX_W-1:0] == index;
    assign conf_up[e] = (entry_q[e].conf == FULL_CONF) ? FULL_CONF : entry_q[e].conf + 1'b1;

    // first line and limit, for a match and for a takeover
    // Both first lines and the limit of every level are formed from the registers, and the
    // level and the comparison only select among them. The first line from the index always lies
    // within the limit. The one from the furthest index does when furthest - index is no further
    // than stride x (D + G - 2), which needs no sum with the index.
    assign ahead = {1'b0, entry_q[e].furthest} - {1'b0, index};
    assign beyond = entry_q[e].stride[PF_STRIDE_W-1] ? ahead[PF_STRIDE_W-1] :
        !ahead[PF_STRIDE_W-1] && ahead != '0;
    assign from_furthest = match[e] && beyond;
    assign base[e] = from_furthest ? entry_q[e].furthest : index;
    assign first_from_index = position(index) + step(entry_q[e].stride);
    assign first_from_furthest = position(entry_q[e].furthest) + step(entry_q[e].stride);
    assign first[e] = from_furthest ? first_from_furthest : first_from_index;

    for (genvar level_index = 1; level_index < PF_LEVELS; level_index++) begin : g_level
      logic signed [PF_LIMIT_W-1:0] past_first;

      assign limit_at[level_index] = clip_limit(
          PF_LIMIT_W'(position(index)) + pf_reach(entry_q[e].stride, PF_LEVEL_W'(level_index))
      );
      assign past_first = pf_reach_past_first(entry_q[e].stride, PF_LEVEL_W'(level_index));
      assign furthest_within[level_index] = entry_q[e].stride[PF_STRIDE_W-1] ? PF_LIMIT_W'($signed(
          ahead
      )) >= past_first : PF_LIMIT_W'($signed(
          ahead
      )) <= past_first;
    end

    // Level 0 and the levels above 4, which the throttle never loads, fill the arrays up to a
    // power of two with 0, so that the read at any level stays inside them.
    assign limit_at[0]        = '0;
    assign furthest_within[0] = 1'b0;
    for (genvar level_index = PF_LEVELS; level_index < LEVEL_SLOTS; level_index++) begin : g_unused
      assign limit_at[level_index]        = '0;
      assign furthest_within[level_index] = 1'b0;
    end

    assign limit[e] = limit_at[trigger_level];
    assign in_limit = !from_furthest || furthest_within[trigger_level];
    assign first_ok[e] = first[e][PF_POS_W-1:PF_INDEX_W] == '0 && in_limit;
  end

  // choice of entry
  logic [PF_STREAMS-1:0] invalid;
  logic [PF_STREAMS-1:0] oldest;
  logic [PF_STREAMS-1:0] first_takeover;
  logic [PF_STREAMS-1:0] first_invalid;
  logic [PF_STREAMS-1:0] trained;
  logic                  any_match;
  logic                  any_takeover;

  always_comb begin
    for (int e = 0; e < PF_STREAMS; e++) begin
      invalid[e] = !entry_q[e].valid;
      oldest[e]  = rank_q[e] == OLDEST;
    end
    first_takeover = takeover & (~takeover + 1'b1);
    first_invalid  = invalid & (~invalid + 1'b1);
    any_match      = |match;
    any_takeover   = |takeover;
    if (!train.valid) begin
      trained = '0;
    end else if (any_match) begin
      trained = match;
    end else if (any_takeover) begin
      trained = first_takeover;
    end else if (|invalid) begin
      trained = first_invalid;
    end else begin
      trained = oldest;
    end
  end

  // trigger and its list, selected by the one-hot trigger
  logic [PF_STREAMS-1:0] triggers;
  logic [ENTRY_W-1:0] trigger_entry;
  logic [PF_INDEX_W-1:0] trigger_base;
  logic [PF_POS_W-1:0] trigger_first;
  logic [PF_INDEX_W-1:0] trigger_limit;
  logic trigger_first_ok;
  logic [RANK_W-1:0] trained_rank;

  always_comb begin
    trigger_entry    = '0;
    trigger_base     = '0;
    trigger_first    = '0;
    trigger_limit    = '0;
    trigger_first_ok = 1'b0;
    trained_rank     = '0;
    for (int e = 0; e < PF_STREAMS; e++) begin
      if (match[e]) begin
        triggers[e] = same_line[e] ? entry_q[e].conf >= TRIGGER_CONF :
            same_stride[e] && conf_up[e] >= TRIGGER_CONF;
      end else begin
        triggers[e] = !any_match && first_takeover[e] && conf_up[e] >= TRIGGER_CONF;
      end
      if (triggers[e]) begin
        trigger_entry    = trigger_entry | ENTRY_W'(e);
        trigger_base     = trigger_base | base[e];
        trigger_first    = trigger_first | first[e];
        trigger_limit    = trigger_limit | limit[e];
        trigger_first_ok = trigger_first_ok | first_ok[e];
      end
      if (trained[e]) begin
        trained_rank = trained_rank | rank_q[e];
      end
    end
  end

  assign trigger      = |triggers;
  assign trigger_part = train.part;

  // sending
  // A trigger at a level above 0 starts a new list. Otherwise the owed list goes on unless this
  // cycle's training touched its entry. Each entry forms its own send flag, so that the table
  // update does not wait for the selected list.
  logic                          level_on;
  logic                          fire;
  logic        [ PF_STREAMS-1:0] fire_send;
  logic                          owed_ended;
  logic                          owed_send;
  logic        [ PF_STREAMS-1:0] owed_from;
  logic        [PF_STRIDE_W-1:0] owed_stride;
  logic        [  PF_PAGE_W-1:0] owed_page;
  logic        [     PART_W-1:0] owed_part;
  logic signed [   PF_POS_W-1:0] owed_line;
  logic                          owed_ok;
  logic        [PF_DEGREE_W-1:0] degree;
  owed_t                         owed_next;

  assign level_on    = trigger_level != '0;
  assign fire        = trigger && level_on;
  assign fire_send   = (level_on && room) ? triggers & first_ok : '0;
  assign owed_from   = PF_STREAMS'(1) << owed_q.entry;
  assign owed_ended  = |(trained & owed_from);
  assign owed_stride = entry_q[owed_q.entry].stride;
  assign owed_page   = entry_q[owed_q.entry].page;
  assign owed_part   = entry_q[owed_q.entry].part;
  assign owed_line   = position(owed_q.pos) + step(owed_stride);
  assign owed_ok     = line_ok(owed_line, owed_q.limit, owed_stride);
  assign owed_send   = owed_q.valid && !fire && !owed_ended && owed_ok && room;
  assign send        = |fire_send || owed_send;
  assign degree      = pf_degree(trigger_level);

  always_comb begin
    send_cand = '0;
    if (fire) begin
      send_cand.line = {page, trigger_first[PF_INDEX_W-1:0]};
      send_cand.part = train.part;
    end else begin
      send_cand.line = {owed_page, owed_line[PF_INDEX_W-1:0]};
      send_cand.part = owed_part;
    end
  end

  always_comb begin
    owed_next = owed_q;
    if (fire) begin
      owed_next.entry = trigger_entry;
      owed_next.limit = trigger_limit;
      if (|fire_send) begin
        owed_next.valid = degree > PF_DEGREE_W'(1);
        owed_next.pos   = trigger_first[PF_INDEX_W-1:0];
        owed_next.left  = degree - 1'b1;
      end else begin
        owed_next.valid = trigger_first_ok;
        owed_next.pos   = trigger_base;
        owed_next.left  = degree;
      end
    end else if (owed_q.valid && (owed_ended || !owed_ok)) begin
      owed_next.valid = 1'b0;
    end else if (owed_send) begin
      owed_next.valid = owed_q.left > PF_DEGREE_W'(1);
      owed_next.pos   = owed_line[PF_INDEX_W-1:0];
      owed_next.left  = owed_q.left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_next;
    end
  end

  // table update
  logic [PF_STREAMS-1:0] sent_from;

  assign sent_from = fire_send | (owed_send ? owed_from : '0);

  for (genvar e = 0; e < PF_STREAMS; e++) begin : g_update
    sbk_pf_entry_t next_value;

    always_comb begin
      next_value = entry_q[e];
      if (trained[e]) begin
        next_value.last = index;
        if (match[e]) begin
          if (!same_line[e] && same_stride[e]) begin
            next_value.conf = conf_up[e];
          end else if (!same_line[e]) begin
            next_value.stride   = delta[e];
            next_value.conf     = '0;
            next_value.furthest = index;
          end
        end else if (any_takeover) begin
          next_value.page     = page;
          next_value.conf     = conf_up[e];
          next_value.furthest = index;
        end else begin
          next_value.valid    = 1'b1;
          next_value.page     = page;
          next_value.part     = train.part;
          next_value.stride   = '0;
          next_value.conf     = '0;
          next_value.furthest = index;
        end
      end
      if (fire_send[e]) begin
        next_value.furthest = first[e][PF_INDEX_W-1:0];
      end else if (sent_from[e]) begin
        next_value.furthest = owed_line[PF_INDEX_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[e] <= '0;
        rank_q[e]  <= RANK_W'(e);
      end else begin
        if (trained[e] || sent_from[e]) begin
          entry_q[e] <= next_value;
        end
        if (trained[e]) begin
          rank_q[e] <= '0;
        end else if (train.valid && rank_q[e] < trained_rank) begin
          rank_q[e] <= rank_q[e] + 1'b1;
        end
      end
    end
  end

endmodule
