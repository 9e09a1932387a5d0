module tb_engine_bank
  import sbk_pkg::*;
  import tb_engine_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int BANK_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    sbk_bank_req_if.bank  req,
    sbk_bank_stat_if.bank stat,

    output logic clean_busy
);

  typedef struct {
    bit                valid;
    bit                killed;
    logic [SRC_W-1:0]  src;
    sbk_req_t          req;
    bit                reject;
    reason_e           reason;
    logic [MSHR_W-1:0] mshr;
    bit                result;
    sbk_eng_rsp_t      rsp;
  } stage_t;

  // a preload miss waiting for its fill pass
  typedef struct {
    longint unsigned due;
    bit              fail;
  } fill_t;

  // a clean entry: shows in clean_busy from one cycle and leaves when its B returns
  typedef struct {
    longint unsigned shows;
    longint unsigned leaves;
  } clean_t;

  stage_t t_q, c_q, d_q;
  fill_t fills[$];
  clean_t cleans[$];
  longint unsigned now;

  // wake levels, each low for a while after a reject with its reason
  int mshr_full_left;
  int quota_left[MAX_PARTS];
  int busy_left[MAX_MSHRS];
  int eb_full_left;
  int ecc_left;

  // engine source state as the bank sees it
  bit blocked;
  reason_e blocked_reason;
  logic [PART_W-1:0] blocked_part;
  logic [MSHR_W-1:0] blocked_mshr;
  bit replay_due;
  sbk_req_t replay_req;

  // copies the design sees
  stage_t d_drv;
  bit ready_drv;
  sbk_wake_t wake_drv;
  sbk_eng_rsp_t eng_drv;
  bit clean_busy_drv;

  assign req.ready = ready_drv && init_done;
  assign stat.init_done = init_done;
  assign stat.dres.valid = d_drv.valid && !d_drv.killed;
  assign stat.dres.accept = !d_drv.reject;
  assign stat.dres.src = d_drv.src;
  assign stat.dres.reason = d_drv.reject ? d_drv.reason : RSN_NONE;
  assign stat.dres.mshr = d_drv.mshr;
  assign stat.wake = wake_drv;
  assign stat.eng = eng_drv;
  assign clean_busy = clean_busy_drv;

  function automatic stage_t empty_stage();
    stage_t s;
    s.valid = 0;
    s.killed = 0;
    s.src = '0;
    s.req = '0;
    s.reject = 0;
    s.reason = RSN_NONE;
    s.mshr = '0;
    s.result = 0;
    s.rsp = '0;
    return s;
  endfunction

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

  // level the engine source waits for, as the design saw it this cycle
  function automatic bit wake_level(input sbk_wake_t w);
    case (blocked_reason)
      RSN_MSHR_FULL: return w.mshr_free;
      RSN_QUOTA: return w.quota_free[blocked_part];
      RSN_TARGETS_FULL, RSN_LINE_BUSY: return !w.mshr_busy[blocked_mshr];
      RSN_EB_FULL: return w.eb_free;
      RSN_CORRECT_BUSY: return w.correct_free;
      default: return 1;
    endcase
  endfunction

  function automatic int engine_of(input sbk_req_t r);
    return int'(r.port);
  endfunction

  // shape every engine request must have in this bank
  function automatic void check_engine_request(input sbk_req_t r);
    int engine;
    engine = engine_of(r);
    if (int'(line_bank(r.line, $clog2(num_banks))) != BANK_INDEX)
      fail($sformatf(
           "bank %0d: engine %0d request for line %h of another bank", BANK_INDEX, engine, r.line));
    case (engine)
      int'(ENG_LOCK):
      if (!(r.op inside {OP_PRELOAD, OP_RELEASE}))
        fail($sformatf("bank %0d: lock engine sent %s", BANK_INDEX, r.op.name()));
      int'(ENG_MAINT):
      if (!(r.op inside {OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL}))
        fail($sformatf("bank %0d: maintenance engine sent %s", BANK_INDEX, r.op.name()));
      int'(ENG_SCRUB):
      if (r.op != OP_SCRUB) fail($sformatf("bank %0d: scrubber sent %s", BANK_INDEX, r.op.name()));
      default: fail($sformatf("bank %0d: engine request with port %0d", BANK_INDEX, r.port));
    endcase
  endfunction

  // outcome at D of an engine request
  task automatic decide(inout stage_t s);
    if (s.src != SRC_ENGINE) return;
    if (chance(reject_pct)) begin
      int kind;
      s.reject = 1;
      s.mshr = MSHR_W'(rnd(0, MAX_MSHRS - 1));
      kind = rnd(0, 9);
      case (kind)
        0, 1: s.reason = RSN_MSHR_FULL;
        2, 3: s.reason = RSN_QUOTA;
        4, 5: s.reason = RSN_LINE_BUSY;
        6: s.reason = RSN_TARGETS_FULL;
        7, 8: s.reason = RSN_EB_FULL;
        default: s.reason = RSN_CORRECT_BUSY;
      endcase
      return;
    end
    s.result = 1;
    s.rsp = '0;
    s.rsp.valid = 1;
    s.rsp.engine = s.req.port;
    if (s.req.op == OP_PRELOAD && chance(miss_pct)) begin
      s.rsp.pending = 1;
      fills.push_back('{due: now + longint'(rnd(fill_min, fill_max)), fail: chance(fail_pct)});
    end else if (s.req.op == OP_PRELOAD) begin
      s.rsp.fail = chance(fail_pct);
    end
    if ((s.req.op == OP_CLEAN || s.req.op == OP_CLEAN_INVAL) && chance(dirty_pct)) begin
      longint unsigned shows;
      shows = now + longint'(rnd(1, 2));
      cleans.push_back('{shows: shows, leaves: shows + longint'(rnd(b_min, b_max))});
    end
    accepted[engine_of(s.req)].push_back('{bank: BANK_INDEX, req: s.req, cycle: now});
    accepted_total[engine_of(s.req)]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      t_q = empty_stage();
      c_q = empty_stage();
      d_q = empty_stage();
      fills.delete();
      cleans.delete();
      now = 0;
      mshr_full_left = 0;
      eb_full_left = 0;
      ecc_left = 0;
      foreach (quota_left[p]) quota_left[p] = 0;
      foreach (busy_left[m]) busy_left[m] = 0;
      blocked = 0;
      blocked_reason = RSN_NONE;
      blocked_part = '0;
      blocked_mshr = '0;
      replay_due = 0;
      replay_req = '0;
      clean_open[BANK_INDEX] = 0;
      d_drv <= empty_stage();
      ready_drv <= 0;
      wake_drv <= wake_now();
      eng_drv <= '0;
      clean_busy_drv <= 0;
    end else begin
      bit take;
      stage_t incoming;
      sbk_eng_rsp_t eng;
      bit busy_next;
      int open;

      take = req.valid && req.ready;
      incoming = empty_stage();

      // stage A
      if (take) begin
        if (!init_done) fail($sformatf("bank %0d: request before init_done", BANK_INDEX));
        if (req.src == SRC_ENGINE) begin
          check_engine_request(req.req);
          if (blocked) begin
            if (!wake_level(stat.wake))
              fail($sformatf(
                   "bank %0d: engine input issued while blocked on %s",
                   BANK_INDEX,
                   blocked_reason.name()
                   ));
            blocked = 0;
          end
          if (replay_due) begin
            if (req.req != replay_req)
              fail($sformatf(
                   "bank %0d: engine input did not replay the rejected request first", BANK_INDEX));
            replay_due = 0;
          end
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

      // stage D outcome shown this cycle
      if (d_q.valid && !d_q.killed && d_q.reject) begin
        int block;
        if (t_q.src == d_q.src) t_q.killed = 1;
        if (c_q.src == d_q.src) c_q.killed = 1;
        if (incoming.src == d_q.src) incoming.killed = 1;
        blocked = 1;
        blocked_reason = d_q.reason;
        blocked_part = d_q.req.part;
        blocked_mshr = d_q.mshr;
        replay_due = 1;
        replay_req = d_q.req;
        block = rnd(0, block_max);
        case (d_q.reason)
          RSN_MSHR_FULL: mshr_full_left = block;
          RSN_QUOTA: quota_left[d_q.req.part] = block;
          RSN_TARGETS_FULL, RSN_LINE_BUSY: busy_left[d_q.mshr] = block;
          RSN_EB_FULL: eb_full_left = block;
          default: ecc_left = block;
        endcase
      end

      // pipeline moves
      now++;
      d_q = c_q;
      c_q = t_q;
      t_q = incoming;
      if (d_q.valid && !d_q.killed) decide(d_q);

      // one engine result per cycle: the request at D, else a fill pass that is due
      eng = '0;
      if (d_q.valid && !d_q.killed && d_q.result) begin
        eng = d_q.rsp;
      end else if (fills.size() > 0 && fills[0].due <= now) begin
        fill_t f;
        f = fills.pop_front();
        eng.valid = 1;
        eng.engine = ENG_LOCK;
        eng.pending = 0;
        eng.fail = f.fail;
      end

      // clean entries of the eviction buffer
      busy_next = 0;
      open = 0;
      for (int i = cleans.size() - 1; i >= 0; i--) begin
        if (cleans[i].leaves <= now) begin
          cleans.delete(i);
        end else begin
          open++;
          if (cleans[i].shows <= now) busy_next = 1;
        end
      end
      clean_open[BANK_INDEX] = open;

      d_drv <= d_q;
      ready_drv <= chance(ready_pct);
      wake_drv <= wake_now();
      eng_drv <= eng;
      clean_busy_drv <= busy_next;
    end
  end

endmodule
