module tb_bank_model
  import sbk_pkg::*;
  import tb_frontend_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int BANK_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    sbk_bank_req_if.bank  req,
    sbk_bank_stat_if.bank stat,
    sbk_queue_if.source   engine_q,
    sbk_queue_if.source   fill_q,
    sbk_queue_if.source   correct_q,
    sbk_wbuf_if.bank      wbuf,
    sbk_xmon_if.bank      xmon,
    sbk_rsp_if.source     rsp
);

  typedef struct {
    bit                    valid;
    bit                    killed;
    logic [SRC_W-1:0]      src;
    sbk_req_t              req;
    bit                    reject;
    reason_e               reason;
    logic [MSHR_W-1:0]     mshr;
    logic [LINE_W-1:0]     wdata;
    logic [LINE_BYTES-1:0] wstrb;
    int                    block;
  } stage_t;

  typedef struct {
    sbk_rsp_t        rsp;
    longint unsigned ready_cycle;
  } pending_t;

  stage_t t_q, c_q, d_q;
  pending_t pool[$];
  bit out_valid;
  sbk_rsp_t out_rsp;
  bit ready_q;
  bit init_q;
  int init_count;

  // wake levels, each low for a while after a reject with its reason
  int mshr_full_left;
  int quota_left[MAX_PARTS];
  int busy_left[MAX_MSHRS];
  int eb_full_left;
  int ecc_left;

  // what each source was blocked on, and the request it must replay first
  bit blocked[NUM_SOURCES];
  reason_e blocked_reason[NUM_SOURCES];
  logic [PART_W-1:0] blocked_part[NUM_SOURCES];
  logic [MSHR_W-1:0] blocked_mshr[NUM_SOURCES];
  bit replay_due[NUM_SOURCES];
  sbk_req_t replay_req[NUM_SOURCES];


  // internal requesters
  bit engine_valid, fill_valid, correct_valid;
  sbk_req_t engine_req, fill_req, correct_req;

  // Model state is updated with blocking assignments at the clock edge; the design sees copies
  // made with nonblocking assignments, so it never observes a half-updated cycle.
  stage_t c_drv, d_drv;
  bit ready_drv, init_drv, out_valid_drv;
  sbk_rsp_t  out_rsp_drv;
  sbk_wake_t wake_drv;
  bit engine_valid_drv, fill_valid_drv, correct_valid_drv;
  sbk_req_t engine_req_drv, fill_req_drv, correct_req_drv;

  assign req.ready = ready_drv;
  assign stat.init_done = init_drv;
  assign stat.dres.valid = d_drv.valid && !d_drv.killed;
  assign stat.dres.accept = !d_drv.reject;
  assign stat.dres.src = d_drv.src;
  assign stat.dres.reason = d_drv.reject ? d_drv.reason : RSN_NONE;
  assign stat.dres.mshr = d_drv.mshr;
  assign stat.wake = wake_drv;

  assign xmon.valid = d_drv.valid && !d_drv.killed && d_drv.src < SRC_W'(TB_PORTS);
  assign xmon.write = d_drv.req.op == OP_WRITE;
  assign xmon.excl = d_drv.req.excl;
  assign xmon.port = d_drv.req.port;
  assign xmon.axi_id = d_drv.req.axi_id;
  assign xmon.line = d_drv.req.line;
  assign xmon.commit = xmon.valid && !d_drv.reject;

  // D never holds here, so the request at C is always the next one at D
  assign xmon.hold = 1'b0;
  assign xmon.c_port = c_drv.req.port;
  assign xmon.c_axi_id = c_drv.req.axi_id;
  assign xmon.c_line = c_drv.req.line;

  assign wbuf.rd_port = c_drv.req.port;
  assign wbuf.rd_slot = c_drv.req.wslot;

  assign rsp.valid = out_valid_drv;
  assign rsp.rsp = out_rsp_drv;

  assign engine_q.valid = engine_valid_drv;
  assign engine_q.req = engine_req_drv;
  assign fill_q.valid = fill_valid_drv;
  assign fill_q.req = fill_req_drv;
  assign correct_q.valid = correct_valid_drv;
  assign correct_q.req = correct_req_drv;

  function automatic sbk_wake_t wake_now();
    sbk_wake_t w;
    w.mshr_free = mshr_full_left == 0;
    w.eb_free = eb_full_left == 0;
    w.correct_free = ecc_left == 0;
    // the model keeps no wait order, so no source waits behind another
    w.behind = '0;
    for (int p = 0; p < MAX_PARTS; p++) w.quota_free[p] = quota_left[p] == 0;
    for (int m = 0; m < MAX_MSHRS; m++) w.mshr_busy[m] = busy_left[m] != 0;
    return w;
  endfunction

  function automatic bit wake_level(input int source);
    case (blocked_reason[source])
      RSN_MSHR_FULL: return mshr_full_left == 0;
      RSN_QUOTA: return quota_left[blocked_part[source]] == 0;
      RSN_TARGETS_FULL, RSN_LINE_BUSY: return busy_left[blocked_mshr[source]] == 0;
      RSN_EB_FULL: return eb_full_left == 0;
      RSN_CORRECT_BUSY: return ecc_left == 0;
      default: return 1;
    endcase
  endfunction

  function automatic sbk_req_t internal_req(input op_e op);
    sbk_req_t r;
    r = '0;
    r.op = op;
    r.line = LINE_ADDR_W'({rng64()} << 2) | LINE_ADDR_W'(BANK_INDEX);
    return r;
  endfunction

  function automatic stage_t empty_stage();
    stage_t s;
    s.valid = 0;
    s.killed = 0;
    s.src = '0;
    s.req = '0;
    s.reject = 0;
    s.reason = RSN_NONE;
    s.mshr = '0;
    s.wdata = '0;
    s.wstrb = '0;
    s.block = 0;
    return s;
  endfunction

  // accepted port request at D
  task automatic perform(input stage_t d, input bit hit);
    sbk_rsp_t r;
    longint unsigned base;
    int port;
    port = int'(d.req.port);
    base = longint'(d.req.line) << 6;
    r = '0;
    r.port = d.req.port;
    r.rtag = d.req.rtag;
    if (d.req.op == OP_WRITE) begin
      bit performed;
      performed  = !d.req.excl || hit;
      r.is_write = 1;
      write_lines++;
      if (d.wstrb == '0) zero_strobe_lines++;
      if (d.req.full_line != (&d.wstrb))
        fail($sformatf("bank %0d: full_line flag wrong", BANK_INDEX));
      if (error_line(longint'(d.req.line))) begin
        r.resp = RESP_SLVERR;
      end else begin
        r.resp = (d.req.excl && hit) ? RESP_EXOKAY : RESP_OKAY;
        if (performed) begin
          for (int i = 0; i < LINE_BYTES; i++) begin
            if (d.wstrb[i]) mem[base+longint'(i)] = d.wdata[i*8+:8];
          end
        end
      end
      if (bypass_line(longint'(d.req.line))) begin
        eb_pool.push_back(r);
        eb_ready_cycle.push_back(cycle + longint'(rnd(min_latency, max_latency)));
        return;
      end
    end else begin
      if (d.req.rtag >= RTAG_W'(RRB_LINES))
        fail($sformatf("port %0d read tag %0d out of range", port, d.req.rtag));
      if (tag_busy[port][d.req.rtag])
        fail($sformatf("port %0d read tag %0d used twice", port, d.req.rtag));
      tag_busy[port][d.req.rtag] = 1;
      reads_held[port]++;
      reads_accepted[port]++;
      for (int i = 0; i < LINE_BYTES; i++) r.data[i*8+:8] = mem_byte(base + longint'(i));
      if (error_line(longint'(d.req.line))) r.beat_err = error_beats(longint'(d.req.line));
      r.resp = (&r.beat_err) ? RESP_SLVERR : d.req.excl ? RESP_EXOKAY : RESP_OKAY;
    end
    pool.push_back('{rsp: r,
                   ready_cycle:
                   cycle
                   + longint'(
                   rnd(min_latency, max_latency)
                   ) + (
                   slow_line(longint'(d.req.line)) ? 150 : 0
                   )
                   });
  endtask

  // reject reason and the state it names
  task automatic choose_reject(inout stage_t s);
    s.reject = 1;
    s.mshr   = MSHR_W'(rnd(0, MAX_MSHRS - 1));
    case (rnd(
        0, 5
    ))
      0: s.reason = RSN_MSHR_FULL;
      1: s.reason = RSN_QUOTA;
      2: s.reason = RSN_TARGETS_FULL;
      3: s.reason = RSN_LINE_BUSY;
      4: s.reason = RSN_EB_FULL;
      default: s.reason = RSN_CORRECT_BUSY;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      t_q = empty_stage();
      c_q = empty_stage();
      d_q = empty_stage();
      pool.delete();
      out_valid = 0;
      out_rsp = '0;
      ready_q = 0;
      init_q = 0;
      init_count = 0;
      mshr_full_left = 0;
      eb_full_left = 0;
      ecc_left = 0;
      foreach (quota_left[p]) quota_left[p] = 0;
      foreach (busy_left[m]) busy_left[m] = 0;
      foreach (blocked[s]) begin
        blocked[s] = 0;
        replay_due[s] = 0;
      end
      if (BANK_INDEX == 0) begin
        foreach (tag_busy[p, t]) tag_busy[p][t] = 0;
        foreach (reads_held[p]) reads_held[p] = 0;
      end
      engine_valid = 0;
      fill_valid = 0;
      correct_valid = 0;
      engine_req = '0;
      fill_req = '0;
      correct_req = '0;
    end else begin
      bit take;
      stage_t incoming;
      bit hit;
      int block;

      hit = xmon.hit;
      take = req.valid && ready_q;
      incoming = empty_stage();

      // requests may only enter A once the sweep is over
      if (take && !init_q)
        fail($sformatf("bank %0d: request of src %0d before init_done", BANK_INDEX, req.src));

      // arbitration order
      if (take) begin
        logic [SRC_W-1:0] expect_class;
        if (correct_valid && req.src != SRC_CORRECT)
          fail($sformatf("bank %0d: correction pass not first", BANK_INDEX));
        else if (!correct_valid && fill_valid && req.src != SRC_FILL)
          fail($sformatf("bank %0d: fill pass not second", BANK_INDEX));
        expect_class = req.src;
        issued[BANK_INDEX][expect_class]++;
        if (req.src < SRC_W'(TB_PORTS)) begin
          if (req.req.port != PORT_W'(req.src))
            fail($sformatf("bank %0d: src %0d carries port %0d", BANK_INDEX, req.src, req.req.port
                 ));
          if (int'(req.req.part) >= num_partitions)
            fail($sformatf("bank %0d: partition %0d reached a bank", BANK_INDEX, req.req.part));
          if (int'(line_bank(req.req.line, $clog2(num_banks))) != BANK_INDEX)
            fail($sformatf("bank %0d: line %h of another bank", BANK_INDEX, req.req.line));
          if (!(req.req.op inside {OP_READ, OP_WRITE})) fail("port request with a bad opcode");
        end
        if (blocked[req.src]) begin
          if (!wake_level(int'(req.src)))
            fail($sformatf(
                 "bank %0d: src %0d issued while blocked on %s",
                 BANK_INDEX,
                 req.src,
                 blocked_reason[req.src].name()
                 ));
          blocked[req.src] = 0;
        end
        if (replay_due[req.src]) begin
          if (req.req != replay_req[req.src])
            fail($sformatf(
                 "bank %0d: src %0d did not replay the rejected request first", BANK_INDEX, req.src
                 ));
          replay_due[req.src] = 0;
        end
        incoming.valid = 1;
        incoming.src   = req.src;
        incoming.req   = req.req;
      end

      // wake levels run down
      if (mshr_full_left > 0) mshr_full_left--;
      if (eb_full_left > 0) eb_full_left--;
      if (ecc_left > 0) ecc_left--;
      foreach (quota_left[p]) if (quota_left[p] > 0) quota_left[p]--;
      foreach (busy_left[m]) if (busy_left[m] > 0) busy_left[m]--;

      // stage D
      if (d_q.valid && !d_q.killed) begin
        if (d_q.reject) begin
          if (t_q.src == d_q.src) t_q.killed = 1;
          if (c_q.src == d_q.src) c_q.killed = 1;
          if (incoming.src == d_q.src) incoming.killed = 1;
          blocked[d_q.src] = 1;
          blocked_reason[d_q.src] = d_q.reason;
          blocked_part[d_q.src] = d_q.req.part;
          blocked_mshr[d_q.src] = d_q.mshr;
          replay_due[d_q.src] = 1;
          replay_req[d_q.src] = d_q.req;
          block = (d_q.block > 0) ? d_q.block : rnd(1, block_max);
          case (d_q.reason)
            RSN_MSHR_FULL: mshr_full_left = block;
            RSN_QUOTA: quota_left[d_q.req.part] = block;
            RSN_TARGETS_FULL, RSN_LINE_BUSY: busy_left[d_q.mshr] = block;
            RSN_EB_FULL: eb_full_left = block;
            default: ecc_left = block;
          endcase
        end else if (d_q.src < SRC_W'(TB_PORTS)) begin
          perform(d_q, hit);
        end
      end

      // shift, deciding the fate of the request entering D
      d_q = c_q;
      d_q.wdata = wbuf.rd_data;
      d_q.wstrb = wbuf.rd_strb;
      d_q.reject = 0;
      if (d_q.valid && !d_q.killed && scripted_rejects.size() != 0
          && int'(d_q.src) == scripted_rejects[0].port) begin
        d_q.reject = 1;
        d_q.reason = scripted_rejects[0].reason;
        d_q.mshr   = '0;
        d_q.block  = scripted_rejects[0].block;
        void'(scripted_rejects.pop_front());
      end else if (d_q.valid && !d_q.killed && d_q.src < SRC_W'(TB_PORTS)
                   && chance(reject_pct)) begin
        choose_reject(d_q);
      end
      c_q = t_q;
      t_q = incoming;

      // response output, held until taken
      if (out_valid && rsp.ready) begin
        if (!out_rsp.is_write) begin
          tag_busy[out_rsp.port][out_rsp.rtag] = 0;
          reads_held[out_rsp.port]--;
        end
        out_valid = 0;
      end
      if (!out_valid && pool.size() > 0) begin
        int pick;
        int eligible[$];
        eligible.delete();
        foreach (pool[k]) if (pool[k].ready_cycle <= cycle) eligible.push_back(k);
        if (eligible.size() > 0) begin
          pick = in_order_rsp ? eligible[0] : eligible[rnd(0, eligible.size()-1)];
          out_rsp = pool[pick].rsp;
          out_valid = 1;
          pool.delete(pick);
        end
      end

      // internal requesters
      if (engine_valid && engine_q.issue) engine_valid = 0;
      if (fill_valid && fill_q.issue) fill_valid = 0;
      if (correct_valid && correct_q.issue) correct_valid = 0;
      if (init_q && !engine_valid && (engine_busy || (internal_traffic && chance(5)))) begin
        engine_valid = 1;
        engine_req   = internal_req(OP_SCRUB);
      end
      if (init_q && internal_traffic && !fill_valid && chance(4)) begin
        fill_valid = 1;
        fill_req   = internal_req(OP_FILL);
      end
      if (init_q && internal_traffic && !correct_valid && chance(2)) begin
        correct_valid = 1;
        correct_req   = internal_req(OP_CORRECT);
      end

      // sweep, then random back-pressure
      if (!init_q) begin
        init_count++;
        init_q = init_count >= 20;
      end
      ready_q = chance(bank_ready_pct);
    end
    c_drv <= c_q;
    d_drv <= d_q;
    ready_drv <= ready_q;
    init_drv <= init_q;
    out_valid_drv <= out_valid;
    out_rsp_drv <= out_rsp;
    wake_drv <= wake_now();
    engine_valid_drv <= engine_valid;
    fill_valid_drv <= fill_valid;
    correct_valid_drv <= correct_valid;
    engine_req_drv <= engine_req;
    fill_req_drv <= fill_req;
    correct_req_drv <= correct_req;
  end

endmodule
