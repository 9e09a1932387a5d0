#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vtb_alloc.h"
#include "sbk_model.h"
#include "verilated.h"

#ifndef ALLOC_NUM_WAYS
#define ALLOC_NUM_WAYS 16
#endif
#ifndef ALLOC_NUM_PARTITIONS
#define ALLOC_NUM_PARTITIONS 16
#endif

using namespace sbk;

namespace {

constexpr int kWays = ALLOC_NUM_WAYS;
constexpr int kParts = ALLOC_NUM_PARTITIONS;
constexpr int kSlots = UtilityMonitors::kSlots;
constexpr int kCounters = UtilityMonitors::kCounters;
constexpr uint32_t kWayBits = (1u << kWays) - 1u;
// the specification gives about 300 cycles from the epoch end to the commit
constexpr int kEngineLimit = 2000;

// bit fields of wide Verilator ports
template <typename W>
void put_bits(W& wide, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    uint32_t& word = wide[size_t(bit / 32)];
    if ((value >> i) & 1)
      word |= 1u << (bit % 32);
    else
      word &= ~(1u << (bit % 32));
  }
}

template <typename W>
uint32_t get_bits(const W& wide, int lsb, int width) {
  uint32_t v = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    v |= ((wide[size_t(bit / 32)] >> (bit % 32)) & 1u) << i;
  }
  return v;
}

struct Stats {
  int snapshots = 0, commits = 0, errors = 0, idle = 0, auto_off = 0, scrambled = 0;
  int all_zero = 0, orphan_pins = 0, duplicates = 0, out_of_range = 0, pinned_given = 0;
  uint64_t busy_max = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed) : rng_(seed) {
    ctx_.commandArgs(argc, argv);
    dut_ = new Vtb_alloc{&ctx_};
    for (uint32_t& m : active_) m = kWayBits;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  int failures = 0;
  Stats stats;

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    failures++;
    if (failures > 20) return;
    char buf[1024];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    printf("ERROR cycle %" PRIu64 " snapshot %d: %s\n", cycle_, stats.snapshots, buf);
  }

  void reset() {
    dut_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < 5; i++) tick();
    dut_->rst_n = 1;
    tick();
    err_level_ = false;
    for (uint32_t& m : active_) m = kWayBits;
    if (dut_->alloc_busy || dut_->alloc_err || dut_->epoch_irq || dut_->alloc_commit)
      fail("outputs not idle after reset: busy %d err %d irq %d commit %d", dut_->alloc_busy, dut_->alloc_err,
           dut_->epoch_irq, dut_->alloc_commit);
  }

  // one epoch end on the snapshot, then the engine's reaction against the model
  void run_epoch(const AllocSnapshot& snap, bool auto_on, bool scramble, const char* what);

  std::mt19937_64& rng() { return rng_; }
  const std::array<uint32_t, 16>& active() const { return active_; }
  void set_active(const std::array<uint32_t, 16>& a) { active_ = a; }
  bool err_level() const { return err_level_; }

 private:
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    ctx_.timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    ctx_.timeInc(1);
    cycle_++;
  }
  void clear_inputs() {
    dut_->bind_enable = 0;
    dut_->bind_part = 0;
    dut_->auto_alloc = 0;
    dut_->pool = 0;
    dut_->pin = 0;
    for (size_t i = 0; i < sizeof(dut_->min_ways) / sizeof(dut_->min_ways[0]); i++) dut_->min_ways[i] = 0;
    dut_->part_auto = 0;
    dut_->epoch_end = 0;
    for (size_t i = 0; i < sizeof(dut_->count) / sizeof(dut_->count[0]); i++) dut_->count[i] = 0;
    for (size_t i = 0; i < sizeof(dut_->active) / sizeof(dut_->active[0]); i++) dut_->active[i] = 0;
  }
  void drive(const AllocSnapshot& s, bool auto_on) {
    uint32_t enable = 0, parts = 0;
    for (int i = 0; i < kSlots; i++) {
      enable |= uint32_t(s.bind_enable[size_t(i)]) << i;
      parts |= uint32_t(s.bind_part[size_t(i)] & 15) << (4 * i);
    }
    dut_->bind_enable = enable;
    dut_->bind_part = parts;
    dut_->auto_alloc = auto_on;
    dut_->pool = s.pool & 0xFFFF;
    dut_->pin = s.pin & 0xFFFF;
    for (int p = 0; p < 16; p++) put_bits(dut_->min_ways, 5 * p, 5, uint32_t(s.min_ways[size_t(p)]));
    dut_->part_auto = s.part_auto & 0xFFFF;
    for (int sl = 0; sl < kSlots; sl++)
      for (int k = 0; k < kCounters; k++) put_bits(dut_->count, 24 * (sl * kCounters + k), 24, s.counts[size_t(sl)][size_t(k)]);
    for (int p = 0; p < 16; p++) put_bits(dut_->active, 16 * p, 16, s.active[size_t(p)]);
  }
  void scramble_inputs() {
    AllocSnapshot junk;
    for (int i = 0; i < kSlots; i++) {
      junk.bind_enable[size_t(i)] = rng_() & 1;
      junk.bind_part[size_t(i)] = int(rng_() % 16);
      for (int k = 0; k < kCounters; k++) junk.counts[size_t(i)][size_t(k)] = uint32_t(rng_()) & 0xFFFFFF;
    }
    for (int p = 0; p < 16; p++) {
      junk.active[size_t(p)] = uint32_t(rng_()) & kWayBits;
      junk.min_ways[size_t(p)] = int(rng_() % 32);
    }
    junk.pool = uint32_t(rng_());
    junk.pin = uint32_t(rng_());
    junk.part_auto = uint32_t(rng_());
    drive(junk, rng_() & 1);
  }

  VerilatedContext ctx_;
  Vtb_alloc* dut_ = nullptr;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::array<uint32_t, 16> active_{};
  bool err_level_ = false;
};

std::string mask_list(const std::array<uint32_t, 16>& m, uint32_t sel) {
  std::string s;
  char buf[32];
  for (int p = 0; p < 16; p++) {
    if (!((sel >> p) & 1)) continue;
    snprintf(buf, sizeof buf, " %d:%04x", p, m[size_t(p)]);
    s += buf;
  }
  return s;
}

void Bench::run_epoch(const AllocSnapshot& snap, bool auto_on, bool scramble, const char* what) {
  stats.snapshots++;
  const AllocResult want = allocate_ways(snap, kWays, kParts);
  if (!auto_on) stats.auto_off++;
  if (scramble) stats.scrambled++;

  drive(snap, auto_on);
  tick();
  dut_->epoch_end = 1;
  tick();
  dut_->epoch_end = 0;
  // the engine works on the snapshot taken at the epoch end, so later inputs must not matter
  if (scramble) scramble_inputs();

  int commits = 0, irqs = 0;
  uint32_t sel = 0;
  std::array<uint32_t, 16> masks{};
  uint64_t busy_cycles = 0;
  int done_at = -1, commit_at = -1, irq_at = -1;
  bool prev_irq = false;
  int busy_after_done = 0, idle_while_working = 0;
  for (int c = 0; c < kEngineLimit; c++) {
    if (dut_->alloc_commit) {
      commits++;
      commit_at = c;
      sel = dut_->alloc_part_sel;
      for (int p = 0; p < 16; p++) masks[size_t(p)] = get_bits(dut_->alloc_mask, 16 * p, 16);
    }
    if (dut_->epoch_irq && !prev_irq) {
      irqs++;
      irq_at = c;
    }
    prev_irq = dut_->epoch_irq;
    if (dut_->alloc_busy) busy_cycles++;
    const int finish = std::max(commit_at, irq_at);
    if (done_at < 0 && irqs > 0 && (commits > 0 || !want.commit || !auto_on)) done_at = c;
    // a lag of two cycles is allowed at either edge of busy
    if (auto_on && !want.slots.empty() && done_at < 0 && c >= 2 && !dut_->alloc_busy) idle_while_working++;
    if (done_at >= 0 && c > finish + 2 && dut_->alloc_busy) busy_after_done++;
    if (done_at >= 0 && c > done_at + 40) break;
    tick();
  }
  stats.busy_max = std::max(stats.busy_max, busy_cycles);

  const bool err_before = err_level_;
  bool expect_err = err_before;
  if (auto_on && want.error) expect_err = true;
  if (auto_on && want.commit) expect_err = false;

  char head[256];
  snprintf(head, sizeof head, "%s%s%s, participants %zu", what, auto_on ? "" : " (auto off)",
           scramble ? " (inputs changed after the epoch end)" : "", want.slots.size());
  if (irqs != 1) fail("%s: %d epoch interrupts, expected 1", head, irqs);
  const bool expect_commit = auto_on && want.commit;
  if (commits != (expect_commit ? 1 : 0))
    fail("%s: %d commits, expected %d%s", head, commits, expect_commit ? 1 : 0, want.error ? " (minima exceed the pool)" : "");
  if (expect_commit && commits == 1) {
    if (sel != want.part_sel) fail("%s: partitions written 0x%04x, expected 0x%04x", head, sel, want.part_sel);
    bool same = true;
    for (int p = 0; p < 16; p++)
      if (((want.part_sel >> p) & 1) && masks[size_t(p)] != want.masks[size_t(p)]) same = false;
    if (!same)
      fail("%s: masks%s, expected%s", head, mask_list(masks, want.part_sel).c_str(),
           mask_list(want.masks, want.part_sel).c_str());
    if (irq_at < commit_at) fail("%s: epoch interrupt %d cycles before the commit", head, commit_at - irq_at);
  }
  if (bool(dut_->alloc_err) != expect_err)
    fail("%s: ALLOC_ERR %d, expected %d (was %d)", head, dut_->alloc_err, expect_err, err_before);
  if (idle_while_working) fail("%s: busy low in %d cycles before the commit", head, idle_while_working);
  if (busy_after_done) fail("%s: busy still high %d cycles after the engine finished", head, busy_after_done);
  if (done_at < 0) fail("%s: engine did not finish in %d cycles", head, kEngineLimit);

  err_level_ = dut_->alloc_err;
  if (expect_commit) {
    stats.commits++;
    // the mask table takes the engine's masks
    for (int p = 0; p < 16; p++)
      if ((sel >> p) & 1) active_[size_t(p)] = masks[size_t(p)] & kWayBits;
  }
  if (auto_on && want.error) stats.errors++;
  if (auto_on && want.slots.empty()) stats.idle++;
  if (want.orphan_pins) stats.orphan_pins++;
  bool zero = want.commit;
  for (int sl : want.slots)
    for (uint32_t v : snap.counts[size_t(sl)]) zero = zero && v == 0;
  if (zero) stats.all_zero++;
  uint32_t seen = 0;
  bool dup = false, out = false;
  for (int i = 0; i < kSlots; i++) {
    if (!snap.bind_enable[size_t(i)]) continue;
    const int q = snap.bind_part[size_t(i)];
    dup = dup || ((seen >> q) & 1);
    out = out || q >= kParts;
    seen |= 1u << q;
  }
  stats.duplicates += dup;
  stats.out_of_range += out;
  for (uint32_t p : want.pinned)
    if (p) stats.pinned_given++;
}

// counters with a shape: zero, flat, falling, one step, or random
std::array<uint32_t, kCounters> random_curve(std::mt19937_64& rng) {
  std::array<uint32_t, kCounters> c{};
  const int kind = int(rng() % 6);
  const uint32_t scale = (rng() % 4 == 0) ? 0xFFFFFF : uint32_t(1 + rng() % 64);
  for (int k = 0; k < kCounters; k++) {
    switch (kind) {
      case 0: c[size_t(k)] = 0; break;
      case 1: c[size_t(k)] = scale; break;
      case 2: c[size_t(k)] = scale >> std::min(k, 23); break;
      case 3: c[size_t(k)] = k == int(rng() % 16) ? scale : 0; break;
      case 4: c[size_t(k)] = uint32_t(rng() % 4); break;
      default: c[size_t(k)] = uint32_t(rng() % (uint64_t(scale) + 1)); break;
    }
  }
  return c;
}

AllocSnapshot random_snapshot(Bench& b) {
  std::mt19937_64& rng = b.rng();
  AllocSnapshot s;
  const int n_bound = int(rng() % 9);
  for (int i = 0; i < kSlots; i++) {
    s.bind_enable[size_t(i)] = i < n_bound || rng() % 8 == 0;
    // partitions 0 to 15, so with 8 partitions half are out of range; repeats are common
    s.bind_part[size_t(i)] = int(rng() % 4 == 0 ? rng() % 16 : rng() % std::min(kParts, 6));
    s.counts[size_t(i)] = random_curve(rng);
  }
  // shuffle the enabled slots so that gaps occur
  for (int i = kSlots - 1; i > 0; i--) std::swap(s.bind_enable[size_t(i)], s.bind_enable[size_t(rng() % (i + 1))]);
  // copies of another slot's curve give ties between participants
  if (rng() % 4 == 0) s.counts[size_t(rng() % kSlots)] = s.counts[size_t(rng() % kSlots)];
  s.part_auto = rng() % 3 == 0 ? uint32_t(rng()) : 0xFFFF;
  s.pool = rng() % 3 == 0 ? uint32_t(rng()) & 0xFFFF : 0xFFFF;
  s.pin = rng() % 2 == 0 ? uint32_t(rng()) & uint32_t(rng()) & 0xFFFF : 0;
  for (int p = 0; p < 16; p++) {
    const int r = int(rng() % 10);
    s.min_ways[size_t(p)] = r < 6 ? 0 : r < 9 ? int(rng() % 4) : int(rng() % 32);
  }
  // the masks the engine finds: the last commit's, or fresh ones
  s.active = b.active();
  if (rng() % 3 == 0)
    for (int p = 0; p < 16; p++) s.active[size_t(p)] = uint32_t(rng()) & kWayBits;
  return s;
}

AllocSnapshot base(int participants) {
  AllocSnapshot s;
  s.active.fill(kWayBits);
  for (int i = 0; i < participants; i++) {
    s.bind_enable[size_t(i)] = true;
    s.bind_part[size_t(i)] = i + 1;
    s.part_auto |= 1u << (i + 1);
  }
  return s;
}

// the specification's example, DR-15, ties, all-zero utility and the corner rules
void directed(Bench& b) {
  AllocSnapshot s = base(2);
  b.run_epoch(s, true, false, "two full masks, all-zero utility");

  s = base(2);
  s.pin = 1u << (kWays - 1);
  b.run_epoch(s, true, false, "DR-15: full masks and a pinned way");
  s.active[1] = kWayBits >> 1;
  b.run_epoch(s, true, false, "DR-15: pinned way held by the second participant");
  s.active[2] = kWayBits >> 1;
  b.run_epoch(s, true, false, "pinned way held by no participant");

  s = base(2);
  for (int k = 0; k < 16; k++) s.counts[0][size_t(k)] = s.counts[1][size_t(k)] = 6;
  b.run_epoch(s, true, false, "equal flat curves");
  s.counts[1][0] = 7;
  s.counts[1][1] = 0;
  b.run_epoch(s, true, false, "tie at equal utility after a first way");

  s = base(3);
  s.counts[0][0] = 20;
  s.counts[0][1] = 10;
  s.counts[2][2] = 90;
  s.counts[2][4] = 40;
  s.pool = kWayBits & 0x0FFF;
  s.min_ways[1] = 1;
  b.run_epoch(s, true, false, "extents of 3 and 2 and a zero-utility hand-out");

  s = base(2);
  s.min_ways[1] = kWays / 2 + 1;
  s.min_ways[2] = kWays / 2;
  const bool err_before = b.err_level();
  b.run_epoch(s, true, false, "minima above the pool");
  if (!b.err_level() || err_before) b.fail("ALLOC_ERR not raised by minima above the pool");
  s = base(0);
  b.run_epoch(s, true, false, "no participant keeps ALLOC_ERR");
  s = base(2);
  s.min_ways[1] = 31;
  s.min_ways[2] = 31;
  b.run_epoch(s, true, false, "minima of 31 ways");
  s = base(2);
  b.run_epoch(s, false, false, "engine off keeps ALLOC_ERR");
  b.run_epoch(s, true, false, "commit clears ALLOC_ERR");

  s = base(2);
  s.bind_enable[4] = true;
  s.bind_part[4] = 1;
  s.counts[4][0] = 1000;
  s.bind_enable[0] = false;
  b.run_epoch(s, true, false, "two slots on one partition, the lower one disabled");
  s.bind_enable[0] = true;
  b.run_epoch(s, true, false, "two slots on one partition");

  s = base(2);
  s.bind_enable[5] = true;
  s.bind_part[5] = 8;
  s.part_auto |= 1u << 8;
  s.counts[5][0] = 5000;
  b.run_epoch(s, true, false, "slot on partition 8");
  s.bind_part[5] = 15;
  s.part_auto |= 1u << 15;
  b.run_epoch(s, true, false, "slot on partition 15");

  s = base(8);
  s.bind_part[7] = 0;
  s.part_auto = 0xFFFF;
  for (int i = 0; i < 8; i++)
    for (int k = 0; k < 16; k++) s.counts[size_t(i)][size_t(k)] = uint32_t(0xFFFFFF - (k << 12) - (i << 8));
  b.run_epoch(s, true, false, "eight participants, large counters");

  s = base(2);
  s.pool = 0x00F0 & kWayBits;
  s.active[2] = 0x0F0F & kWayBits;
  b.run_epoch(s, true, false, "ways outside the pool stay");
  s.pool = 0xFFFF0000u | kWayBits;
  b.run_epoch(s, true, false, "pool bits above the build");
  s.pool = 0;
  b.run_epoch(s, true, false, "empty pool");
  s = base(2);
  s.pin = kWayBits;
  s.active[1] = 0x5555 & kWayBits;
  s.active[2] = 0x3333 & kWayBits;
  b.run_epoch(s, true, false, "every way pinned");
}

}  // namespace

static const char* plusarg(int argc, char** argv, const char* name) {
  const size_t n = strlen(name);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, n) && argv[i][n + 1] == '=') return argv[i] + n + 2;
  return nullptr;
}

int main(int argc, char** argv) {
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* count_arg = plusarg(argc, argv, "snapshots");
  const uint64_t seed = seed_arg ? strtoull(seed_arg, nullptr, 0) : 1;
  const int count = count_arg ? atoi(count_arg) : 3000;
  printf("alloc unit: ways %d, partitions %d, seed %" PRIu64 ", %d random snapshots\n", kWays, kParts, seed, count);
  Bench b(argc, argv, seed);
  b.reset();
  directed(b);
  for (int i = 0; i < count && b.failures < 20; i++) {
    const AllocSnapshot s = random_snapshot(b);
    const bool auto_on = b.rng()() % 16 != 0;
    const bool scramble = b.rng()() % 2 == 0;
    b.run_epoch(s, auto_on, scramble, "random");
    if (b.rng()() % 500 == 0) b.reset();
  }
  const Stats& st = b.stats;
  printf("snapshots %d: %d commits, %d minima errors, %d without participant, %d with the engine off, %d with inputs "
         "changed after the epoch end, %d with an orphan pin, %d pinned ways given, %d all-zero commits, %d with two "
         "slots on a partition, %d with a partition out of range; busy at most %" PRIu64 " cycles\n",
         st.snapshots, st.commits, st.errors, st.idle, st.auto_off, st.scrambled, st.orphan_pins, st.pinned_given,
         st.all_zero, st.duplicates, st.out_of_range, st.busy_max);
  if (b.failures) {
    printf("FAIL %d errors\n", b.failures);
    return 1;
  }
  printf("PASS %d snapshots\n", st.snapshots);
  return 0;
}
