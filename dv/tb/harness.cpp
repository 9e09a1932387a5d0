#include "harness.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "Vsbk_llc.h"
#include "Vsbk_llc__Dpi.h"
#include "dut_io.h"
#include "sbk_llc_regs.h"
#include "verilated.h"

namespace sbk {

// macro registry, filled by the macro models at time 0

struct MacroRecord {
  void* scope;
  std::string name;
  int rows;
  int width;
};

static std::vector<MacroRecord>& macro_records() {
  static std::vector<MacroRecord> records;
  return records;
}

}  // namespace sbk

extern "C" void sbk_macro_register(int rows, int width) {
  const svScope scope = svGetScope();
  const char* name = svGetNameFromScope(scope);
  sbk::macro_records().push_back(sbk::MacroRecord{scope, name ? name : "", rows, width});
}

namespace sbk {

std::string Build::name() const {
  char buf[128];
  snprintf(buf, sizeof buf, "banks %d, ways %d, sets per bank %d, MSHRs per bank %d, sampled sets %d, partitions %d, "
           "prefetch streams %d",
           num_banks, num_ways, sets_per_bank, mshrs_per_bank, umon_sampled_sets, num_partitions, pf_streams);
  return buf;
}

Harness::Harness(int argc, char** argv, uint64_t seed) {
  env.rng.seed(seed);
  for (int i = 1; i < argc; i++) args_.push_back(argv[i]);
  ctx_ = new VerilatedContext;
  ctx_->commandArgs(argc, argv);
  // a failed assertion is reported here and ends the run through the harness, so that the run
  // still prints its result and writes its coverage
  ctx_->fatalOnError(false);
  dut_ = new Vsbk_llc{ctx_};
  mem = std::make_unique<MemSlave>(env, errors, build.num_banks, build.mshrs_per_bank);
  apb = std::make_unique<ApbMaster>(env);
  sb = std::make_unique<Scoreboard>(env);
  ModelConfig mc;
  mc.num_banks = build.num_banks;
  mc.num_ways = build.num_ways;
  mc.sets_per_bank = build.sets_per_bank;
  mc.mshrs_per_bank = build.mshrs_per_bank;
  mc.num_partitions = build.num_partitions;
  mc.umon_sampled_sets = build.umon_sampled_sets;
  model = std::make_unique<CacheModel>(mc);
  pf = std::make_unique<PrefetchModel>(build.pf_streams, build.num_partitions);
  model->set_downstream(
      [this](uint64_t line, bool write) { return write ? errors.write_resp(line) : errors.read_resp(line); });
  for (int p = 0; p < kNumPorts; p++) {
    ports[size_t(p)] = std::make_unique<AxiMaster>(env, p);
    AxiMaster& m = *ports[size_t(p)];
    m.on_write_addr = [this](AxiTxn& t) {
      if (check_data && t.user < build.num_partitions) sb->write_started(t);
      train_prefetcher(t);
    };
    m.on_read_addr = [this](AxiTxn& t) { train_prefetcher(t); };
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
        const bool fill_error = resp == kSlvErr && (errors.read_resp(line) != kOkay || errors.failed_once(line) ||
                                                    errors.ecc_line(line));
        if (resp != want && !(want != kSlvErr && fill_error))
          env.fail("port %d id %d read 0x%llx beat %d: RRESP %d, expected %d", t.port, t.id,
                   (unsigned long long)t.burst.addr, beat, resp, want);
      }
      if (check_data && t.user < build.num_partitions) sb->read_beat(t, beat, good);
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
  macro_records().clear();
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->eval();
  find_arrays();
}

const char* Harness::plusarg(const char* name) const {
  const std::string key = std::string("+") + name + "=";
  for (const std::string& a : args_)
    if (a.compare(0, key.size(), key) == 0) return a.c_str() + key.size();
  return nullptr;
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
  const bool held = env.in_reset && !was_in_reset_ && hold_first_reset_cycle;
  if (held) env.in_reset = false;
  for (auto& p : ports) p->drive(d);
  mem->drive(d);
  apb->drive(d);
  if (held) env.in_reset = true;
  d->clk = 0;
  d->eval();
  ctx_->timeInc(1);
  check_assertions();

  reset_checks();
  for (auto& p : ports) p->sample(d);
  mem->sample(d);
  apb->sample(d);

  d->clk = 1;
  d->eval();
  ctx_->timeInc(1);
  check_assertions();
  was_in_reset_ = env.in_reset;
  env.cycle++;
  for (const StuckCell& s : stuck_) {
    svSetScope(svScope(s.cell.macro->scope));
    sbk_macro_force(s.cell.row, s.cell.bit, s.value);
  }
  if (on_cycle) on_cycle();
  if (progress_interval && env.cycle % progress_interval == 0) printf("cycle %" PRIu64 "\n", env.cycle);
  if (env.cycle >= cycle_limit && !hung_) {
    hung_ = true;
    env.fail("cycle limit: the run reached %" PRIu64 " cycles", cycle_limit);
  }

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
  if (check_data && env.cycle - last_prune_ >= 512) {
    uint64_t oldest = env.cycle;
    for (auto& p : ports) oldest = std::min(oldest, p->oldest_read_start());
    sb->prune(oldest);
    last_prune_ = env.cycle;
  }
}

void Harness::check_assertions() {
  if (!ctx_->gotError() && !ctx_->gotFinish()) return;
  ctx_->gotError(false);
  env.fatal("the simulator reported an error (a failed assertion or $stop, printed above)");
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
  const bool held = hold_first_reset_cycle;
  auto drop = [this] {
    for (auto& p : ports) p->drop_all();
    apb->drop_all();
    mem->reset();
  };
  if (!held) drop();
  mem->ready_checks = false;
  for (int i = 0; i < cycles; i++) {
    tick();
    if (held && i == 0) drop();
  }
  hold_first_reset_cycle = false;
  env.in_reset = false;
  reset_release_cycle_ = env.cycle;
  sweep_ = true;
  first_ready_cycle_ = 0;
  first_addr_ready_cycle_ = 0;
  init_done_cycle_ = 0;
  hung_ = false;
  sb->rebase(mem->image);
  model->reset();
  pf->reset();
  demand_lines.fill(0);
  pf_window.clear();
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
  return compare_ops(log_mark, model->take_down_ops(), what);
}

bool Harness::compare_ops(size_t log_mark, const std::vector<DownOp>& want, const std::string& what) {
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
  std::map<uint64_t, LineData> before;
  for (const LineRun& run : b.line_requests()) before[run.line] = model->line_value(run.line);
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
  ok = (prefetch_order ? check_prefetch_writes(mark, before, what) : compare_downstream(mark, what)) && ok;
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
  std::map<uint64_t, LineData> before;
  for (const LineRun& run : b.line_requests()) before[run.line] = model->line_value(run.line);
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
  ok = (prefetch_order ? check_prefetch_writes(mark, before, what) : compare_downstream(mark, what)) && ok;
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

bool Harness::check_prefetch_writes(size_t log_mark, const std::map<uint64_t, LineData>& before,
                                    const std::string& what) {
  model->take_down_ops();
  bool ok = true;
  for (size_t i = log_mark; i < mem->log.size() && ok; i++) {
    const DownEvent& e = mem->log[i];
    if (e.kind == DownEvent::kRead) {
      if (before.count(e.line)) continue;
      prefetch_fills_seen++;
      if (!pf_window.count(e.line)) {
        env.fail("%s: fill of line %llx, which the operation does not request and no trigger of the stream tables "
                 "may send",
                 what.c_str(), (unsigned long long)e.line);
        ok = false;
      }
      continue;
    }
    const LineData now = model->line_value(e.line);
    const auto was = before.find(e.line);
    bool match_now = true, match_before = was != before.end();
    for (int b = 0; b < 64; b++) {
      if (!((e.strobe >> b) & 1)) continue;
      match_now = match_now && e.data[size_t(b)] == now[size_t(b)];
      match_before = match_before && e.data[size_t(b)] == was->second[size_t(b)];
    }
    if (!match_now && !match_before) {
      env.fail("%s: write of line %llx strobes %016llx carries data that the line never held", what.c_str(),
               (unsigned long long)e.line, (unsigned long long)e.strobe);
      ok = false;
    }
  }
  return ok;
}

void Harness::train_prefetcher(const AxiTxn& t) {
  if (t.user >= build.num_partitions) return;
  const std::vector<LineRun> runs = t.burst.line_requests();
  demand_lines[size_t(t.user)] += runs.size();
  (t.write ? demand_writes : demand_reads) += runs.size();
  if (t.lock || t.burst.burst == kFixed) return;
  for (const LineRun& run : runs) {
    const PrefetchModel::Training tr = pf->train(t.port, t.user, run.line);
    if (!tr.trigger) continue;
    pf_triggers++;
    const int level = pf->level(t.user);
    if (level == 0 || tr.stride == 0) continue;
    const int span = PrefetchModel::distance(level) + PrefetchModel::degree(level) - 1;
    const int index = int(run.line & 63);
    for (int k = 1; k <= span; k++) {
      const int next = index + k * tr.stride;
      if (next < 0 || next > 63) break;
      pf_window.insert((run.line & ~63ull) + uint64_t(next));
    }
  }
}

void Harness::print_result(const char* name, double value, const char* unit, const char* rule, bool pass) {
  printf("RESULT %s = %.3f %s (requirement %s): %s\n", name, value, unit, rule, pass ? "met" : "MISSED");
}

std::string Harness::status_line() const {
  char buf[384];
  snprintf(buf, sizeof buf,
           "cycles %" PRIu64 ", responses %" PRIu64 ", downstream AR %" PRIu64 " AW %" PRIu64
           ", bytes checked %" PRIu64 " (%" PRIu64 " with several legal values), line requests checked %" PRIu64
           " (%" PRIu64 " with writes in play, %" PRIu64 " undecided), exact ops %" PRIu64,
           env.cycle, responses_, mem->ar_count, mem->aw_count, sb->bytes_checked, sb->bytes_ambiguous,
           sb->lines_checked, sb->lines_ambiguous, sb->lines_undecided, exact_ops);
  return buf;
}

// engine commands

void Harness::start_lock(int cmd, int partition, uint64_t start, uint64_t end) {
  reg_write(SBK_LOCK_START_LO_OFFSET, uint32_t(start));
  reg_write(SBK_LOCK_START_HI_OFFSET, uint32_t(start >> 32) & 0xFFu);
  reg_write(SBK_LOCK_END_LO_OFFSET, uint32_t(end));
  reg_write(SBK_LOCK_END_HI_OFFSET, uint32_t(end >> 32) & 0xFFu);
  reg_write(SBK_LOCK_CMD_OFFSET, (uint32_t(cmd) << SBK_LOCK_CMD_CMD_SHIFT) |
                                     ((uint32_t(partition) << SBK_LOCK_CMD_PARTITION_SHIFT) & SBK_LOCK_CMD_PARTITION_MASK));
}

uint32_t Harness::maint_target(int partition, int bank, int set, int way) {
  return ((uint32_t(partition) << SBK_MAINT_CMD_PARTITION_SHIFT) & SBK_MAINT_CMD_PARTITION_MASK) |
         ((uint32_t(bank) << SBK_MAINT_CMD_BANK_SHIFT) & SBK_MAINT_CMD_BANK_MASK) |
         ((uint32_t(set) << SBK_MAINT_CMD_SET_SHIFT) & SBK_MAINT_CMD_SET_MASK) |
         ((uint32_t(way) << SBK_MAINT_CMD_WAY_SHIFT) & SBK_MAINT_CMD_WAY_MASK);
}

void Harness::start_maint(int op, int scope, uint32_t target, uint64_t start, uint64_t end) {
  reg_write(SBK_MAINT_START_LO_OFFSET, uint32_t(start));
  reg_write(SBK_MAINT_START_HI_OFFSET, uint32_t(start >> 32) & 0xFFu);
  reg_write(SBK_MAINT_END_LO_OFFSET, uint32_t(end));
  reg_write(SBK_MAINT_END_HI_OFFSET, uint32_t(end >> 32) & 0xFFu);
  reg_write(SBK_MAINT_CMD_OFFSET, (uint32_t(op) << SBK_MAINT_CMD_OP_SHIFT) |
                                      (uint32_t(scope) << SBK_MAINT_CMD_SCOPE_SHIFT) | target);
}

bool Harness::wait_done(uint32_t status_offset, uint64_t limit, const char* what) {
  const uint64_t start = env.cycle;
  while (!hung_) {
    const uint32_t v = reg_read(status_offset);
    // BUSY is bit 0 and DONE bit 1 in both status registers
    if ((v & 2u) && !(v & 1u)) return true;
    if (env.cycle - start > limit) {
      env.fail("%s: status 0x%x, DONE not seen after %" PRIu64 " cycles", what, v, limit);
      hung_ = true;
      return false;
    }
  }
  return false;
}

bool Harness::lock_command(int cmd, int partition, uint64_t start, uint64_t end, uint64_t limit) {
  start_lock(cmd, partition, start, end);
  return wait_done(SBK_LOCK_STATUS_OFFSET, limit, "lock command");
}

bool Harness::maint_command(int op, int scope, uint32_t target, uint64_t start, uint64_t end, uint64_t limit) {
  start_maint(op, scope, target, start, end);
  return wait_done(SBK_MAINT_STATUS_OFFSET, limit, "maintenance command");
}

bool Harness::expect_reg(uint32_t addr, uint32_t want, const char* what) {
  const uint32_t got = reg_read(addr);
  if (got == want) return true;
  env.fail("%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
  return false;
}

bool Harness::check_counters(const char* what) {
  // the counters may lag the serialization point by a few cycles
  run(32);
  bool ok = true;
  for (int p = 0; p < build.num_partitions && ok; p++) {
    const CacheModel::PartCounters& c = model->counters(p);
    const uint32_t got[4] = {reg_read(SBK_OCC_OFFSET(p)), reg_read(SBK_HIT_OFFSET(p)), reg_read(SBK_MISS_OFFSET(p)),
                             reg_read(SBK_WB_OFFSET(p))};
    const uint32_t want[4] = {c.occ, c.hit, c.miss, c.wb};
    static const char* names[4] = {"OCC", "HIT", "MISS", "WB"};
    for (int k = 0; k < 4; k++) {
      if (got[k] == want[k]) continue;
      env.fail("%s: %s[%d] reads %u, the model has %u", what, names[k], p, got[k], want[k]);
      ok = false;
    }
  }
  return ok;
}

bool Harness::check_error_log(const char* what, bool with_epoch) {
  run(32);
  ErrorLog& log = model->error_log();
  const uint32_t irq_mask = with_epoch ? 0xFFu : 0xDFu;
  struct Item {
    uint32_t addr;
    uint32_t want;
    uint32_t mask;
    const char* name;
  } items[] = {
      {SBK_ERR_INFO_OFFSET, log.info(), ~0u, "ERR_INFO"},
      {SBK_ERR_ADDR_LO_OFFSET, log.addr_lo(), ~0u, "ERR_ADDR_LO"},
      {SBK_ERR_ADDR_HI_OFFSET, log.addr_hi(), ~0u, "ERR_ADDR_HI"},
      {SBK_ERR_CORR_CNT_OFFSET, log.corr_count, ~0u, "ERR_CORR_CNT"},
      {SBK_ERR_UNCORR_CNT_OFFSET, log.uncorr_count, ~0u, "ERR_UNCORR_CNT"},
      {SBK_IRQ_STATUS_OFFSET, log.irq_status & irq_mask, irq_mask, "IRQ_STATUS"},
  };
  bool ok = true;
  for (const Item& i : items) {
    const uint32_t got = reg_read(i.addr) & i.mask;
    if (got == i.want) continue;
    env.fail("%s: %s reads 0x%08x, the model has 0x%08x", what, i.name, got, i.want);
    ok = false;
  }
  return ok;
}

// check bit codes

static std::vector<uint8_t> data_columns() {
  std::vector<uint8_t> cols;
  for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++)
      for (int c = b + 1; c < 8; c++) cols.push_back(uint8_t((1 << a) | (1 << b) | (1 << c)));
  for (int k = 0; k < 8; k++) {
    uint8_t v = 0;
    for (int i = 0; i < 5; i++) v = uint8_t(v | (1 << ((k + i) % 8)));
    cols.push_back(v);
  }
  return cols;
}

static std::vector<uint8_t> tag_columns() {
  const uint8_t late[4] = {0x07, 0x19, 0x2A, 0x54};  // {0,1,2} {0,3,4} {1,3,5} {2,4,6}
  std::vector<uint8_t> cols;
  for (int a = 0; a < 7; a++)
    for (int b = a + 1; b < 7; b++)
      for (int c = b + 1; c < 7; c++) {
        const uint8_t v = uint8_t((1 << a) | (1 << b) | (1 << c));
        if (v != late[0] && v != late[1] && v != late[2] && v != late[3]) cols.push_back(v);
      }
  for (uint8_t v : late) cols.push_back(v);
  for (int a = 0; a < 7; a++)
    for (int b = a + 1; b < 7; b++) cols.push_back(uint8_t(0x7F & ~((1 << a) | (1 << b))));
  cols.push_back(0x7F);
  return cols;
}

uint8_t secded64_check(uint64_t data) {
  static const std::vector<uint8_t> cols = data_columns();
  uint8_t check = 0;
  for (int i = 0; i < 64; i++)
    if ((data >> i) & 1) check ^= cols[size_t(i)];
  return check;
}

uint8_t secded_tag_check(uint64_t data, int width) {
  static const std::vector<uint8_t> cols = tag_columns();
  uint8_t check = 0;
  for (int i = 0; i < width; i++)
    if ((data >> i) & 1) check ^= cols[size_t(i)];
  return check;
}

// The architecture manual fixes the macros and rows of each array but not the bit order inside a
// row. The harness takes tile t as rows t*R to t*R+R-1 of the data array (R the rows of one macro)
// and column c as row bits c*64 to c*64+63, word w of a data row as row bits w*72 to w*72+71 with
// the check bits on top, and the entry of way w in a tag row as bits w*E to w*E+E-1
// (E = tag_entry_bits()) with the check bits on top. An array small enough for flops is one
// record of its full width, and its row bits are placed the same way. The test top_array_map
// checks this against the codes with check_data_row() and check_tag_row().
static bool index_after(const std::string& name, const char* key, int& value) {
  const size_t at = name.find(key);
  if (at == std::string::npos) return false;
  value = atoi(name.c_str() + at + strlen(key));
  return true;
}

// rows of the macro that the RAM wrapper picks for an array of this depth
static int macro_rows(int depth) { return depth <= 64 ? 64 : depth <= 256 ? 256 : depth <= 512 ? 512 : 1024; }

// the RAM wrapper's default FLOP_MAX_BITS
static bool flop_array(int depth, int width) { return depth * width <= 4096; }

void Harness::find_arrays() {
  const int rows = build.sets_per_bank * build.num_ways;
  const int tag_width = build.num_ways * tag_entry_bits();
  data_rows_ = macro_rows(rows);
  tag_rows_ = macro_rows(build.sets_per_bank);
  data_tiles_ = (rows + data_rows_ - 1) / data_rows_;
  data_columns_ = 9;
  tag_flops_ = flop_array(build.sets_per_bank, tag_width);
  tag_columns_ = tag_flops_ ? 1 : (tag_width + 63) / 64;
  data_macros_.assign(size_t(build.num_banks * data_tiles_ * data_columns_), Macro{});
  tag_macros_.assign(size_t(build.num_banks * tag_columns_), Macro{});
  int data_found = 0, tag_found = 0;
  std::string other;
  for (const MacroRecord& r : macro_records()) {
    if (r.name.find("u_data_ram") == std::string::npos)
      other = r.name + " (" + std::to_string(r.rows) + " x " + std::to_string(r.width) + ")";
    int bank = 0, tile = 0, column = 0;
    if (!index_after(r.name, "g_bank[", bank) || bank < 0 || bank >= build.num_banks) continue;
    // a flop array registers from the wrapper's own scope, a macro from below g_macros
    const bool flops = r.name.find("g_macros") == std::string::npos;
    if (!flops && (!index_after(r.name, "g_tile[", tile) || !index_after(r.name, "g_column[", column))) continue;
    if (r.name.find("u_data_ram") != std::string::npos && !flops && r.rows == data_rows_ && r.width == 64) {
      if (tile < data_tiles_ && column < data_columns_) {
        data_macros_[size_t((bank * data_tiles_ + tile) * data_columns_ + column)] = Macro{r.scope, r.rows, r.width};
        data_found++;
      }
    } else if (r.name.find("u_tag_ram") != std::string::npos && flops == tag_flops_) {
      if (flops && r.rows == build.sets_per_bank && r.width == tag_width) {
        tag_macros_[size_t(bank)] = Macro{r.scope, r.rows, r.width};
        tag_found++;
      } else if (!flops && r.rows == tag_rows_ && r.width == 64 && tile == 0 && column < tag_columns_) {
        tag_macros_[size_t(bank * tag_columns_ + column)] = Macro{r.scope, r.rows, r.width};
        tag_found++;
      }
    }
  }
  char buf[200];
  if (data_found != int(data_macros_.size()) || tag_found != int(tag_macros_.size())) {
    snprintf(buf, sizeof buf, "found %d of %zu data macros and %d of %zu tag %s among %zu registered", data_found,
             data_macros_.size(), tag_found, tag_macros_.size(), tag_flops_ ? "flop arrays" : "macros",
             macro_records().size());
    array_error_ = std::string(buf) + ", the last record outside the data array " + other;
  } else {
    array_error_.clear();
  }
}

int Harness::tag_data_bits() const {
  const int bank_bits = build.num_banks == 4 ? 2 : build.num_banks == 2 ? 1 : 0;
  int set_bits = 0;
  while ((1 << set_bits) < build.sets_per_bank) set_bits++;
  return (40 - 6 - bank_bits - set_bits) + 7;  // tag, valid, dirty, lock, owner
}

bool Harness::tag_cell(int bank, int set, int way, int bit, CellRef& out) {
  if (!arrays_found()) {
    env.fail("tag array: %s", array_error_.c_str());
    return false;
  }
  if (bank < 0 || bank >= build.num_banks || set < 0 || set >= build.sets_per_bank || way < 0 || way >= build.num_ways || bit < 0 ||
      bit >= tag_entry_bits()) {
    env.fail("tag array: no bit %d of bank %d set %d way %d", bit, bank, set, way);
    return false;
  }
  const int pos = way * tag_entry_bits() + bit;
  if (tag_flops_)
    out = CellRef{&tag_macros_[size_t(bank)], set, pos};
  else
    out = CellRef{&tag_macros_[size_t(bank * tag_columns_ + pos / 64)], set, pos % 64};
  return true;
}

bool Harness::data_cell(int bank, int set, int way, int word, int bit, CellRef& out) {
  if (!arrays_found()) {
    env.fail("data array: %s", array_error_.c_str());
    return false;
  }
  if (bank < 0 || bank >= build.num_banks || set < 0 || set >= build.sets_per_bank || way < 0 || way >= build.num_ways || word < 0 ||
      word > 7 || bit < 0 || bit > 71) {
    env.fail("data array: no bit %d of word %d of bank %d set %d way %d", bit, word, bank, set, way);
    return false;
  }
  const int row = set * build.num_ways + way;
  const int pos = word * 72 + bit;
  out = CellRef{&data_macros_[size_t((bank * data_tiles_ + row / data_rows_) * data_columns_ + pos / 64)],
                row % data_rows_, pos % 64};
  return true;
}

int Harness::read_cell(const CellRef& c) {
  svSetScope(svScope(c.macro->scope));
  return (sbk_macro_read32(c.row, c.bit) & 1);
}

bool Harness::flip_tag_bit(int bank, int set, int way, int bit) {
  CellRef c;
  if (!tag_cell(bank, set, way, bit, c)) return false;
  svSetScope(svScope(c.macro->scope));
  sbk_macro_flip(c.row, c.bit);
  env.note("flip tag bank %d set %d way %d bit %d", bank, set, way, bit);
  return true;
}

bool Harness::flip_data_bit(int bank, int set, int way, int word, int bit) {
  CellRef c;
  if (!data_cell(bank, set, way, word, bit, c)) return false;
  svSetScope(svScope(c.macro->scope));
  sbk_macro_flip(c.row, c.bit);
  env.note("flip data bank %d set %d way %d word %d bit %d", bank, set, way, word, bit);
  return true;
}

bool Harness::stick_tag_bit(int bank, int set, int way, int bit, int value) {
  CellRef c;
  if (!tag_cell(bank, set, way, bit, c)) return false;
  stuck_.push_back(StuckCell{c, value & 1});
  svSetScope(svScope(c.macro->scope));
  sbk_macro_force(c.row, c.bit, value & 1);
  return true;
}

bool Harness::stick_data_bit(int bank, int set, int way, int word, int bit, int value) {
  CellRef c;
  if (!data_cell(bank, set, way, word, bit, c)) return false;
  stuck_.push_back(StuckCell{c, value & 1});
  svSetScope(svScope(c.macro->scope));
  sbk_macro_force(c.row, c.bit, value & 1);
  env.note("stick data bank %d set %d way %d word %d bit %d at %d", bank, set, way, word, bit, value & 1);
  return true;
}

int Harness::data_bit(int bank, int set, int way, int word, int bit) {
  CellRef c;
  if (!data_cell(bank, set, way, word, bit, c)) return -1;
  return read_cell(c);
}

uint64_t Harness::tag_entry(int bank, int set, int way) {
  uint64_t v = 0;
  for (int b = 0; b < tag_entry_bits(); b++) {
    CellRef c;
    if (!tag_cell(bank, set, way, b, c)) return 0;
    v |= uint64_t(read_cell(c)) << b;
  }
  return v;
}

uint64_t Harness::data_word(int bank, int set, int way, int word, int* check) {
  uint64_t v = 0;
  int k = 0;
  for (int b = 0; b < 72; b++) {
    CellRef c;
    if (!data_cell(bank, set, way, word, b, c)) return 0;
    const int bit = read_cell(c);
    if (b < 64)
      v |= uint64_t(bit) << b;
    else
      k |= bit << (b - 64);
  }
  if (check) *check = k;
  return v;
}

std::string Harness::check_data_row(int bank, int set, int way, const LineData& line) {
  if (!arrays_found()) return array_error_;
  char buf[200];
  for (int w = 0; w < 8; w++) {
    uint64_t want = 0;
    for (int i = 0; i < 8; i++) want |= uint64_t(line[size_t(8 * w + i)]) << (8 * i);
    int check = 0;
    const uint64_t got = data_word(bank, set, way, w, &check);
    if (got != want || check != secded64_check(want)) {
      snprintf(buf, sizeof buf,
               "bank %d set %d way %d word %d holds %016llx/%02x, the line's codeword is %016llx/%02x", bank, set,
               way, w, (unsigned long long)got, check, (unsigned long long)want, secded64_check(want));
      return buf;
    }
  }
  return "";
}

std::string Harness::check_tag_row(int bank, int set) {
  if (!arrays_found()) return array_error_;
  const int n = tag_data_bits();
  char buf[160];
  for (int w = 0; w < build.num_ways; w++) {
    const uint64_t e = tag_entry(bank, set, w);
    const uint64_t data = e & ((1ull << n) - 1);
    const int check = int(e >> n) & 0x7F;
    if (check != secded_tag_check(data, n)) {
      snprintf(buf, sizeof buf, "bank %d set %d way %d: entry %010llx has check bits %02x, the code gives %02x", bank,
               set, w, (unsigned long long)e, check, secded_tag_check(data, n));
      return buf;
    }
  }
  return "";
}

}  // namespace sbk
