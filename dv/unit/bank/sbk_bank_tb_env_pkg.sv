package sbk_bank_tb_env_pkg;
  import sbk_pkg::*;
  import sbk_bank_tb_order_pkg::*;
  import sbk_bank_tb_pkg::*;

  localparam int unsigned XMON_ENTRIES = 16;

  typedef enum int {
    EB_FREE,
    EB_WAIT_DATA,
    EB_WAIT_SEND,
    EB_SENT,
    EB_DONE
  } eb_state_e;

  // pins of the bank and of the bench's own outputs, as sampled at a rising edge
  class bank_pins;
    sbk_dres_t               dres;
    sbk_wake_t               wake;
    logic                    init_done;
    logic                    req_valid;
    logic                    req_ready;
    logic [SRC_W-1:0]        req_src;
    sbk_req_t                req_req;
    logic                    fill_q_valid;
    logic                    correct_q_valid;
    logic                    xmon_valid;
    logic                    xmon_write;
    logic                    xmon_excl;
    logic [PORT_W-1:0]       xmon_port;
    logic [S_ID_W-1:0]       xmon_axi_id;
    line_t                   xmon_line;
    logic                    xmon_commit;
    logic                    xmon_hit;
    logic                    rsp_valid;
    logic                    rsp_ready;
    sbk_rsp_t                rsp;
    logic                    ar_valid;
    logic                    ar_ready;
    line_t                   ar_line;
    logic [MSHR_W-1:0]       ar_mshr;
    logic                    r_valid;
    logic [MSHR_W-1:0]       r_mshr;
    logic [AXI_DATA_W-1:0]   r_data;
    logic                    r_last;
    logic                    r_err;
    logic [1:0]              r_poison;
    logic                    alloc;
    sbk_eb_alloc_t           alloc_rec;
    logic                    grant_valid;
    logic [EB_W-1:0]         grant_idx;
    logic                    eb_want;
    logic                    eb_done;
    logic                    claim;
    logic [EB_W-1:0]         claim_idx;
    logic [MSHR_W-1:0]       claim_mshr;
    logic                    fwd_valid;
    logic [MSHR_W-1:0]       fwd_mshr;
    data_t                   fwd_data;
    poison_t                 fwd_poison;
    logic                    data_valid;
    logic                    data_ready;
    sbk_eb_data_t            data;
    sbk_perf_evt_t           perf;
    sbk_eng_rsp_t            eng;
    sbk_err_evt_t            err;
    logic [NUM_PORTS:0][WEIGHT_W-1:0] weight;
  endclass

  // neighbours of one bank: request queues, write buffer, exclusive monitor, response sink,
  // fill responder with its memory, and the eviction buffer
  class bank_env;
    int num_banks;
    int bank_index;

    // knobs, set by the tests
    int unsigned rsp_ready_pct = 100;
    int unsigned ar_ready_pct = 100;
    int unsigned fill_lat_min = 8;
    int unsigned fill_lat_max = 30;
    int unsigned fill_gap_pct = 0;
    int unsigned fill_err_pct = 0;
    int unsigned eb_data_ready_pct = 100;
    int unsigned eb_grant_pct = 100;
    int unsigned eb_b_lat_min = 4;
    int unsigned eb_b_lat_max = 24;
    int unsigned port_stall_pct = 0;
    int unsigned watchdog_limit = 4000;
    bit hold_b = 0;
    bit hold_fill = 0;
    bit hold_req = 0;
    bit port_gate[NUM_PORTS];
    // a gated port opens this many cycles after the next fill pass issue (-1: not armed)
    int gate_on_fill[NUM_PORTS];
    // the same, after the next engine request issue, or after the next prefetch issue
    int gate_on_engine[NUM_PORTS];
    int gate_on_prefetch[NUM_PORTS];
    int unsigned ungate_at[NUM_PORTS];

    bank_pins pin;
    mem_image phys;

    // request queues
    tb_req_t port_q[NUM_PORTS][$];
    int unsigned port_inflight[NUM_PORTS];
    bit port_blocked[NUM_PORTS];
    reason_e port_rsn[NUM_PORTS];
    logic [MSHR_W-1:0] port_rsn_mshr[NUM_PORTS];
    logic [PART_W-1:0] port_rsn_part[NUM_PORTS];
    bit rtag_used[NUM_PORTS][RTAGS];
    bit slot_used[NUM_PORTS][WBUF_SLOTS];
    data_t wb_data[NUM_PORTS][WBUF_SLOTS];
    strb_t wb_strb[NUM_PORTS][WBUF_SLOTS];
    int unsigned uid_next = 1;
    // engine input, with the same issue, rewind and wake rules as a port queue
    sbk_req_t eng_q[$];
    int unsigned eng_inflight;
    bit eng_blocked;
    reason_e eng_rsn;
    logic [MSHR_W-1:0] eng_rsn_mshr;
    logic [PART_W-1:0] eng_rsn_part;
    bit eng_stall = 0;
    sbk_req_t fill_fly[$];
    sbk_req_t corr_fly[$];
    // prefetch source: offered only when nothing else is eligible, taken once and never retried
    sbk_req_t pf_q[$];
    sbk_req_t pf_fly[$];
    bit pf_stall = 0;
    pf_snap_t pf_snap_prev;
    int unsigned prev_d_cycle;
    bit prev_alloc_min, prev_alloc_max;
    int unsigned wrr_ptr;
    int unsigned wrr_count;

    // records for the tests
    int unsigned issue_cycle[int unsigned];
    int unsigned first_valid_cycle[int unsigned];
    int unsigned uid_of_key[int];
    int unsigned dlog_cycle[$];
    int dlog_src[$];
    bit dlog_accept[$];
    line_t dlog_line[$];
    reason_e dlog_reason[$];
    int unsigned ilog_cycle[$];
    int ilog_src[$];
    line_t ilog_line[$];

    // exclusive monitor
    bit xm_valid[XMON_ENTRIES];
    logic [PORT_W-1:0] xm_port[XMON_ENTRIES];
    logic [S_ID_W-1:0] xm_id[XMON_ENTRIES];
    line_t xm_line[XMON_ENTRIES];
    int unsigned xm_age[XMON_ENTRIES];

    bit rsp_pending;
    sbk_rsp_t rsp_held;

    // fill responder
    line_t job_line[$];
    int job_mshr[$];
    data_t job_data[$];
    poison_t job_poison[$];
    beats_t job_err[$];
    int unsigned job_ready[$];
    int job_beat[$];
    int unsigned fill_interleave_pct = 30;
    // beats with an error for the next fill of a line, set by a test
    beats_t fill_err_once[line_t];
    int wire_beat;
    int unsigned quarantine[line_t];

    // eviction buffer
    eb_state_e ebs_state[EB_ENTRIES];
    line_t ebs_line[EB_ENTRIES];
    bit ebs_full[EB_ENTRIES];
    int unsigned ebs_seq[EB_ENTRIES];
    sbk_eb_alloc_t ebs_rec[EB_ENTRIES];
    data_t ebs_data[EB_ENTRIES];
    strb_t ebs_strb[EB_ENTRIES];
    poison_t ebs_poison[EB_ENTRIES];
    int unsigned ebs_b_cycle[EB_ENTRIES];
    int ebs_claims[EB_ENTRIES];
    int unsigned eb_seq_next;
    int claim_idx_q[$];
    int claim_mshr_q[$];

    // wait order checks: the grant and victim register as the bank saw them, the entry a
    // relocating preload took before its decision, and the model's view one cycle back
    bit grant_prev;
    int unsigned last_data_cycle;
    bit eng_took_entry;
    bit want_prev;
    logic [NUM_SOURCES-1:0] behind_may_prev;
    logic [NUM_SOURCES-1:0] behind_must_prev;
    int unsigned n_order_hidden, n_order_first_refused, n_first_served, n_eb_done, n_want_cycles;

    // statistics and progress
    int unsigned last_progress;
    int unsigned n_responses, n_accepts, n_rejects, n_fill_reads, n_writebacks, n_forwards, n_issues;
    // downstream writes whose B has returned, in order
    line_t wb_done_line[$];
    strb_t wb_done_strb[$];
    int unsigned n_correct_passes;
    int unsigned err_events[16];
    int unsigned perf_hit[MAX_PARTS], perf_miss[MAX_PARTS], perf_writeback[MAX_PARTS];
    int unsigned perf_occ_inc[MAX_PARTS], perf_occ_dec[MAX_PARTS];
    int unsigned perf_pf_issued[MAX_PARTS], perf_pf_useful[MAX_PARTS];
    int unsigned n_prefetches;
    int unsigned last_port_cycle;
    line_t last_port_line;
    logic [PART_W-1:0] last_port_part;

    // registered outputs, applied by the glue module after each step
    bit out_port_pending[NUM_PORTS];
    sbk_req_t out_port_next[NUM_PORTS];
    bit out_port_blocked[NUM_PORTS];
    reason_e out_port_rsn[NUM_PORTS];
    logic [MSHR_W-1:0] out_port_rsn_mshr[NUM_PORTS];
    logic [PART_W-1:0] out_port_rsn_part[NUM_PORTS];
    bit out_port_stall[NUM_PORTS];
    bit out_hold;
    bit out_eng_pending;
    sbk_req_t out_eng_next;
    bit out_eng_blocked;
    reason_e out_eng_rsn;
    logic [MSHR_W-1:0] out_eng_rsn_mshr;
    logic [PART_W-1:0] out_eng_rsn_part;
    int unsigned out_wrr_ptr;
    bit out_pf_pending;
    sbk_req_t out_pf_next;
    logic out_grant_valid;
    logic [EB_W-1:0] out_grant_idx;
    logic out_data_ready;
    logic out_fwd_valid;
    logic [MSHR_W-1:0] out_fwd_mshr;
    data_t out_fwd_data;
    poison_t out_fwd_poison;
    logic out_ar_ready;
    logic out_r_valid;
    logic [MSHR_W-1:0] out_r_mshr;
    logic [AXI_DATA_W-1:0] out_r_data;
    logic out_r_last;
    logic out_r_err;
    logic [1:0] out_r_poison;
    logic out_rsp_ready;

    function new(int num_banks, int bank_index);
      this.num_banks = num_banks;
      this.bank_index = bank_index;
      pin = new();
      phys = new();
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_gate[p] = 0;
        gate_on_fill[p] = -1;
        gate_on_engine[p] = -1;
        gate_on_prefetch[p] = -1;
        ungate_at[p] = 0;
      end
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_q[p].delete();
        port_inflight[p] = 0;
        port_blocked[p] = 0;
        port_rsn[p] = RSN_NONE;
        port_rsn_mshr[p] = '0;
        port_rsn_part[p] = '0;
        for (int t = 0; t < RTAGS; t++) rtag_used[p][t] = 0;
        for (int s = 0; s < WBUF_SLOTS; s++) begin
          slot_used[p][s] = 0;
          wb_data[p][s] = '0;
          wb_strb[p][s] = '0;
        end
      end
      eng_q.delete();
      eng_inflight = 0;
      eng_blocked = 0;
      eng_rsn = RSN_NONE;
      eng_rsn_mshr = '0;
      eng_rsn_part = '0;
      fill_fly.delete();
      corr_fly.delete();
      pf_q.delete();
      pf_fly.delete();
      pf_snap_prev = model.pf_snapshot();
      prev_d_cycle = 0;
      model.pf_pending = 0;
      wrr_ptr = 0;
      wrr_count = 0;
      for (int k = 0; k < XMON_ENTRIES; k++) xm_valid[k] = 0;
      rsp_pending = 0;
      job_line.delete();
      job_mshr.delete();
      job_data.delete();
      job_poison.delete();
      job_err.delete();
      job_ready.delete();
      job_beat.delete();
      for (int k = 0; k < EB_ENTRIES; k++) begin
        ebs_state[k] = EB_FREE;
        ebs_claims[k] = 0;
        ebs_line[k] = '0;
        ebs_full[k] = 0;
        ebs_seq[k] = 0;
      end
      claim_idx_q.delete();
      claim_mshr_q.delete();
      grant_prev = 0;
      last_data_cycle = 0;
      eng_took_entry = 0;
      want_prev = 0;
      behind_may_prev = '0;
      behind_must_prev = '0;
      model.order_reset();
      model.corr.reset();
      last_progress = cycle;
      update_outputs();
      out_grant_valid = 0;
      out_grant_idx = '0;
      out_data_ready = 0;
      out_fwd_valid = 0;
      out_fwd_mshr = '0;
      out_fwd_data = '0;
      out_fwd_poison = '0;
      out_ar_ready = 0;
      out_r_valid = 0;
      out_r_mshr = '0;
      out_r_data = '0;
      out_r_last = 0;
      out_r_err = 0;
      out_r_poison = '0;
      out_rsp_ready = 0;
    endfunction

    // test interface

    function bit can_push(int p, bit is_write);
      bit tag_free, slot_free;
      tag_free = 0;
      slot_free = !is_write;
      for (int t = 0; t < RTAGS; t++) if (!rtag_used[p][t]) tag_free = 1;
      for (int s = 0; s < WBUF_SLOTS; s++) if (!slot_used[p][s]) slot_free = 1;
      return tag_free && slot_free;
    endfunction

    function bit line_quarantined(line_t line);
      return quarantine.exists(line);
    endfunction

    function int rtag_key(int p, int rtag);
      return p * RTAGS + rtag;
    endfunction

    // queue a line request on port p; returns its uid, 0 when the port has no room
    function int unsigned push(int p, op_e op, line_t line, int part, int axi_id, bit excl, data_t wdata, strb_t wstrb);
      tb_req_t t;
      int tag, slot;
      if (!can_push(p, op == OP_WRITE)) return 0;
      tag = -1;
      for (int k = 0; k < RTAGS; k++) begin
        int cand;
        cand = (k + int'(uid_next)) % RTAGS;
        if (tag < 0 && !rtag_used[p][cand]) tag = cand;
      end
      t = '0;
      t.req.op = op;
      t.req.line = line;
      t.req.part = PART_W'(part);
      t.req.port = PORT_W'(p);
      t.req.axi_id = S_ID_W'(axi_id);
      t.req.rtag = RTAG_W'(tag);
      t.req.excl = excl;
      t.req.scope = SCOPE_LINE;
      rtag_used[p][tag] = 1;
      if (op == OP_WRITE) begin
        slot = -1;
        for (int s = 0; s < WBUF_SLOTS; s++) if (slot < 0 && !slot_used[p][s]) slot = s;
        slot_used[p][slot] = 1;
        t.req.wslot = WSLOT_W'(slot);
        t.req.full_line = &wstrb;
        t.wdata = wdata;
        t.wstrb = wstrb;
        wb_data[p][slot] = wdata;
        wb_strb[p][slot] = wstrb;
      end
      t.uid = uid_next++;
      uid_of_key[rtag_key(p, tag)] = t.uid;
      port_q[p].push_back(t);
      return t.uid;
    endfunction

    // queue an engine request
    function void push_eng(logic [PORT_W-1:0] engine, op_e op, line_t line, int part, scope_e scope, int way);
      sbk_req_t r;
      r = '0;
      r.op = op;
      r.line = line;
      r.part = PART_W'(part);
      r.port = engine;
      r.scope = scope;
      r.way = WAY_W'(way);
      eng_q.push_back(r);
    endfunction

    // queue a prefetch of the trigger's line, partition and port
    function void push_pf(line_t line, int part, int port);
      sbk_req_t r;
      r = '0;
      r.op = OP_PREFETCH;
      r.line = line;
      r.part = PART_W'(part);
      r.port = PORT_W'(port);
      pf_q.push_back(r);
    endfunction

    function int outstanding();
      int n;
      n = model.pending.size() + eng_q.size() + model.eng_due.size() + model.preloads_waiting();
      n += pf_q.size() + model.prefetches_waiting() + model.pf_pending;
      for (int p = 0; p < NUM_PORTS; p++) n += port_q[p].size();
      for (int k = 0; k < EB_ENTRIES; k++) if (ebs_state[k] != EB_FREE) n++;
      n += job_line.size();
      return n;
    endfunction

    function bit pipeline_idle();
      for (int p = 0; p < NUM_PORTS; p++) if (port_inflight[p] != 0) return 0;
      return fill_fly.size() == 0 && corr_fly.size() == 0 && eng_inflight == 0 && pf_fly.size() == 0;
    endfunction

    function void clear_logs();
      dlog_cycle.delete();
      dlog_src.delete();
      dlog_accept.delete();
      dlog_line.delete();
      dlog_reason.delete();
      ilog_cycle.delete();
      ilog_src.delete();
      ilog_line.delete();
    endfunction

    // step helpers

    function void eb_newest(line_t line, output bit hit, output int idx, output bit full);
      int unsigned best;
      hit = 0;
      idx = 0;
      full = 0;
      best = 0;
      for (int k = 0; k < EB_ENTRIES; k++) begin
        if (ebs_state[k] != EB_FREE && ebs_line[k] == line && (!hit || ebs_seq[k] > best)) begin
          hit = 1;
          idx = k;
          full = ebs_full[k];
          best = ebs_seq[k];
        end
      end
    endfunction

    function bit xm_holds(logic [PORT_W-1:0] port, logic [S_ID_W-1:0] id, line_t line);
      for (int k = 0; k < XMON_ENTRIES; k++) begin
        if (xm_valid[k] && xm_port[k] == port && xm_id[k] == id && xm_line[k] == line) return 1;
      end
      return 0;
    endfunction

    function void xmon_commit(tb_req_t t, bit hit);
      int slot, oldest;
      bit performed;
      if (t.req.op == OP_READ) begin
        if (!t.req.excl) return;
        slot = -1;
        for (int k = 0; k < XMON_ENTRIES; k++) begin
          if (xm_valid[k] && xm_port[k] == t.req.port && xm_id[k] == t.req.axi_id) slot = k;
        end
        if (slot < 0) begin
          for (int k = 0; k < XMON_ENTRIES; k++) if (slot < 0 && !xm_valid[k]) slot = k;
        end
        if (slot < 0) begin
          oldest = 0;
          for (int k = 1; k < XMON_ENTRIES; k++) if (xm_age[k] < xm_age[oldest]) oldest = k;
          slot = oldest;
        end
        xm_valid[slot] = 1;
        xm_port[slot] = t.req.port;
        xm_id[slot] = t.req.axi_id;
        xm_line[slot] = t.req.line;
        xm_age[slot] = cycle;
        return;
      end
      performed = !t.req.excl || hit;
      if (!performed) return;
      for (int k = 0; k < XMON_ENTRIES; k++) begin
        if (xm_valid[k] && xm_line[k] == t.req.line) begin
          if (xm_port[k] != t.req.port || xm_id[k] != t.req.axi_id || t.req.excl) xm_valid[k] = 0;
        end
      end
    endfunction

    // the pins of stage D, and what the bench's wait order hides from source src with a request of
    // partition part
    function d_obs_t observe_d(line_t line, int src, int part);
      d_obs_t o;
      bit hit, full, victim_busy;
      int idx;
      o.alloc = pin.alloc;
      o.rec = pin.alloc_rec;
      o.grant_valid = pin.grant_valid;
      o.grant_idx = pin.grant_idx;
      o.claim = pin.claim;
      o.claim_idx = pin.claim_idx;
      o.claim_mshr = pin.claim_mshr;
      o.xmon_hit = pin.xmon_hit;
      o.mshr_hidden_may = model.order.mshr_hidden_may(src);
      o.mshr_hidden_must = model.order.mshr_hidden_must(src);
      o.quota_hidden = model.order.quota_hidden(src, part);
      o.eb_hidden = model.order.eb_hidden(src);
      // A relocating preload takes its entry in its first cycle at D and is decided a cycle later,
      // and the victim register is seen full until a cycle after its line went into the buffer.
      victim_busy = cycle <= last_data_cycle + 2;
      for (int k = 0; k < EB_ENTRIES; k++) if (ebs_state[k] == EB_WAIT_DATA) victim_busy = 1;
      o.eb_busy_may = !pin.grant_valid || (src == int'(SRC_ENGINE) && !grant_prev) || victim_busy;
      eb_newest(line, hit, idx, full);
      o.eb_hit = hit;
      o.eb_idx = EB_W'(idx);
      o.eb_full = full;
      return o;
    endfunction

    function void check_known();
      if ($isunknown(pin.dres.valid) || $isunknown(pin.init_done) || $isunknown(pin.req_ready) ||
          $isunknown(pin.fill_q_valid) || $isunknown(pin.correct_q_valid) || $isunknown(pin.rsp_valid) ||
          $isunknown(pin.ar_valid) || $isunknown(pin.alloc) || $isunknown(pin.claim) ||
          $isunknown(pin.data_valid) || $isunknown(pin.xmon_commit) || $isunknown(pin.wake))
        fail("bank control output unknown after reset");
      if (pin.dres.valid && $isunknown(pin.dres)) fail("stage D result unknown");
      if (pin.rsp_valid && ($isunknown(pin.rsp.port) || $isunknown(pin.rsp.rtag) || $isunknown(pin.rsp.resp)))
        fail("response fields unknown");
    endfunction

    // An outcome at D against the wait order as it stood before it, then the order updated. The
    // bank must give a free MSHR, quota unit or buffer entry only to the first of its order, and
    // must tell the buffer when the first of its buffer order is done at D.
    function void order_outcome(int src, bit accept, reason_e reason, int part, d_obs_t o, int refs_before);
      bit done;
      string who;
      who = $sformatf("source %0d %s at D (order:%s)", src, accept ? "accepted" : reason_name(reason),
                      model.order.describe());
      if (accept && model.next_ref != refs_before) begin
        if (o.mshr_hidden_must) fail($sformatf("%s took an MSHR while another source is first of the MSHR order", who));
        if (o.quota_hidden)
          fail($sformatf("%s took a quota unit of partition %0d while source %0d is first of its quota order", who, part,
                         model.order.quota_first(part)));
      end
      if (accept && pin.alloc && o.eb_hidden)
        fail($sformatf("%s took a buffer entry while source %0d is first of the buffer order", who, model.order.eb_first()));
      if (accept && (model.next_ref != refs_before || pin.alloc) && model.order.waiting() > 1 &&
          (model.order.waits(src, WAIT_MSHR) || model.order.waits(src, WAIT_QUOTA) || model.order.waits(src, WAIT_EB)))
        n_first_served++;
      if (!accept && (reason == RSN_MSHR_FULL && o.mshr_hidden_may || reason == RSN_QUOTA && o.quota_hidden ||
                      reason == RSN_EB_FULL && o.eb_hidden))
        n_order_hidden++;
      if (!accept && reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL} &&
          (model.order.eb_first() == src || model.order.quota_first(part) == src))
        n_order_first_refused++;
      done = src < int'(ORDER_SOURCES) && model.order.eb_first() == src &&
          (accept || reason != RSN_EB_FULL || (src == int'(SRC_ENGINE) && eng_took_entry));
      if (pin.eb_done !== done)
        fail($sformatf("%s: buffer done %0d, expected %0d", who, pin.eb_done, done));
      if (done) n_eb_done++;
      if (src == int'(SRC_ENGINE)) eng_took_entry = 0;
      model.order.decide(src, accept, reason, part);
    endfunction

    // stage D outcome; returns the source whose younger requests were killed, or -1
    function int handle_dres();
      int refs_before;
      tb_req_t t;
      sbk_req_t fr;
      d_obs_t o;
      sbk_dres_t d;
      int src;
      d = pin.dres;
      src = int'(d.src);
      dlog_cycle.push_back(cycle);
      dlog_src.push_back(src);
      dlog_accept.push_back(d.accept);
      dlog_reason.push_back(d.reason);
      if (src < NUM_PORTS && port_q[src].size() != 0) dlog_line.push_back(port_q[src][0].req.line);
      else if (src == int'(SRC_ENGINE) && eng_q.size() != 0) dlog_line.push_back(eng_q[0].line);
      else if (src == int'(SRC_FILL) && fill_fly.size() != 0) dlog_line.push_back(fill_fly[0].line);
      else if (src == int'(SRC_CORRECT) && corr_fly.size() != 0) dlog_line.push_back(corr_fly[0].line);
      else if (src == int'(SRC_PREFETCH) && pf_fly.size() != 0) dlog_line.push_back(pf_fly[0].line);
      else dlog_line.push_back('0);

      if (src < NUM_PORTS) begin
        if (port_inflight[src] == 0 || port_q[src].size() == 0) begin
          fail($sformatf("stage D decision for port %0d, which has nothing in flight", src));
          return -1;
        end
        t = port_q[src][0];
        o = observe_d(t.req.line, src, int'(t.req.part));
        refs_before = model.next_ref;
        if (!pin.xmon_valid || pin.xmon_line != t.req.line || pin.xmon_port != t.req.port ||
            pin.xmon_axi_id != t.req.axi_id || pin.xmon_write != (t.req.op == OP_WRITE) || pin.xmon_excl != t.req.excl)
          fail($sformatf("monitor lookup at D (valid %0d line %h port %0d id %0d) does not match port %0d rtag %0d line %h",
                         pin.xmon_valid, pin.xmon_line, pin.xmon_port, pin.xmon_axi_id, src, t.req.rtag, t.req.line));
        if (d.accept) begin
          n_accepts++;
          last_progress = cycle;
          last_port_cycle = cycle;
          last_port_line = t.req.line;
          last_port_part = t.req.part;
          if (model.port_accept(t, o)) begin
            if (!pin.xmon_commit) fail($sformatf("port %0d rtag %0d accepted without a monitor commit", src, t.req.rtag));
            xmon_commit(t, o.xmon_hit);
          end
          order_outcome(src, 1, d.reason, int'(t.req.part), o, refs_before);
          if (t.req.op == OP_WRITE) begin
            slot_used[src][t.req.wslot] = 0;
            wb_data[src][t.req.wslot] = rng_data();
            wb_strb[src][t.req.wslot] = strb_t'(rng64());
          end
          void'(port_q[src].pop_front());
          port_inflight[src]--;
          return -1;
        end
        n_rejects++;
        if (pin.xmon_commit) fail($sformatf("monitor commit for rejected port %0d rtag %0d", src, t.req.rtag));
        model.port_reject(t, d.reason, int'(d.mshr), o);
        order_outcome(src, 0, d.reason, int'(t.req.part), o, refs_before);
        port_inflight[src] = 0;
        port_blocked[src] = 1;
        port_rsn[src] = d.reason;
        port_rsn_mshr[src] = d.mshr;
        port_rsn_part[src] = t.req.part;
        return src;
      end
      if (pin.xmon_commit) fail("monitor commit for an internal pass");
      if (src == int'(SRC_PREFETCH)) begin
        bit near_set;
        int tight_min, tight_max;
        if (pf_fly.size() == 0) begin
          fail("stage D decision for the prefetch source, which has nothing in flight");
          return -1;
        end
        fr = pf_fly.pop_front();
        o = observe_d(fr.line, src, int'(fr.part));
        last_progress = cycle;
        n_prefetches++;
        if (!d.accept) fail($sformatf("prefetch of line %h refused with %s", fr.line, reason_name(d.reason)));
        if (pin.xmon_valid) fail($sformatf("monitor lookup for the prefetch of line %h", fr.line));
        if (pin.eb_done) fail("buffer done at the decision of a prefetch");
        near_set = 0;
        for (int i = 0; i < int'(dlog_cycle.size()) - 1; i++) begin
          if (dlog_cycle[i] + 5 >= cycle && model.set_of(dlog_line[i]) == model.set_of(fr.line)) near_set = 1;
        end
        tight_min = (prev_d_cycle + 1 == cycle) ? prev_alloc_min : 0;
        tight_max = (prev_d_cycle + 1 == cycle) ? prev_alloc_max : 0;
        model.pf_decide(fr, o, pf_snap_prev, tight_min, tight_max, near_set);
        prev_alloc_min = model.pf_room_min;
        prev_alloc_max = model.pf_room_max;
        return -1;
      end
      if (src == int'(SRC_ENGINE)) begin
        if (eng_inflight == 0 || eng_q.size() == 0) begin
          fail("stage D decision for the engine input, which has nothing in flight");
          return -1;
        end
        fr = eng_q[0];
        o = observe_d(fr.line, src, int'(fr.part));
        refs_before = model.next_ref;
        if (d.accept) begin
          n_accepts++;
          last_progress = cycle;
          model.eng_accept(fr, o);
          order_outcome(src, 1, d.reason, int'(fr.part), o, refs_before);
          void'(eng_q.pop_front());
          eng_inflight--;
          return -1;
        end
        n_rejects++;
        model.eng_reject(fr, d.reason, int'(d.mshr), o);
        order_outcome(src, 0, d.reason, int'(fr.part), o, refs_before);
        trace($sformatf("D reject engine op %0d line %h %s", fr.op, fr.line, reason_name(d.reason)));
        eng_inflight = 0;
        eng_blocked = 1;
        eng_rsn = d.reason;
        eng_rsn_mshr = d.mshr;
        eng_rsn_part = fr.part;
        return src;
      end
      if (src == int'(SRC_FILL)) begin
        if (fill_fly.size() == 0) begin
          fail("stage D decision for the fill requester, which has nothing in flight");
          return -1;
        end
        fr = fill_fly[0];
        o = observe_d(fr.line, src, int'(fr.part));
        refs_before = model.next_ref;
        if (d.accept) begin
          n_accepts++;
          last_progress = cycle;
          model.fill_accept(fr, o);
          order_outcome(src, 1, d.reason, int'(fr.part), o, refs_before);
          void'(fill_fly.pop_front());
          return -1;
        end
        n_rejects++;
        model.fill_reject(fr, d.reason, o);
        order_outcome(src, 0, d.reason, int'(fr.part), o, refs_before);
        fill_fly.delete();
        return src;
      end
      if (src == int'(SRC_CORRECT)) begin
        if (corr_fly.size() == 0) begin
          fail("stage D decision for the correction requester, which has nothing in flight");
          return -1;
        end
        fr = corr_fly[0];
        o = observe_d(fr.line, src, int'(fr.part));
        if (pin.eb_done) fail("buffer done at the decision of a correction pass");
        if (d.accept) begin
          n_accepts++;
          last_progress = cycle;
          model.correct_accept(fr, o);
          n_correct_passes++;
          void'(corr_fly.pop_front());
          return -1;
        end
        n_rejects++;
        if (o.alloc || o.claim) fail("rejected correction pass reserved or claimed an entry");
        note($sformatf("correction pass for line %h rejected %s", fr.line, reason_name(d.reason)));
        corr_fly.delete();
        return src;
      end
      fail($sformatf("stage D decision for source %0d, which never issued", src));
      return -1;
    endfunction

    function void handle_issue(int dropped);
      int src;
      if (!(pin.req_valid && pin.req_ready)) return;
      src = int'(pin.req_src);
      n_issues++;
      ilog_cycle.push_back(cycle);
      ilog_src.push_back(src);
      ilog_line.push_back(pin.req_req.line);
      trace($sformatf("issue source %0d op %0d line %h%s", src, pin.req_req.op, pin.req_req.line,
                      src == dropped ? " (killed)" : ""));
      if (src == dropped) return;
      if (src < NUM_PORTS) begin
        if (port_q[src].size() <= port_inflight[src]) begin
          fail($sformatf("issued port %0d beyond its queue", src));
          return;
        end
        if (pin.req_req != port_q[src][port_inflight[src]].req) fail($sformatf("issued request of port %0d is not its next", src));
        if (!issue_cycle.exists(port_q[src][port_inflight[src]].uid)) issue_cycle[port_q[src][port_inflight[src]].uid] = cycle;
        port_inflight[src]++;
        port_blocked[src] = 0;
      end else if (src == int'(SRC_ENGINE)) begin
        if (eng_q.size() <= eng_inflight) begin
          fail("issued the engine input beyond its queue");
          return;
        end
        if (pin.req_req != eng_q[eng_inflight]) fail("issued engine request is not its next");
        eng_inflight++;
        eng_blocked = 0;
      end else if (src == int'(SRC_FILL)) begin
        if (pin.req_req.op != OP_FILL) fail($sformatf("fill requester issued opcode %0d", pin.req_req.op));
        fill_fly.push_back(pin.req_req);
      end else if (src == int'(SRC_CORRECT)) begin
        if (pin.req_req.op != OP_CORRECT) fail($sformatf("correction requester issued opcode %0d", pin.req_req.op));
        if (pin.req_req.line != model.make_line(0, model.set_of(pin.req_req.line)))
          fail($sformatf("correction pass issued for line %h, which is not the set's line of tag 0", pin.req_req.line));
        model.corr.issued(model.set_of(pin.req_req.line), int'(pin.req_req.way));
        corr_fly.push_back(pin.req_req);
      end else if (src == int'(SRC_PREFETCH)) begin
        if (pf_q.size() == 0) begin
          fail("issued the prefetch source with nothing queued");
          return;
        end
        if (pin.req_req != pf_q[0]) fail("issued prefetch is not the oldest");
        pf_fly.push_back(pf_q.pop_front());
      end
      if (src <= int'(SRC_ENGINE)) begin
        if (src == int'(wrr_ptr)) begin
          wrr_count++;
        end else begin
          wrr_ptr = src;
          wrr_count = 1;
        end
        if (wrr_count >= ((pin.weight[wrr_ptr] == 0) ? 1 : int'(pin.weight[wrr_ptr]))) begin
          wrr_ptr = (wrr_ptr + 1) % (NUM_PORTS + 1);
          wrr_count = 0;
        end
      end
    endfunction

    function void start_fill_job(line_t line, int mshr);
      beats_t errs;
      errs = '0;
      if (fill_err_once.exists(line)) begin
        errs = fill_err_once[line];
        fill_err_once.delete(line);
      end else if (fill_err_pct != 0 && rng_percent(fill_err_pct)) begin
        bit others;
        others = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int i = 0; i < port_q[p].size(); i++) if (port_q[p][i].req.line == line) others = 1;
        end
        if (!others) begin
          errs = beats_t'(1 << rng_below(BEATS_PER_LINE));
          quarantine[line] = cycle;
        end
      end
      job_line.push_back(line);
      job_mshr.push_back(mshr);
      job_data.push_back(phys.read_data(line));
      job_poison.push_back(phys.read_poison(line));
      job_err.push_back(errs);
      job_ready.push_back(cycle + fill_lat_min + rng_below(fill_lat_max - fill_lat_min + 1));
      job_beat.push_back(0);
    endfunction

    function void eb_step();
      int pick;
      int free_list[$];
      // write-backs that complete
      for (int k = 0; k < EB_ENTRIES; k++) begin
        if (ebs_state[k] == EB_SENT && !hold_b && cycle >= ebs_b_cycle[k]) begin
          phys.write(ebs_line[k], ebs_data[k], ebs_strb[k], ebs_poison[k]);
          n_writebacks++;
          wb_done_line.push_back(ebs_line[k]);
          wb_done_strb.push_back(ebs_strb[k]);
          last_progress = cycle;
          for (int i = 0; i < MAX_TARGETS; i++) begin
            if (ebs_rec[k].target_valid[i]) begin
              model.eb_complete(int'(ebs_rec[k].targets[i].port), int'(ebs_rec[k].targets[i].rtag),
                                ebs_rec[k].targets[i].poisoned ? RESP_SLVERR : RESP_OKAY);
              if (int'(ebs_rec[k].targets[i].port) < NUM_PORTS)
                rtag_used[ebs_rec[k].targets[i].port][ebs_rec[k].targets[i].rtag] = 0;
            end
          end
          ebs_state[k] = EB_DONE;
        end
      end
      // the oldest entry of a line goes downstream, one at a time per line
      for (int k = 0; k < EB_ENTRIES; k++) begin
        bit older;
        if (ebs_state[k] != EB_WAIT_SEND) continue;
        older = 0;
        for (int j = 0; j < EB_ENTRIES; j++) begin
          if (j != k && ebs_state[j] != EB_FREE && ebs_state[j] != EB_DONE && ebs_line[j] == ebs_line[k] &&
              ebs_seq[j] < ebs_seq[k])
            older = 1;
        end
        if (!older) begin
          ebs_state[k] = EB_SENT;
          ebs_b_cycle[k] = cycle + eb_b_lat_min + rng_below(eb_b_lat_max - eb_b_lat_min + 1);
        end
      end
      // free entries with no forward left
      for (int k = 0; k < EB_ENTRIES; k++) begin
        if (ebs_state[k] == EB_DONE && ebs_claims[k] == 0) ebs_state[k] = EB_FREE;
      end
      // next forward, in claim order among entries whose data is in
      pick = -1;
      foreach (claim_idx_q[i]) begin
        if (pick < 0 && (ebs_state[claim_idx_q[i]] inside {EB_WAIT_SEND, EB_SENT, EB_DONE})) pick = i;
      end
      if (pick >= 0) begin
        int k;
        k = claim_idx_q[pick];
        out_fwd_valid = 1;
        out_fwd_mshr = MSHR_W'(claim_mshr_q[pick]);
        out_fwd_data = ebs_data[k];
        out_fwd_poison = ebs_poison[k];
        ebs_claims[k]--;
        claim_idx_q.delete(pick);
        claim_mshr_q.delete(pick);
      end else begin
        out_fwd_valid = 0;
        out_fwd_mshr = '0;
        out_fwd_data = '0;
        out_fwd_poison = '0;
      end
      // grant for the next cycle
      for (int k = 0; k < EB_ENTRIES; k++) if (ebs_state[k] == EB_FREE) free_list.push_back(k);
      if (free_list.size() != 0 && rng_percent(eb_grant_pct)) begin
        out_grant_valid = 1;
        out_grant_idx = EB_W'(free_list[rng_below(free_list.size())]);
      end else begin
        out_grant_valid = 0;
        out_grant_idx = '0;
      end
      out_data_ready = rng_percent(eb_data_ready_pct);
    endfunction

    // one beat per cycle; lines of different MSHRs may interleave, beats of one line stay in order
    function void fill_step();
      int pick;
      int ready_jobs[$];
      pick = -1;
      if (!hold_fill && !(fill_gap_pct != 0 && rng_percent(fill_gap_pct))) begin
        foreach (job_line[i]) if (job_ready[i] <= cycle) ready_jobs.push_back(i);
        foreach (ready_jobs[k]) if (pick < 0 && job_beat[ready_jobs[k]] != 0) pick = ready_jobs[k];
        if (ready_jobs.size() != 0 && (pick < 0 || rng_percent(fill_interleave_pct)))
          pick = ready_jobs[rng_below(ready_jobs.size())];
      end
      if (pick >= 0) begin
        int beat;
        beat = job_beat[pick];
        out_r_valid = 1;
        out_r_mshr = MSHR_W'(job_mshr[pick]);
        out_r_data = job_data[pick][beat*AXI_DATA_W+:AXI_DATA_W];
        out_r_last = (beat == BEATS_PER_LINE - 1);
        out_r_err = job_err[pick][beat];
        out_r_poison = job_poison[pick][2*beat+:2];
        wire_beat = beat;
        job_beat[pick]++;
        if (job_beat[pick] == BEATS_PER_LINE) begin
          job_line.delete(pick);
          job_mshr.delete(pick);
          job_data.delete(pick);
          job_poison.delete(pick);
          job_err.delete(pick);
          job_ready.delete(pick);
          job_beat.delete(pick);
        end
      end else begin
        out_r_valid = 0;
        out_r_last = 0;
        out_r_err = 0;
        out_r_poison = '0;
      end
      out_ar_ready = rng_percent(ar_ready_pct);
    endfunction

    function void update_outputs();
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_port_pending[p] = port_q[p].size() > port_inflight[p];
        out_port_next[p] = (port_q[p].size() > port_inflight[p]) ? port_q[p][port_inflight[p]].req : '0;
        out_port_blocked[p] = port_blocked[p];
        out_port_rsn[p] = port_rsn[p];
        out_port_rsn_mshr[p] = port_rsn_mshr[p];
        out_port_rsn_part[p] = port_rsn_part[p];
        out_port_stall[p] = port_gate[p] || (port_stall_pct != 0 && rng_percent(port_stall_pct));
      end
      out_hold = hold_req;
      out_eng_pending = eng_q.size() > eng_inflight && !eng_stall;
      out_eng_next = (eng_q.size() > eng_inflight) ? eng_q[eng_inflight] : '0;
      out_eng_blocked = eng_blocked;
      out_eng_rsn = eng_rsn;
      out_eng_rsn_mshr = eng_rsn_mshr;
      out_eng_rsn_part = eng_rsn_part;
      out_wrr_ptr = wrr_ptr;
      out_pf_pending = pf_q.size() != 0 && !pf_stall;
      out_pf_next = (pf_q.size() != 0) ? pf_q[0] : '0;
    endfunction

    // The bank's want of buffer ownership and its behind levels against the order as it stands
    // before this cycle's decision. Both may come from registers, so the order of one cycle back
    // is accepted as well.
    function void check_order_levels();
      bit want;
      logic [NUM_SOURCES-1:0] may, must, seen;
      model.order_tick();
      want = model.order.eb_first() >= 0;
      if (pin.eb_want) n_want_cycles++;
      if (pin.eb_want !== want && pin.eb_want !== want_prev)
        fail($sformatf("buffer want %0d, expected %0d (order:%s)", pin.eb_want, want, model.order.describe()));
      may = model.order.behind(0);
      must = model.order.behind(1);
      seen = pin.wake.behind;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if ((seen[s] && !may[s] && !behind_may_prev[s]) || (!seen[s] && must[s] && behind_must_prev[s]))
          fail($sformatf("source %0d behind %0d, expected %0d to %0d (order:%s)", s, seen[s], must[s], may[s],
                         model.order.describe()));
      end
      want_prev = want;
      behind_may_prev = may;
      behind_must_prev = must;
    endfunction

    // The correction requester and the patrol slot level come from registers, so they equal the
    // slot model as it stood after the cycle before.
    function void check_corr_levels();
      if (pin.correct_q_valid !== model.corr.requester_valid())
        fail($sformatf("correction requester valid %0d, expected %0d", pin.correct_q_valid,
                       model.corr.requester_valid()));
      if (pin.wake.correct_free !== model.corr.patrol_free())
        fail($sformatf("patrol slot free %0d, expected %0d", pin.wake.correct_free, model.corr.patrol_free()));
    endfunction

    // one clock edge: pin holds the values of the cycle that ends here

    function void step();
      int dropped;
      pf_snap_t snap_now;
      cycle++;
      check_known();

      // registered events and results of the decision one cycle back
      if (pin.perf.hit || pin.perf.miss) begin
        if (pin.perf.hit && pin.perf.miss) fail("counter event is both a hit and a miss");
        if (last_port_cycle != cycle - 1 || pin.perf.req_line != last_port_line || pin.perf.req_part != last_port_part)
          fail($sformatf("hit or miss event for line %h partition %0d, the port request performed last cycle was line %h partition %0d @%0d",
                         pin.perf.req_line, pin.perf.req_part, last_port_line, last_port_part, last_port_cycle));
      end
      if (pin.perf.hit) perf_hit[pin.perf.req_part]++;
      if (pin.perf.miss) perf_miss[pin.perf.req_part]++;
      if (pin.perf.occ_inc) perf_occ_inc[pin.perf.occ_inc_part]++;
      for (int w = 0; w < MAX_WAYS; w++) if (pin.perf.occ_dec[w]) perf_occ_dec[pin.perf.occ_dec_part[w]]++;
      if (pin.perf.writeback) perf_writeback[pin.perf.writeback_part]++;
      if (pin.perf.pf_issued) perf_pf_issued[pin.perf.pf_part]++;
      if (pin.perf.pf_useful) perf_pf_useful[pin.perf.pf_part]++;
      if (pin.perf.pf_issued && pin.perf.pf_useful) fail("prefetch event both issued and useful");
      model.pf_resolve(pin.perf.pf_issued, pin.perf.pf_part);
      model.check_result(pin.eng);
      check_order_levels();
      check_corr_levels();

      // stage D and issue; the prefetch terms of C saw the MSHRs of the cycle before
      dropped = -1;
      snap_now = model.pf_snapshot();
      if (pin.dres.valid) begin
        bit may_alloc;
        may_alloc = int'(pin.dres.src) < NUM_PORTS
            || (pin.dres.src == SRC_ENGINE && eng_q.size() != 0 && eng_q[0].op == OP_PRELOAD);
        dropped = handle_dres();
        if (pin.dres.src != SRC_PREFETCH) begin
          prev_alloc_min = may_alloc;
          prev_alloc_max = may_alloc;
        end
        prev_d_cycle = cycle;
      end else if (pin.alloc && eng_inflight != 0 && eng_q.size() != 0) begin
        if (model.order.eb_hidden(int'(SRC_ENGINE)))
          fail($sformatf("relocating preload took a buffer entry while source %0d is first of the buffer order (order:%s)",
                         model.order.eb_first(), model.order.describe()));
        eng_took_entry = 1;
        model.reloc_evict(eng_q[0], observe_d(eng_q[0].line, int'(SRC_ENGINE), int'(eng_q[0].part)));
        if (pin.claim) fail("eviction buffer claim without a stage D decision");
        if (pin.xmon_commit) fail("monitor commit without a stage D decision");
        if (pin.eb_done) fail("buffer done without a stage D decision");
      end else begin
        if (pin.eb_done) fail("buffer done without a stage D decision");
        if (pin.alloc) fail("eviction buffer reservation without a stage D decision");
        if (pin.claim) fail("eviction buffer claim without a stage D decision");
        if (pin.xmon_commit) fail("monitor commit without a stage D decision");
      end
      pf_snap_prev = snap_now;
      handle_issue(dropped);
      model.corr.cycle_end();
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pin.req_valid && pin.req_ready && pin.req_src == SRC_FILL && gate_on_fill[p] >= 0) begin
          ungate_at[p] = cycle + gate_on_fill[p];
          gate_on_fill[p] = -1;
        end
        if (pin.req_valid && pin.req_ready && pin.req_src == SRC_ENGINE && gate_on_engine[p] >= 0) begin
          ungate_at[p] = cycle + gate_on_engine[p];
          gate_on_engine[p] = -1;
        end
        if (pin.req_valid && pin.req_ready && pin.req_src == SRC_PREFETCH && gate_on_prefetch[p] >= 0) begin
          ungate_at[p] = cycle + gate_on_prefetch[p];
          gate_on_prefetch[p] = -1;
        end
        if (ungate_at[p] != 0 && cycle >= ungate_at[p]) begin
          port_gate[p] = 0;
          ungate_at[p] = 0;
        end
      end

      // fill data on the wires in this cycle
      if (pin.r_valid) begin
        last_progress = cycle;
        model.fill_beat(int'(pin.r_mshr), wire_beat, pin.r_data, pin.r_err, pin.r_poison, pin.r_last);
      end

      // forward on the wires in this cycle
      if (pin.fwd_valid) begin
        n_forwards++;
        last_progress = cycle;
        model.forward(int'(pin.fwd_mshr), pin.fwd_data, pin.fwd_poison);
      end

      // victim register into the buffer
      if (pin.data_valid && pin.data_ready) begin
        int k;
        k = int'(pin.data.idx);
        last_progress = cycle;
        if (ebs_state[k] != EB_WAIT_DATA) begin
          fail($sformatf("eviction buffer data for entry %0d in state %0d", k, ebs_state[k]));
        end else begin
          ebs_data[k] = pin.data.data;
          ebs_strb[k] = pin.data.strb;
          ebs_poison[k] = pin.data.poison;
          ebs_state[k] = EB_WAIT_SEND;
        end
        last_data_cycle = cycle;
        model.eb_data(k, pin.data.data, pin.data.strb, pin.data.poison);
      end

      // reservations and claims made at D in this cycle
      if (pin.alloc) begin
        int k;
        k = int'(pin.grant_idx);
        if (!pin.grant_valid) fail("eviction buffer reservation without a grant");
        else if (ebs_state[k] != EB_FREE) fail($sformatf("eviction buffer entry %0d reserved while in use", k));
        else begin
          ebs_state[k] = EB_WAIT_DATA;
          ebs_line[k] = pin.alloc_rec.line;
          ebs_full[k] = pin.alloc_rec.full;
          ebs_rec[k] = pin.alloc_rec;
          ebs_seq[k] = ++eb_seq_next;
          ebs_claims[k] = 0;
        end
      end
      if (pin.claim) begin
        int k;
        k = int'(pin.claim_idx);
        if (ebs_state[k] == EB_FREE || !ebs_full[k])
          fail($sformatf("claim of eviction buffer entry %0d, which is not a full entry", k));
        ebs_claims[k]++;
        claim_idx_q.push_back(k);
        claim_mshr_q.push_back(int'(pin.claim_mshr));
      end

      // response to the ports; valid is held until taken
      if (rsp_pending && !pin.rsp_valid) fail("response valid dropped before it was taken");
      if (rsp_pending && pin.rsp_valid && pin.rsp != rsp_held) fail("response changed before it was taken");
      if (pin.rsp_valid) begin
        int key;
        key = rtag_key(int'(pin.rsp.port), int'(pin.rsp.rtag));
        if (uid_of_key.exists(key) && !first_valid_cycle.exists(uid_of_key[key])) first_valid_cycle[uid_of_key[key]] = cycle;
      end
      if (pin.rsp_valid && pin.rsp_ready) begin
        n_responses++;
        last_progress = cycle;
        void'(model.response(pin.rsp));
        if (int'(pin.rsp.port) < NUM_PORTS) rtag_used[pin.rsp.port][pin.rsp.rtag] = 0;
        rsp_pending = 0;
      end else begin
        rsp_pending = pin.rsp_valid;
        rsp_held = pin.rsp;
      end

      // fill read address
      if (pin.ar_valid && pin.ar_ready) begin
        n_fill_reads++;
        if (int'(line_bank(pin.ar_line, $clog2(num_banks))) != bank_index)
          fail($sformatf("fill read of line %h, which belongs to another bank", pin.ar_line));
        for (int k = 0; k < EB_ENTRIES; k++) begin
          if (ebs_state[k] != EB_FREE && ebs_state[k] != EB_DONE && ebs_line[k] == pin.ar_line)
            fail($sformatf("fill read of line %h while eviction buffer entry %0d of it is not yet written", pin.ar_line, k));
        end
        model.fill_ar(pin.ar_line, int'(pin.ar_mshr));
        start_fill_job(pin.ar_line, int'(pin.ar_mshr));
      end

      // events
      if (pin.err.valid) begin
        err_events[pin.err.etype]++;
        trace($sformatf("error event type %0d line %h bank %0d set %0d way %0d", pin.err.etype, pin.err.line,
                        pin.err.bank, pin.err.set, pin.err.way));
      end

      grant_prev = pin.grant_valid;
      eb_step();
      fill_step();
      out_rsp_ready = rng_percent(rsp_ready_pct);

      // a quarantined line comes back once its failed MSHR has answered
      begin
        line_t done[$];
        foreach (quarantine[line]) begin
          bit busy;
          busy = 0;
          foreach (model.mshrs[i]) begin
            if (model.mshrs[i].line == line && (model.mshrs[i].state == M_ACTIVE || model.mshrs[i].rsp_left != 0))
              busy = 1;
          end
          if (!busy && cycle > quarantine[line] + 4) done.push_back(line);
        end
        foreach (done[i]) quarantine.delete(done[i]);
      end

      model.garbage();
      update_outputs();

      // cycle watchdog
      if (!hold_b && !hold_fill && !hold_req && outstanding() != 0 && cycle - last_progress > watchdog_limit) begin
        fail($sformatf("watchdog: no progress for %0d cycles with %0d items outstanding", watchdog_limit, outstanding()));
        dump();
        model.report();
        $fatal(1, "bank testbench: hang");
      end
    endfunction

    // state for a hang report
    function void dump();
      mshr_c m;
      $display("--- bench state @%0d", cycle);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_q[p].size() != 0)
          $display("port %0d: %0d queued, %0d in flight, blocked %0d on %s (mshr %0d part %0d), head line %h op %0d", p,
                   port_q[p].size(), port_inflight[p], port_blocked[p], reason_name(port_rsn[p]), port_rsn_mshr[p],
                   port_rsn_part[p], port_q[p][0].req.line, port_q[p][0].req.op);
      end
      $display("wake: mshr_free %0d quota_free %h mshr_busy %h eb_free %0d correct_free %0d", pin.wake.mshr_free,
               pin.wake.quota_free, pin.wake.mshr_busy, pin.wake.eb_free, pin.wake.correct_free);
      $display("fill requester valid %0d; correction valid %0d; bank ready %0d", pin.fill_q_valid, pin.correct_q_valid,
               pin.req_ready);
      if (eng_q.size() != 0)
        $display("engine: %0d queued, %0d in flight, blocked %0d on %s (mshr %0d), head op %0d line %h", eng_q.size(),
                 eng_inflight, eng_blocked, reason_name(eng_rsn), eng_rsn_mshr, eng_q[0].op, eng_q[0].line);
      foreach (model.mshrs[i]) begin
        m = model.mshrs[i];
        if (m.state == M_ACTIVE || m.rsp_left != 0)
          $display("mshr line %h idx %0d state %0d data %0d targets %0d left %0d read %0d claimed %0d partial %0d", m.line,
                   m.dut_idx, m.state, m.data_ready, m.ntargets, m.rsp_left, m.has_read, m.claimed, m.partial_eb);
      end
      for (int k = 0; k < EB_ENTRIES; k++) begin
        if (ebs_state[k] != EB_FREE)
          $display("eb %0d line %h state %0d full %0d claims %0d", k, ebs_line[k], ebs_state[k], ebs_full[k],
                   ebs_claims[k]);
      end
      $display("fill jobs %0d", job_line.size());
      $display("wait order:%s", model.order.describe());
    endfunction
  endclass

endpackage
