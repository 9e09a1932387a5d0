#include "harness.h"

#include <algorithm>
#include <cinttypes>

#include "Vsbk_llc.h"
#include "dut_io.h"
#include "sbk_llc_regs.h"
#include "verilated.h"

namespace sbk {

std::string Build::name() const {
  char buf[128];
  snprintf(buf, sizeof buf, "banks %d, ways %d, MSHRs per bank %d, sampled sets %d, partitions %d", num_banks,
           num_ways, mshrs_per_bank, umon_sampled_sets, num_partitions);
  return buf;
}

Harness::Harness(int argc, char** argv, uint64_t seed) {
  env.rng.seed(seed);
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  dut_ = new Vsbk_llc{ctx_};
  mem = std::make_unique<MemSlave>(env, errors, build.num_banks, build.mshrs_per_bank);
  apb = std::make_unique<ApbMaster>(env);
  sb = std::make_unique<Scoreboard>(env);
  ModelConfig mc;
  mc.num_banks = build.num_banks;
  mc.num_ways = build.num_ways;
  mc.mshrs_per_bank = build.mshrs_per_bank;
  mc.num_partitions = build.num_partitions;
  model = std::make_unique<CacheModel>(mc);
  model->set_downstream(
      [this](uint64_t line, bool write) { return write ? errors.write_resp(line) : errors.read_resp(line); });
  for (int p = 0; p < kNumPorts; p++) {
    ports[size_t(p)] = std::make_unique<AxiMaster>(env, p);
    AxiMaster& m = *ports[size_t(p)];
    m.on_write_addr = [this](AxiTxn& t) {
      if (check_data && t.user < build.num_partitions) sb->write_started(t);
    };
    m.on_read_beat = [this](AxiTxn& t, int beat) {
      responses_++;
      const int resp = t.rresp[size_t(beat)];
      const bool good = resp == kOkay || resp == kExOkay;
      if (check_responses) {
        const std::vector<AxiBeat> beats = t.burst.expand();
        const uint64_t line = line_of(beats[size_t(beat)].byte_addr(beats[size_t(beat)].lane_lo));
        const int want = t.user >= build.num_partitions ? kSlvErr
                         : (t.lock && t.burst.within_one_line()) ? kExOkay
                                                                  : kOkay;
        const bool fill_error = resp == kSlvErr && errors.read_resp(line) != kOkay;
        if (resp != want && !(want != kSlvErr && fill_error))
          env.fail("port %d id %d read 0x%llx beat %d: RRESP %d, expected %d", t.port, t.id,
                   (unsigned long long)t.burst.addr, beat, resp, want);
      }
      if (check_data && good && t.user < build.num_partitions) sb->check_read_beat(t, beat);
      if (t.user >= build.num_partitions)
        for (int lane = 0; lane < 16; lane++)
          if (t.rdata[size_t(beat)][size_t(lane)]) {
            env.fail("port %d id %d read with partition %d beat %d: data not zero", t.port, t.id, t.user, beat);
            break;
          }
    };
    m.on_write_resp = [this](AxiTxn& t) {
      responses_++;
      write_done(t);
    };
  }
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->eval();
}

Harness::~Harness() {
  dut_->final();
#if VM_COVERAGE
  if (!coverage_file.empty()) ctx_->coveragep()->write(coverage_file.c_str());
#endif
  delete dut_;
  delete ctx_;
}

void Harness::write_done(AxiTxn& t) {
  const bool single = t.lock && t.burst.within_one_line();
  bool error_line = false;
  for (const LineRun& run : t.burst.line_requests()) error_line = error_line || errors.any_error(run.line);
  bool performed = true;
  bool certain = true;
  bool legal = true;
  if (t.user >= build.num_partitions) {
    performed = false;
    legal = t.bresp == kSlvErr;
  } else if (t.bresp == kExOkay) {
    legal = single;
  } else if (t.bresp == kOkay) {
    performed = !single;
  } else if (t.bresp == kSlvErr) {
    certain = false;
    legal = error_line;
  } else {
    certain = false;
    legal = false;
  }
  if (check_responses && !legal)
    env.fail("port %d id %d write 0x%llx len %d%s partition %d: BRESP %d is not legal", t.port, t.id,
             (unsigned long long)t.burst.addr, t.burst.len, t.lock ? " exclusive" : "", t.user, t.bresp);
  if (check_data) sb->write_finished(t, performed, certain);
}

void Harness::reset_checks() {
  Vsbk_llc* d = dut_;
  const uint32_t readies = uint32_t(d->s_awready | d->s_wready | d->s_arready);
  // every ready and valid output, pready and the interrupts are 0 while rst_n is low
  if (env.in_reset && (was_in_reset_ || check_first_reset_cycle)) {
    const bool first = !was_in_reset_;
    if (readies)
      env.fail("reset%s: s_awready %x s_wready %x s_arready %x", first ? " (first cycle)" : "", d->s_awready,
               d->s_wready, d->s_arready);
    if (d->s_rvalid || d->s_bvalid)
      env.fail("reset%s: s_rvalid %x s_bvalid %x", first ? " (first cycle)" : "", d->s_rvalid, d->s_bvalid);
    if (d->m_arvalid || d->m_awvalid || d->m_wvalid || d->m_rready || d->m_bready)
      env.fail("reset%s: m_arvalid %d m_awvalid %d m_wvalid %d m_rready %d m_bready %d", first ? " (first cycle)" : "",
               d->m_arvalid, d->m_awvalid, d->m_wvalid, d->m_rready, d->m_bready);
    if (d->pready || d->irq_err || d->irq_epoch || d->irq_done)
      env.fail("reset%s: pready %d irq_err %d irq_epoch %d irq_done %d", first ? " (first cycle)" : "", d->pready,
               d->irq_err, d->irq_epoch, d->irq_done);
  }
  if (sweep_ && !env.in_reset) {
    if (readies && !first_ready_cycle_) first_ready_cycle_ = env.cycle;
    if ((d->s_awready | d->s_arready) && !first_addr_ready_cycle_) first_addr_ready_cycle_ = env.cycle;
    if (!first_ready_cycle_ && (d->s_rvalid || d->s_bvalid || d->m_arvalid || d->m_awvalid || d->m_wvalid))
      env.fail("reset sweep: a valid is high before any port accepted a transfer");
  }
}

void Harness::tick() {
  Vsbk_llc* d = dut_;
  d->rst_n = !env.in_reset;
  for (auto& p : ports) p->drive(d);
  mem->drive(d);
  apb->drive(d);
  d->clk = 0;
  d->eval();
  ctx_->timeInc(1);

  reset_checks();
  for (auto& p : ports) p->sample(d);
  mem->sample(d);
  apb->sample(d);

  d->clk = 1;
  d->eval();
  ctx_->timeInc(1);
  was_in_reset_ = env.in_reset;
  env.cycle++;

  if (responses_ != seen_responses_ || !busy()) {
    seen_responses_ = responses_;
    last_progress_ = env.cycle;
  }
  if (!hung_ && env.cycle - last_progress_ > watchdog) {
    hung_ = true;
    env.fail("watchdog: no response for %" PRIu64 " cycles with transactions outstanding", watchdog);
    for (auto& p : ports)
      if (p->busy()) printf("  %s\n", p->describe().c_str());
    if (!mem->idle()) printf("  %s\n", mem->describe().c_str());
  }
  if (check_data && env.cycle - last_prune_ >= 4096) {
    uint64_t oldest = env.cycle;
    for (auto& p : ports) oldest = std::min(oldest, p->oldest_read_start());
    sb->prune(oldest);
    last_prune_ = env.cycle;
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung_; i++) tick();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = env.cycle;
  while (!done()) {
    if (hung_) return false;
    if (env.cycle - start > limit) {
      env.fail("%s: not done after %" PRIu64 " cycles", what, limit);
      for (auto& p : ports)
        if (p->busy()) printf("  %s\n", p->describe().c_str());
      if (!mem->idle()) printf("  %s\n", mem->describe().c_str());
      hung_ = true;
      return false;
    }
    tick();
  }
  return true;
}

bool Harness::busy() const {
  for (auto& p : ports)
    if (p->busy()) return true;
  return !apb->idle();
}

int Harness::outstanding() const {
  int n = 0;
  for (auto& p : ports) n += p->busy();
  return n;
}

bool Harness::drain(uint64_t limit) { return run_until([this] { return !busy(); }, limit, "drain"); }

// idle ports and memory, and no downstream transfer for the last quiet cycles
bool Harness::quiesce(uint64_t quiet, uint64_t limit) {
  const uint64_t start = env.cycle;
  return run_until(
      [&] { return !busy() && mem->idle() && env.cycle - std::max(start, mem->last_activity()) >= quiet; }, limit,
      "quiesce");
}

// the specification lets a testbench call more than 600 cycles without INIT_DONE a hang
static constexpr uint64_t kInitLimit = 600;

bool Harness::reset(int cycles) {
  env.in_reset = true;
  for (auto& p : ports) p->drop_all();
  apb->drop_all();
  mem->reset();
  mem->ready_checks = false;
  for (int i = 0; i < cycles; i++) tick();
  env.in_reset = false;
  reset_release_cycle_ = env.cycle;
  sweep_ = true;
  first_ready_cycle_ = 0;
  first_addr_ready_cycle_ = 0;
  init_done_cycle_ = 0;
  hung_ = false;
  sb->rebase(mem->image);
  model->reset();
  model->memory() = mem->image;
  if (after_release_) after_release_();

  // poll STATUS back to back; no port may take a transfer while it reads 0
  uint64_t last_zero = 0;
  bool done = false;
  const uint64_t start = env.cycle;
  while (!done && env.cycle - start < kInitLimit) {
    bool answered = false;
    uint32_t value = 0;
    uint64_t at = 0;
    apb->push(ApbOp{false, SBK_STATUS_OFFSET, 0, 0xF, [&](uint32_t v, bool, uint64_t c) {
                      answered = true;
                      value = v;
                      at = c;
                    }});
    while (!answered && env.cycle - start < kInitLimit + 8) tick();
    if (!answered) break;
    if (value & SBK_STATUS_INIT_DONE_MASK) {
      done = true;
      init_done_cycle_ = at;
    } else {
      last_zero = at;
    }
  }
  sweep_ = false;
  if (!done) {
    env.fail("reset: STATUS.INIT_DONE not set %" PRIu64 " cycles after reset", env.cycle - start);
    return false;
  }
  if (first_ready_cycle_ && first_ready_cycle_ <= last_zero)
    env.fail("reset: a port ready at cycle %" PRIu64 " while STATUS.INIT_DONE read 0 at cycle %" PRIu64,
             first_ready_cycle_, last_zero);
  mem->ready_checks = true;
  last_progress_ = env.cycle;
  return true;
}

uint32_t Harness::reg_read(uint32_t addr) {
  bool done = false;
  uint32_t value = 0;
  apb->push(ApbOp{false, addr, 0, 0xF, [&](uint32_t v, bool, uint64_t) {
                    done = true;
                    value = v;
                  }});
  run_until([&] { return done; }, 1000, "APB read");
  return value;
}

void Harness::reg_write(uint32_t addr, uint32_t data) {
  bool done = false;
  apb->push(ApbOp{true, addr, data, 0xF, [&](uint32_t, bool, uint64_t) { done = true; }});
  run_until([&] { return done; }, 1000, "APB write");
}

void Harness::reg_read_async(uint32_t addr, std::function<void(uint32_t, bool, uint64_t)> done) {
  apb->push(ApbOp{false, addr, 0, 0xF, done});
}

void Harness::reg_write_async(uint32_t addr, uint32_t data) { apb->push(ApbOp{true, addr, data, 0xF, nullptr}); }

void Harness::write_mask(int partition, uint32_t mask) {
  reg_write(SBK_MASK_SHADOW_OFFSET(partition), mask);
  model->write_shadow_mask(partition, mask);
}

void Harness::commit_masks() {
  reg_write(SBK_COMMIT_OFFSET, 1);
  model->commit_masks();
}

TxnPtr Harness::make_read(int port, int id, int user, const AxiBurst& b, bool lock) {
  auto t = std::make_shared<AxiTxn>();
  t->serial = ++serial_;
  t->port = port;
  t->id = id;
  t->user = user;
  t->burst = b;
  t->lock = lock;
  return t;
}

TxnPtr Harness::make_write(int port, int id, int user, const AxiBurst& b, bool lock) {
  TxnPtr t = make_read(port, id, user, b, lock);
  t->write = true;
  fill_write(*t, false);
  return t;
}

void Harness::fill_write(AxiTxn& t, bool sparse) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  t.wdata.assign(beats.size(), {});
  t.wstrb.assign(beats.size(), 0);
  for (size_t n = 0; n < beats.size(); n++) {
    for (auto& byte : t.wdata[n]) byte = uint8_t(env.rng());
    uint16_t lanes = 0;
    for (int l = beats[n].lane_lo; l <= beats[n].lane_hi; l++) lanes |= uint16_t(1u << l);
    uint16_t s = lanes;
    if (sparse) {
      s = uint16_t(env.rng()) & lanes;
      if (!s) s = lanes;
    }
    t.wstrb[n] = s;
  }
}

void Harness::issue(const TxnPtr& t) {
  if (!hung_) ports[size_t(t->port)]->push(t);
}

bool Harness::compare_downstream(size_t log_mark, const std::string& what) {
  std::vector<DownOp> want = model->take_down_ops();
  std::vector<uint64_t> fills_want, fills_seen;
  struct W {
    uint64_t line, strobe;
    LineData data;
  };
  std::vector<W> writes_want, writes_seen;
  for (const DownOp& op : want) {
    if (op.kind == DownOp::kFill)
      fills_want.push_back(op.line);
    else
      writes_want.push_back(W{op.line, op.strobe, op.data});
  }
  for (size_t i = log_mark; i < mem->log.size(); i++) {
    const DownEvent& e = mem->log[i];
    if (e.kind == DownEvent::kRead)
      fills_seen.push_back(e.line);
    else
      writes_seen.push_back(W{e.line, e.strobe, e.data});
  }
  std::sort(fills_want.begin(), fills_want.end());
  std::sort(fills_seen.begin(), fills_seen.end());
  auto by_line = [](const W& a, const W& b) { return a.line < b.line; };
  std::stable_sort(writes_want.begin(), writes_want.end(), by_line);
  std::stable_sort(writes_seen.begin(), writes_seen.end(), by_line);
  bool ok = fills_want == fills_seen && writes_want.size() == writes_seen.size();
  for (size_t i = 0; ok && i < writes_want.size(); i++) {
    ok = writes_want[i].line == writes_seen[i].line && writes_want[i].strobe == writes_seen[i].strobe;
    for (int b = 0; ok && b < 64; b++)
      if ((writes_want[i].strobe >> b) & 1) ok = writes_want[i].data[size_t(b)] == writes_seen[i].data[size_t(b)];
  }
  if (!ok) {
    std::string s;
    char buf[96];
    s += "fills expected:";
    for (uint64_t l : fills_want) snprintf(buf, sizeof buf, " %llx", (unsigned long long)l), s += buf;
    s += "; seen:";
    for (uint64_t l : fills_seen) snprintf(buf, sizeof buf, " %llx", (unsigned long long)l), s += buf;
    s += "; writes expected:";
    for (const W& w : writes_want)
      snprintf(buf, sizeof buf, " %llx/%016llx", (unsigned long long)w.line, (unsigned long long)w.strobe), s += buf;
    s += "; seen:";
    for (const W& w : writes_seen)
      snprintf(buf, sizeof buf, " %llx/%016llx", (unsigned long long)w.line, (unsigned long long)w.strobe), s += buf;
    if (fills_want == fills_seen && writes_want.size() == writes_seen.size()) s += " (write data differs)";
    env.fail("%s: downstream traffic differs from the model: %s", what.c_str(), s.c_str());
  }
  return ok;
}

bool Harness::exact_read(int port, int id, int user, const AxiBurst& b, bool lock, ReadResult* out) {
  if (!quiesce()) return false;
  model->take_down_ops();
  const size_t mark = mem->log.size();
  ReadResult want = model->read(port, id, user, b, lock);
  if (out) *out = want;
  TxnPtr t = make_read(port, id, user, b, lock);
  issue(t);
  if (!run_until([&] { return t->done; }, 100000, "exact read")) return false;
  exact_ops++;
  bool ok = true;
  const std::vector<AxiBeat> beats = b.expand();
  char what[160];
  snprintf(what, sizeof what, "port %d id %d read 0x%llx len %d size %d burst %d%s", port, id,
           (unsigned long long)b.addr, b.len, b.size, b.burst, lock ? " exclusive" : "");
  for (size_t n = 0; n < beats.size() && ok; n++) {
    if (t->rresp[n] != want.beat_resp[n]) {
      env.fail("%s beat %zu: RRESP %d, model %d", what, n, t->rresp[n], want.beat_resp[n]);
      ok = false;
    }
    // data of a failed fill is not defined; a partition error returns zeros
    if (want.beat_resp[n] == kSlvErr && user < build.num_partitions) continue;
    for (int lane = 0; lane < 16 && ok; lane++) {
      if (t->rdata[n][size_t(lane)] != want.beat_data[n][size_t(lane)]) {
        env.fail("%s beat %zu lane %d: data %02x, model %02x", what, n, lane, t->rdata[n][size_t(lane)],
                 want.beat_data[n][size_t(lane)]);
        ok = false;
      }
    }
  }
  if (!quiesce()) return false;
  ok = compare_downstream(mark, what) && ok;
  std::string inv = model->check_invariants();
  if (!inv.empty()) {
    env.fail("model invariant: %s", inv.c_str());
    ok = false;
  }
  return ok;
}

bool Harness::exact_write(int port, int id, int user, const AxiBurst& b,
                          const std::vector<std::array<uint8_t, 16>>& data, const std::vector<uint16_t>& strobes,
                          bool lock, WriteResult* out) {
  if (!quiesce()) return false;
  model->take_down_ops();
  const size_t mark = mem->log.size();
  WriteResult want = model->write(port, id, user, b, lock, data, strobes);
  if (out) *out = want;
  TxnPtr t = make_read(port, id, user, b, lock);
  t->write = true;
  t->wdata = data;
  t->wstrb = strobes;
  issue(t);
  if (!run_until([&] { return t->done; }, 100000, "exact write")) return false;
  exact_ops++;
  char what[160];
  snprintf(what, sizeof what, "port %d id %d write 0x%llx len %d size %d burst %d%s", port, id,
           (unsigned long long)b.addr, b.len, b.size, b.burst, lock ? " exclusive" : "");
  bool ok = true;
  if (t->bresp != want.bresp) {
    env.fail("%s: BRESP %d, model %d", what, t->bresp, want.bresp);
    ok = false;
  }
  if (!quiesce()) return false;
  ok = compare_downstream(mark, what) && ok;
  std::string inv = model->check_invariants();
  if (!inv.empty()) {
    env.fail("model invariant: %s", inv.c_str());
    ok = false;
  }
  return ok;
}

static AxiBurst whole_line(uint64_t line) {
  AxiBurst b;
  b.addr = line << 6;
  b.len = 3;
  b.size = 4;
  b.burst = kIncr;
  return b;
}

bool Harness::exact_line_read(int port, int id, int user, uint64_t line, Outcome* outcome) {
  ReadResult r;
  const bool ok = exact_read(port, id, user, whole_line(line), false, &r);
  if (outcome && !r.lines.empty()) *outcome = r.lines[0].outcome;
  return ok;
}

bool Harness::exact_line_write(int port, int id, int user, uint64_t line, uint64_t strobe, Outcome* outcome) {
  std::vector<std::array<uint8_t, 16>> data(4);
  std::vector<uint16_t> strb(4);
  for (int n = 0; n < 4; n++) {
    for (auto& byte : data[size_t(n)]) byte = uint8_t(env.rng());
    strb[size_t(n)] = uint16_t(strobe >> (16 * n));
  }
  WriteResult r;
  const bool ok = exact_write(port, id, user, whole_line(line), data, strb, false, &r);
  if (outcome && !r.lines.empty()) *outcome = r.lines[0].outcome;
  return ok;
}

void Harness::print_result(const char* name, double value, const char* unit, const char* rule, bool pass) {
  printf("RESULT %s = %.3f %s (requirement %s): %s\n", name, value, unit, rule, pass ? "met" : "MISSED");
}

std::string Harness::status_line() const {
  char buf[256];
  snprintf(buf, sizeof buf,
           "cycles %" PRIu64 ", responses %" PRIu64 ", downstream AR %" PRIu64 " AW %" PRIu64
           ", bytes checked %" PRIu64 " (%" PRIu64 " with several legal values), exact ops %" PRIu64,
           env.cycle, responses_, mem->ar_count, mem->aw_count, sb->bytes_checked, sb->bytes_ambiguous, exact_ops);
  return buf;
}

}  // namespace sbk
