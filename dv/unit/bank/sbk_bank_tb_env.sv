module sbk_bank_tb_env
  import sbk_pkg::*;
  import sbk_bank_tb_pkg::*;
  import sbk_bank_tb_env_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    sbk_bank_req_if.arb                     req,
    sbk_bank_stat_if.observer               stat,
    sbk_queue_if.arb                        fill_q,
    sbk_queue_if.arb                        correct_q,
    sbk_wbuf_if.port                        wbuf,
    sbk_xmon_if.xmon                        xmon,
    sbk_rsp_if.sink                         rsp,
    sbk_fill_if.dnm                         fill,
    sbk_eb_if.evict                         eb,
    sbk_evt_if.sink                         evt,
    input logic [NUM_PORTS:0][WEIGHT_W-1:0] weight
);

  bank_env env;

  // registered views of the bench state
  bit                port_pending_q [NUM_PORTS];
  sbk_req_t          port_next_q    [NUM_PORTS];
  bit                port_blocked_q [NUM_PORTS];
  reason_e           port_rsn_q     [NUM_PORTS];
  logic [MSHR_W-1:0] port_rsn_mshr_q[NUM_PORTS];
  logic [PART_W-1:0] port_rsn_part_q[NUM_PORTS];
  bit                port_stall_q   [NUM_PORTS];
  bit                hold_q;
  bit                eng_pending_q;
  sbk_req_t          eng_next_q;
  bit                eng_blocked_q;
  reason_e           eng_rsn_q;
  logic [MSHR_W-1:0] eng_rsn_mshr_q;
  logic [PART_W-1:0] eng_rsn_part_q;
  int unsigned       wrr_ptr_q;
  bit                pf_pending_q;
  sbk_req_t          pf_next_q;
  bit                xm_valid_q     [XMON_ENTRIES];
  logic [PORT_W-1:0] xm_port_q      [XMON_ENTRIES];
  logic [S_ID_W-1:0] xm_id_q        [XMON_ENTRIES];
  line_t             xm_line_q      [XMON_ENTRIES];
  bit                eb_valid_q     [EB_ENTRIES];
  line_t             eb_line_q      [EB_ENTRIES];
  bit                eb_full_q      [EB_ENTRIES];
  int unsigned       eb_seq_q       [EB_ENTRIES];
  data_t             wb_data_q      [NUM_PORTS][WBUF_SLOTS];
  strb_t             wb_strb_q      [NUM_PORTS][WBUF_SLOTS];

  // write buffer read port
  always_comb begin
    wbuf.rd_data = '0;
    wbuf.rd_strb = '0;
    if (32'(wbuf.rd_port) < NUM_PORTS) begin
      wbuf.rd_data = wb_data_q[wbuf.rd_port][wbuf.rd_slot];
      wbuf.rd_strb = wb_strb_q[wbuf.rd_port][wbuf.rd_slot];
    end
  end

  // exclusive monitor check
  // The answer at D is a register loaded one cycle ahead, for the request at C or, while D holds,
  // for the one at D. It must equal the lookup of the request at D in the reservations as they
  // stand, which is checked at every sample.
  logic xm_hit_q;
  logic xm_hit_now;

  always_comb begin
    xm_hit_now = 1'b0;
    for (int k = 0; k < XMON_ENTRIES; k++) begin
      if (xm_valid_q[k] && xm_port_q[k] == xmon.port && xm_id_q[k] == xmon.axi_id && xm_line_q[k] == xmon.line)
        xm_hit_now = 1'b1;
    end
  end

  assign xmon.hit = xm_hit_q;

  // eviction buffer lookup, newest entry of the line
  always_comb begin
    int unsigned best_seq;
    eb.lookup_hit  = 1'b0;
    eb.lookup_idx  = '0;
    eb.lookup_full = 1'b0;
    best_seq = 0;
    for (int k = 0; k < EB_ENTRIES; k++) begin
      if (eb_valid_q[k] && eb_line_q[k] == eb.lookup_line && (!eb.lookup_hit || eb_seq_q[k] > best_seq)) begin
        eb.lookup_hit  = 1'b1;
        eb.lookup_idx  = EB_W'(k);
        eb.lookup_full = eb_full_q[k];
        best_seq = eb_seq_q[k];
      end
    end
    for (int k = 0; k < EB_ENTRIES; k++) eb.busy[k] = eb_valid_q[k];
  end

  // bank arbiter: correction, fill, then weighted round-robin over the ports, and the prefetch
  // source only when none of them is eligible
  logic                 arb_valid;
  logic [    SRC_W-1:0] arb_src;
  sbk_req_t             arb_req;
  logic [NUM_PORTS-1:0] port_eligible;
  logic                 eng_eligible;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_eligible[p] = port_pending_q[p] && !port_stall_q[p] &&
          (!port_blocked_q[p] || wake_ok(port_rsn_q[p], port_rsn_mshr_q[p], port_rsn_part_q[p], stat.wake));
    end
    eng_eligible = eng_pending_q && (!eng_blocked_q || wake_ok(eng_rsn_q, eng_rsn_mshr_q, eng_rsn_part_q, stat.wake));
    arb_valid = 1'b0;
    arb_src = '0;
    arb_req = '0;
    if (!hold_q && stat.init_done) begin
      if (correct_q.valid) begin
        arb_valid = 1'b1;
        arb_src = SRC_CORRECT;
        arb_req = correct_q.req;
      end else if (fill_q.valid) begin
        arb_valid = 1'b1;
        arb_src = SRC_FILL;
        arb_req = fill_q.req;
      end else begin
        for (int k = 0; k < NUM_PORTS + 1; k++) begin
          int unsigned idx;
          idx = (wrr_ptr_q + k) % (NUM_PORTS + 1);
          if (!arb_valid && idx < NUM_PORTS && port_eligible[idx]) begin
            arb_valid = 1'b1;
            arb_src = SRC_W'(idx);
            arb_req = port_next_q[idx];
          end else if (!arb_valid && idx == NUM_PORTS && eng_eligible) begin
            arb_valid = 1'b1;
            arb_src = SRC_ENGINE;
            arb_req = eng_next_q;
          end
        end
        if (!arb_valid && pf_pending_q) begin
          arb_valid = 1'b1;
          arb_src = SRC_PREFETCH;
          arb_req = pf_next_q;
        end
      end
    end
  end

  assign req.valid = arb_valid;
  assign req.src = arb_src;
  assign req.req = arb_req;
  assign fill_q.issue = arb_valid && req.ready && arb_src == SRC_FILL;
  assign correct_q.issue = arb_valid && req.ready && arb_src == SRC_CORRECT;

  // sample the cycle that ends at this edge
  task automatic sample();
    bank_pins pin;
    pin = env.pin;
    pin.dres = stat.dres;
    pin.wake = stat.wake;
    pin.init_done = stat.init_done;
    pin.req_valid = req.valid;
    pin.req_ready = req.ready;
    pin.req_src = req.src;
    pin.req_req = req.req;
    pin.fill_q_valid = fill_q.valid;
    pin.correct_q_valid = correct_q.valid;
    pin.xmon_valid = xmon.valid;
    pin.xmon_write = xmon.write;
    pin.xmon_excl = xmon.excl;
    pin.xmon_port = xmon.port;
    pin.xmon_axi_id = xmon.axi_id;
    pin.xmon_line = xmon.line;
    pin.xmon_commit = xmon.commit;
    pin.xmon_hit = xmon.hit;
    if (xmon.valid && xmon.hit !== xm_hit_now)
      fail($sformatf("monitor answer %0d looked up one cycle ahead, %0d for port %0d id %0d line %h at D",
                     xmon.hit, xm_hit_now, xmon.port, xmon.axi_id, xmon.line));
    pin.rsp_valid = rsp.valid;
    pin.rsp_ready = rsp.ready;
    pin.rsp = rsp.rsp;
    pin.ar_valid = fill.ar_valid;
    pin.ar_ready = fill.ar_ready;
    pin.ar_line = fill.ar_line;
    pin.ar_mshr = fill.ar_mshr;
    pin.r_valid = fill.r_valid;
    pin.r_mshr = fill.r_mshr;
    pin.r_data = fill.r_data;
    pin.r_last = fill.r_last;
    pin.r_err = fill.r_err;
    pin.r_poison = fill.r_poison;
    pin.alloc = eb.alloc;
    pin.alloc_rec = eb.alloc_rec;
    pin.grant_valid = eb.grant_valid;
    pin.grant_idx = eb.grant_idx;
    pin.eb_want = eb.want;
    pin.eb_done = eb.done;
    pin.claim = eb.claim;
    pin.claim_idx = eb.claim_idx;
    pin.claim_mshr = eb.claim_mshr;
    pin.fwd_valid = eb.fwd_valid;
    pin.fwd_mshr = eb.fwd_mshr;
    pin.fwd_data = eb.fwd_data;
    pin.fwd_poison = eb.fwd_poison;
    pin.data_valid = eb.data_valid;
    pin.data_ready = eb.data_ready;
    pin.data = eb.data;
    pin.perf = evt.perf;
    pin.eng = stat.eng;
    pin.err = evt.err;
    pin.weight = weight;
  endtask

  task automatic drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_pending_q[p] <= env.out_port_pending[p];
      port_next_q[p] <= env.out_port_next[p];
      port_blocked_q[p] <= env.out_port_blocked[p];
      port_rsn_q[p] <= env.out_port_rsn[p];
      port_rsn_mshr_q[p] <= env.out_port_rsn_mshr[p];
      port_rsn_part_q[p] <= env.out_port_rsn_part[p];
      port_stall_q[p] <= env.out_port_stall[p];
      for (int s = 0; s < WBUF_SLOTS; s++) begin
        wb_data_q[p][s] <= env.wb_data[p][s];
        wb_strb_q[p][s] <= env.wb_strb[p][s];
      end
    end
    hold_q <= env.out_hold;
    eng_pending_q <= env.out_eng_pending;
    eng_next_q <= env.out_eng_next;
    eng_blocked_q <= env.out_eng_blocked;
    eng_rsn_q <= env.out_eng_rsn;
    eng_rsn_mshr_q <= env.out_eng_rsn_mshr;
    eng_rsn_part_q <= env.out_eng_rsn_part;
    wrr_ptr_q <= env.out_wrr_ptr;
    pf_pending_q <= env.out_pf_pending;
    pf_next_q <= env.out_pf_next;
    for (int k = 0; k < XMON_ENTRIES; k++) begin
      xm_valid_q[k] <= env.xm_valid[k];
      xm_port_q[k] <= env.xm_port[k];
      xm_id_q[k] <= env.xm_id[k];
      xm_line_q[k] <= env.xm_line[k];
    end
    for (int k = 0; k < EB_ENTRIES; k++) begin
      eb_valid_q[k] <= env.ebs_state[k] != EB_FREE;
      eb_line_q[k] <= env.ebs_line[k];
      eb_full_q[k] <= env.ebs_full[k];
      eb_seq_q[k] <= env.ebs_seq[k];
    end
    eb.grant_valid <= env.out_grant_valid;
    eb.grant_ready <= env.out_grant_valid;
    eb.grant_idx <= env.out_grant_idx;
    eb.data_ready <= env.out_data_ready;
    eb.fwd_valid <= env.out_fwd_valid;
    eb.fwd_mshr <= env.out_fwd_mshr;
    eb.fwd_data <= env.out_fwd_data;
    eb.fwd_poison <= env.out_fwd_poison;
    fill.ar_ready <= env.out_ar_ready;
    fill.r_valid <= env.out_r_valid;
    fill.r_mshr <= env.out_r_mshr;
    fill.r_data <= env.out_r_data;
    fill.r_last <= env.out_r_last;
    fill.r_err <= env.out_r_err;
    fill.r_poison <= env.out_r_poison;
    rsp.ready <= env.out_rsp_ready;
  endtask

  always @(posedge clk) begin
    if (env != null) begin
      if (!rst_n) begin
        env.reset();
        xm_hit_q <= 1'b0;
      end else begin
        sample();
        env.step();
        if (xmon.hold) xm_hit_q <= env.xm_holds(xmon.port, xmon.axi_id, xmon.line);
        else xm_hit_q <= env.xm_holds(xmon.c_port, xmon.c_axi_id, xmon.c_line);
      end
      drive();
    end
  end

endmodule
