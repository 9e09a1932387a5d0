module sbk_port_b
  import sbk_pkg::*;
  import sbk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tag for a new write burst
    output logic              tag_avail,
    output logic [WTAG_W-1:0] tag_index,

    // beats taken by the write collector
    input logic              beat_done,
    input logic              beat_first,
    input logic              beat_line,
    input logic              beat_last,
    input logic [WTAG_W-1:0] beat_tag,
    input logic [S_ID_W-1:0] burst_id,
    input logic              burst_excl,
    input logic              burst_err,

    // line write completions
    input logic               done_valid,
    input logic  [WTAG_W-1:0] done_tag,
    input resp_e              done_resp,

    // toward the B output register
    output logic    b_valid,
    input  logic    b_ready,
    output b_beat_t b
);

  logic [WRITE_TAGS-1:0]                   valid;
  logic [WRITE_TAGS-1:0][      S_ID_W-1:0] id;
  logic [WRITE_TAGS-1:0]                   excl;
  logic [WRITE_TAGS-1:0]                   err;
  logic [WRITE_TAGS-1:0]                   all_exokay;
  logic [WRITE_TAGS-1:0][LINE_COUNT_W-1:0] count;
  logic [WRITE_TAGS-1:0]                   all_sent;
  logic [WRITE_TAGS-1:0]                   dep_valid;
  logic [WRITE_TAGS-1:0][      WTAG_W-1:0] dep_tag;
  logic [WRITE_TAGS-1:0]                   is_tail;
  logic [   NUM_IDS-1:0]                   tail_valid;
  logic [   NUM_IDS-1:0][      WTAG_W-1:0] tail_tag;
  logic [    WTAG_W-1:0]                   start_ptr;

  logic [WRITE_TAGS-1:0]                   eligible;
  logic                                    pick_found;
  logic [    WTAG_W-1:0]                   pick_index;
  logic [WRITE_TAGS-1:0]                   pick_hot;
  logic [WRITE_TAGS-1:0]                   tag_hot;
  logic [WRITE_TAGS-1:0]                   send_tail;
  logic [   NUM_IDS-1:0]                   tail_clear;
  logic                                    send;
  logic                                    alloc;
  logic                                    done_err;

  // lowest free tag
  always_comb begin
    tag_index = '0;
    for (int tag = WRITE_TAGS - 1; tag >= 0; tag--) begin
      if (!valid[tag]) tag_index = WTAG_W'(tag);
    end
  end
  assign tag_avail = !(&valid);

  // A burst answers once all its lines are done and the burst before it with the same ID has
  // answered.
  always_comb begin
    for (int tag = 0; tag < WRITE_TAGS; tag++) begin
      eligible[tag] = valid[tag] && all_sent[tag] && count[tag] == '0 && !dep_valid[tag];
    end
  end

  sbk_port_pick #(
      .WIDTH(WRITE_TAGS)
  ) u_pick (
      .request(eligible),
      .start  (start_ptr),
      .found  (pick_found),
      .index  (pick_index)
  );

  assign send = pick_found && b_ready;

  for (genvar tag = 0; tag < WRITE_TAGS; tag++) begin : g_hot
    assign pick_hot[tag] = pick_index == WTAG_W'(tag);
    assign tag_hot[tag]  = tag_index == WTAG_W'(tag);
  end

  // A tail flag is kept per tag, so that a sent burst retires its ID's tail through a one-hot
  // select instead of a lookup of its ID and then of that ID's tail.
  assign send_tail = {WRITE_TAGS{send}} & pick_hot & is_tail;

  always_comb begin
    tail_clear = '0;
    for (int tag = 0; tag < WRITE_TAGS; tag++) begin
      if (send_tail[tag]) tail_clear[id[tag]] = 1'b1;
    end
  end
  assign b_valid = send;
  assign b.id = id[pick_index];
  assign b.resp = err[pick_index] ? RESP_SLVERR
      : (excl[pick_index] && all_exokay[pick_index]) ? RESP_EXOKAY : RESP_OKAY;

  assign alloc = beat_done && beat_first;

  // Completions are counted one cycle after they arrive, which keeps the response routing off the
  // count adders. A burst with a completion in this register still counts that line, so it can
  // neither answer nor free its tag before the count is updated.
  logic               done_valid_q;
  logic  [WTAG_W-1:0] done_tag_q;
  resp_e              done_resp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_tag_q  <= done_tag;
    done_resp_q <= done_resp;
  end

  assign done_err = done_resp_q == RESP_SLVERR || done_resp_q == RESP_DECERR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid      <= '0;
      dep_valid  <= '0;
      tail_valid <= '0;
      start_ptr  <= '0;
    end else begin
      if (send) begin
        valid[pick_index] <= 1'b0;
        start_ptr <= pick_index + 1'b1;
        for (int tag = 0; tag < WRITE_TAGS; tag++) begin
          if (dep_tag[tag] == pick_index) dep_valid[tag] <= 1'b0;
        end
      end
      tail_valid <= tail_valid & ~tail_clear;
      if (alloc) begin
        valid[tag_index] <= 1'b1;
        dep_valid[tag_index] <= tail_valid[burst_id] && !(send && tail_tag[burst_id] == pick_index);
        tail_valid[burst_id] <= 1'b1;
      end
    end
  end

  // line accounting
  always_ff @(posedge clk) begin
    for (int tag = 0; tag < WRITE_TAGS; tag++) begin
      if (alloc && tag_index == WTAG_W'(tag)) begin
        id[tag]         <= burst_id;
        excl[tag]       <= burst_excl;
        err[tag]        <= burst_err;
        all_exokay[tag] <= 1'b1;
        count[tag]      <= LINE_COUNT_W'(beat_line);
        all_sent[tag]   <= beat_last;
        dep_tag[tag]    <= tail_tag[burst_id];
      end else begin
        if (beat_done && beat_tag == WTAG_W'(tag)) begin
          all_sent[tag] <= all_sent[tag] || beat_last;
        end
        count[tag] <= count[tag]
            + LINE_COUNT_W'(beat_line && beat_tag == WTAG_W'(tag))
            - LINE_COUNT_W'(done_valid_q && done_tag_q == WTAG_W'(tag));
        if (done_valid_q && done_tag_q == WTAG_W'(tag)) begin
          err[tag]        <= err[tag] || done_err;
          all_exokay[tag] <= all_exokay[tag] && done_resp_q == RESP_EXOKAY;
        end
      end
    end
    if (alloc) begin
      tail_tag[burst_id] <= tag_index;
    end
  end

  // a tag is the tail of its ID until a later burst of that ID takes a tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_tail <= '0;
    end else if (alloc) begin
      for (int tag = 0; tag < WRITE_TAGS; tag++) begin
        if (tag_hot[tag]) is_tail[tag] <= 1'b1;
        else if (id[tag] == burst_id) is_tail[tag] <= 1'b0;
      end
    end
  end

endmodule
