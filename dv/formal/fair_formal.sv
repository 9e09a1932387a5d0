module fair_formal
  import sbk_pkg::*;
#(
    // 0: MSHRs and quota units, 1: eviction buffer entries, 2: the arbiter, 3: the arbiter's
    // search order, which task 2 assumes
    parameter int unsigned TASK    = 0,
    parameter int unsigned SOURCES = 7
) (
    input logic clk,

    input logic [SRC_W-1:0] tracked,

    // stage D
    input logic             d_valid,
    input logic [SRC_W-1:0] d_src_in,
    input logic             need_in,
    input logic             part_in,
    input logic             line_wait,

    // resources
    input logic                 free_unit,
    input logic                 free_part,
    input logic [MAX_PARTS-1:0] quota_free,
    input logic                 eb_alloc_hold,

    // arbiter
    input logic [   NUM_PORTS:0][WEIGHT_W-1:0] weight,
    input logic [   NUM_PORTS:0]               shared_valid,
    input logic [            1:0]              own_valid,
    input logic                                pf_valid,
    input logic                                bank_ready
);

  // MSHRs, quota units of each of two partitions, and buffer entries
  localparam int unsigned MSHRS = 3;
  localparam int unsigned QUOTA = 2;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned SHARED = NUM_PORTS + 1;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // fixed choices
  logic [SRC_W-1:0] tracked_q;
  logic [NUM_PORTS:0][WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk) begin
    tracked_q <= tracked;
    weight_q  <= weight;
  end

  always_comb begin
    assume (32'(tracked) < ((TASK >= 2) ? SHARED : SOURCES));
    if (started) assume (tracked == tracked_q);
  end

  if (TASK < 2) begin : g_order
    // resources
    logic [1:0]      mshr_free_q;
    logic [1:0][1:0] used_q;
    logic [1:0]      eb_free_q;
    logic                 mshr_free_any;
    logic [MAX_PARTS-1:0] part_full;
    logic                 eb_ready;

    assign mshr_free_any = mshr_free_q != '0;
    assign eb_ready      = eb_free_q != '0;

    always_comb begin
      part_full = '0;
      for (int p = 0; p < 2; p++) part_full[p] = 32'(used_q[p]) >= QUOTA;
    end

    // a refused source offers the same request again, as its queue rewinds to it
    logic decided;
    sbk_dres_t dres;
    logic [SOURCES-1:0] held_q;
    logic [SOURCES-1:0] held_need_q;
    logic [SOURCES-1:0] held_part_q;
    logic tr_part_q;
    logic [SRC_W-1:0] d_src;
    logic d_need;
    logic d_part;

    assign d_src  = d_src_in;
    assign d_need = held_q[d_src] ? held_need_q[d_src] : need_in;
    assign d_part = held_q[d_src] ? held_part_q[d_src] : part_in;
    assign tr_part_q = held_part_q[tracked];

    always_ff @(posedge clk) begin
      if (!started) begin
        held_q      <= '0;
        held_need_q <= '0;
        held_part_q <= '0;
      end else if (decided) begin
        held_q[d_src]      <= !dres.accept;
        held_need_q[d_src] <= d_need;
        held_part_q[d_src] <= d_part;
      end
    end

    always_comb begin
      assume (32'(d_src_in) < SOURCES);
      // fill passes hold their MSHR already (fair.fill), so they take none and wait for none
      if (TASK == 0 && d_src == SRC_FILL) assume (!d_need);
      // a preload's first cycle takes an entry only in the buffer model, and only with no outcome
      if (TASK == 0 || d_valid || !eb_ready || !u_rsv.d_eb_grant_ready || d_src_in != SRC_ENGINE) begin
        assume (!eb_alloc_hold);
      end
      // once per visit at D, and the preload is then accepted: no COMMIT makes it choose again
      if (u_rsv.took_q) begin
        assume (!eb_alloc_hold);
        if (started && d_valid && d_src_in == SRC_ENGINE) assume (!line_wait);
      end
    end

    // the real wait order
    logic                 d_mshr_free_any;
    logic [MAX_PARTS-1:0] d_part_full;
    logic                 d_eb_ready;
    logic [NUM_SOURCES-1:0] behind;
    logic                 eb_want;
    logic                 eb_done;
    logic                 take;

    sbk_bank_rsv #(
        .NUM_PARTITIONS(2)
    ) u_rsv (
        .clk             (clk),
        .rst_n           (rst_n),
        .dres            (dres),
        .dres_part       (PART_W'(d_part)),
        .d_src           (d_src),
        .mshr_free_any   (mshr_free_any),
        .mshr_part_full  (part_full),
        .eb_grant_ready  (eb_ready),
        .quota_free      (quota_free),
        .eb_alloc        (eb_alloc_hold || (take && TASK == 1)),
        .d_mshr_free_any (d_mshr_free_any),
        .d_part_full     (d_part_full),
        .d_eb_grant_ready(d_eb_ready),
        .behind          (behind),
        .eb_want         (eb_want),
        .eb_done         (eb_done)
    );

    // stage D
    assign decided = started && d_valid;

    always_comb begin
      dres        = '0;
      dres.valid  = decided;
      dres.src    = d_src;
      dres.reason = RSN_NONE;
      take        = 1'b0;
      if (decided) begin
        if (line_wait) begin
          dres.reason = RSN_LINE_BUSY;
        end else if (!d_need || (d_src == SRC_ENGINE && u_rsv.took_q)) begin
          // a preload that took its entry in its first cycle moves the line with it
          dres.accept = 1'b1;
        end else if (TASK == 0) begin
          if (d_part_full[d_part]) dres.reason = RSN_QUOTA;
          else if (!d_mshr_free_any) dres.reason = RSN_MSHR_FULL;
          else take = 1'b1;
        end else begin
          if (!d_eb_ready) dres.reason = RSN_EB_FULL;
          else take = 1'b1;
        end
        if (take) dres.accept = 1'b1;
      end
    end

    // resources: taken at D, freed by the free input; a preload's first cycle takes an entry
    logic free_mshr;
    logic free_eb;
    logic eb_take;

    assign free_mshr = TASK == 0 && free_unit && used_q[free_part] != '0;
    assign free_eb   = TASK == 1 && free_unit && 32'(eb_free_q) < ENTRIES;
    assign eb_take   = (TASK == 1 && take) || eb_alloc_hold;

    always_ff @(posedge clk) begin
      if (!started) begin
        mshr_free_q <= 2'(MSHRS);
        used_q      <= '0;
        eb_free_q   <= 2'(ENTRIES);
      end else begin
        mshr_free_q <= mshr_free_q + 2'(free_mshr) - 2'(take && TASK == 0);
        for (int p = 0; p < 2; p++) begin
          used_q[p] <= used_q[p] + 2'(take && TASK == 0 && d_part == p)
              - 2'(free_mshr && free_part == p);
        end
        eb_free_q <= eb_free_q + 2'(free_eb) - 2'(eb_take);
      end
    end

    // the tracked source's wait, as the rule states it, against the other sources of its order
    localparam int unsigned RIVALS = (TASK == 0) ? SOURCES - 2 : SOURCES - 1;

    logic       tracked_out;
    logic       waits_q;
    logic       susp_q;
    reason_e    class_q;
    logic       compete;
    logic [2:0] lost_q;

    assign tracked_out = decided && d_src == tracked;
    assign compete = (take || (eb_alloc_hold && TASK == 1)) && d_src != tracked && waits_q
        && !susp_q && (TASK == 1 || class_q == RSN_MSHR_FULL || d_part == tr_part_q
                       || quota_free[tr_part_q]);

    always_ff @(posedge clk) begin
      if (!started) begin
        waits_q   <= 1'b0;
        susp_q    <= 1'b0;
        class_q   <= RSN_NONE;
        lost_q    <= '0;
      end else begin
        if (tracked_out && dres.accept) begin
          waits_q   <= 1'b0;
          susp_q    <= 1'b0;
          lost_q    <= '0;
        end else if (tracked_out) begin
          if (dres.reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL}) begin
            waits_q <= 1'b1;
            susp_q  <= 1'b0;
            class_q <= dres.reason;
          end else begin
            susp_q <= waits_q;
          end
        end
        if (compete) lost_q <= lost_q + 1'b1;
      end
    end

    // records older than the tracked one that have not taken a unit
    logic [2:0] ahead;

    always_comb begin
      ahead = '0;
      for (int t = 0; t < SOURCES; t++) begin
        // an engine that took its entry in a preload's first cycle is no longer ahead
        if (SRC_W'(t) != tracked && u_rsv.rec_valid_q[t] && u_rsv.older[t][tracked]
            && !(SRC_W'(t) == SRC_ENGINE && u_rsv.took_q)) begin
          ahead = ahead + 1'b1;
        end
      end
    end

    // The first of the order of the source at D. A record competes for an MSHR when it waits
    // for one, or when it is the first of its quota order and its quota is free (classes of the
    // records: 0 MSHR, 1 quota, 2 buffer).
    logic [SOURCES-1:0] act;
    logic [SOURCES-1:0] qfirst;
    logic [SOURCES-1:0] mcand;
    logic               d_first;
    logic               d_mfirst;

    always_comb begin
      for (int s = 0; s < SOURCES; s++) begin
        act[s] = u_rsv.rec_valid_q[s] && !u_rsv.rec_susp_q[s];
      end
      for (int s = 0; s < SOURCES; s++) begin
        qfirst[s] = act[s];
        for (int t = 0; t < SOURCES; t++) begin
          if (t != s && act[t] && u_rsv.older[t][s] && u_rsv.rec_class_q[t] == u_rsv.rec_class_q[s]
              && (u_rsv.rec_class_q[t] != 2'd1 || u_rsv.rec_part_q[t] == u_rsv.rec_part_q[s])) begin
            qfirst[s] = 1'b0;
          end
        end
        mcand[s] = act[s] && (u_rsv.rec_class_q[s] == 2'd0
            || (u_rsv.rec_class_q[s] == 2'd1 && qfirst[s] && quota_free[u_rsv.rec_part_q[s]]));
      end
      d_first  = qfirst[d_src];
      d_mfirst = mcand[d_src];
      for (int t = 0; t < SOURCES; t++) begin
        if (SRC_W'(t) != d_src && mcand[t] && u_rsv.older[t][d_src]) d_mfirst = 1'b0;
      end
    end

    always_comb begin
      if (started) begin
        if (waits_q) assert (u_rsv.rec_valid_q[tracked]);
        if (waits_q) assert (u_rsv.rec_susp_q[tracked] == susp_q);
        if (waits_q && !susp_q) assert (32'(lost_q) + 32'(ahead) <= RIVALS);
        assert (32'(lost_q) <= RIVALS);
        if (decided && !line_wait && d_need) begin
          if (d_mfirst && mshr_free_any && !part_full[d_part]
              && (u_rsv.rec_class_q[d_src] == 2'd1 || !(|(u_rsv.first_quota[d_part] & ~(7'd1 << d_src))))) begin
            assert (dres.accept);
          end
          if (d_first && u_rsv.rec_class_q[d_src] == 2'd1 && !part_full[d_part]) begin
            assert (dres.reason != RSN_QUOTA);
          end
          if (d_first && u_rsv.rec_class_q[d_src] == 2'd2 && eb_ready) begin
            assert (dres.accept);
          end
        end
      end
    end

  end else begin : g_arb
    // weights fixed, at most 3
    always_comb begin
      for (int s = 0; s <= NUM_PORTS; s++) assume (weight[s] <= WEIGHT_W'(3));
      if (started) assume (weight == weight_q);
    end

    sbk_queue_if engine_q ();
    sbk_queue_if fill_q ();
    sbk_queue_if correct_q ();
    sbk_queue_if pf_q ();
    sbk_bank_req_if bank_req ();
    logic [NUM_PORTS-1:0] port_issue;
    logic                 fill_took_q;
    logic                 correct_took_q;

    // the bank's own requesters take at most every other cycle, as their passes are bounded
    assign engine_q.valid  = shared_valid[NUM_PORTS];
    assign engine_q.req    = '0;
    assign fill_q.valid    = own_valid[0] && !fill_took_q;
    assign fill_q.req      = '0;
    assign correct_q.valid = own_valid[1] && !correct_took_q;
    assign correct_q.req   = '0;
    assign pf_q.valid      = pf_valid;
    assign pf_q.req        = '0;
    assign bank_req.ready  = bank_ready;

    sbk_bank_arb u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_valid(shared_valid[NUM_PORTS-1:0]),
        .port_req  ('0),
        .port_issue(port_issue),
        .engine_q  (engine_q),
        .fill_q    (fill_q),
        .correct_q (correct_q),
        .pf_q      (pf_q),
        .weight    (weight),
        .bank_req  (bank_req)
    );

    logic       granted;
    logic       tracked_granted;
    logic [4:0] passed_q;
    logic [4:0] allowed;

    assign granted = started && bank_req.valid && bank_req.ready && 32'(bank_req.src) < SHARED;
    assign tracked_granted = granted && bank_req.src == tracked;

    always_ff @(posedge clk) begin
      if (!started) begin
        fill_took_q    <= 1'b0;
        correct_took_q <= 1'b0;
      end else begin
        fill_took_q    <= fill_q.issue;
        correct_took_q <= correct_q.issue;
      end
    end

    always_comb begin
      allowed = '0;
      for (int s = 0; s < SHARED; s++) begin
        if (SRC_W'(s) != tracked) allowed = allowed + ((weight[s] == '0) ? 5'd1 : 5'(weight[s]));
      end
    end

    always_ff @(posedge clk) begin
      if (!started || !shared_valid[tracked] || tracked_granted) begin
        passed_q <= '0;
      end else if (granted) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    always_comb begin
      if (started && TASK == 2) assert (passed_q <= allowed);
    end

    // The registered search order starts at the turn while it has grants left, and after it
    // otherwise. Task 3 proves this and task 2 assumes it, which spares the grant bound's proof
    // the orders that no state reaches.
    localparam int unsigned SHARED_W = $clog2(SHARED);

    function automatic logic [SHARED-1:0][SHARED-1:0] order_of(input logic [SHARED_W-1:0] first);
      logic [SHARED-1:0][SHARED-1:0] order;
      for (int s = 0; s < SHARED; s++) begin
        for (int other = 0; other < SHARED; other++) begin
          if (other < s) begin
            order[s][other] = 32'(other) >= 32'(first) || 32'(s) < 32'(first);
          end else begin
            order[s][other] = 32'(other) >= 32'(first) && 32'(s) < 32'(first) && other != s;
          end
        end
      end
      return order;
    endfunction

    logic [SHARED_W-1:0] first;
    logic [WEIGHT_W-1:0] turn_share;
    logic                order_held;

    always_comb begin
      turn_share = '0;
      for (int s = 0; s < SHARED; s++) begin
        if (u_arb.turn == SHARED_W'(s)) turn_share = u_arb.share[s];
      end
      if (u_arb.used < turn_share) first = u_arb.turn;
      else first = (32'(u_arb.turn) == SHARED - 1) ? '0 : u_arb.turn + 1'b1;
      order_held = 32'(u_arb.turn) < SHARED && u_arb.ahead == order_of(first);
    end

    always_comb begin
      if (started && TASK == 3) assert (order_held);
      if (started && TASK == 2) assume (order_held);
    end
  end

endmodule
