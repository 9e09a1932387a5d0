#include <algorithm>
#include <cinttypes>
#include <cstdlib>
#include <map>
#include <string>
#include <set>
#include <unordered_map>

#include "prefetch_util.h"
#include "traffic.h"

namespace sbk {

static uint32_t partition_bits(const Harness& h) { return (1u << h.build.num_partitions) - 1u; }

// a region of pages that no other part of a test touches
static uint64_t fresh_page(Harness& h, uint64_t region) {
  return (region << 20) + uint64_t(env_rand(h.env, 1u << 16)) * 16;
}

// whole-line reads of one port at a stride, at most max_reads open at once
static std::vector<TxnPtr> read_stream(Harness& h, int port, int partition, uint64_t first, int stride, int count,
                                       int max_reads) {
  h.ports[size_t(port)]->knobs.max_reads = max_reads;
  std::vector<TxnPtr> reads;
  for (int k = 0; k < count; k++)
    reads.push_back(h.make_read(port, k % 16, partition, line_burst(uint64_t(int64_t(first) + int64_t(k) * stride))));
  if (!run_concurrent(h, reads, 4000000)) return reads;
  h.quiesce();
  return reads;
}

static int stream_fills(const Harness& h, size_t mark, const std::vector<TxnPtr>& reads, int* outside) {
  std::set<uint64_t> lines;
  for (const TxnPtr& t : reads) lines.insert(line_of(t->burst.addr));
  int n = 0, other = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    if (h.mem->log[i].kind != DownEvent::kRead) continue;
    (lines.count(h.mem->log[i].line) ? n : other)++;
  }
  if (outside) *outside = other;
  return n;
}

// reset values and field rules of the prefetch registers
static void test_pf_regs(Harness& h) {
  const int parts = h.build.num_partitions;
  h.expect_reg(SBK_PF_CTRL_OFFSET, SBK_PF_CTRL_RESET, "PF_CTRL reset");
  h.expect_reg(SBK_PF_CTRL_OFFSET, h.pf->ctrl(), "PF_CTRL reset against the model");
  for (int p = 0; p < 16; p++) {
    h.expect_reg(SBK_PF_CFG_OFFSET(p), p < parts ? SBK_PF_CFG_RESET : 0u, "PF_CFG reset");
    h.expect_reg(SBK_PF_CFG_OFFSET(p), h.pf->cfg(p), "PF_CFG reset against the model");
    h.expect_reg(SBK_PF_ISSUED_OFFSET(p), 0, "PF_ISSUED reset");
    h.expect_reg(SBK_PF_USEFUL_OFFSET(p), 0, "PF_USEFUL reset");
  }
  for (int i = 0; i < 2; i++) h.expect_reg(SBK_PF_LEVEL_OFFSET(i), 0, "PF_LEVEL reset");
  const uint32_t build2 = h.reg_read(SBK_BUILD2_OFFSET);
  if (int((build2 & SBK_BUILD2_PF_STREAMS_MASK) >> SBK_BUILD2_PF_STREAMS_SHIFT) != h.build.pf_streams)
    h.env.fail("BUILD2 0x%08x: PF_STREAMS is not the build's %d", build2, h.build.pf_streams);

  // fields only, and the levels that a PF_CFG write moves at once
  pf_control(h, 0xFFFFFFFFu);
  h.expect_reg(SBK_PF_CTRL_OFFSET, h.pf->ctrl(), "PF_CTRL all ones");
  pf_control(h, SBK_PF_CTRL_RESET);
  struct CfgStep {
    uint32_t value;
    int level;
  };
  const CfgStep steps[] = {{0xFFFFFFFFu, 4}, {pf_cfg_value(3, 1, 4), 1}, {pf_cfg_value(0, 2, 4), 1},
                           {pf_cfg_value(5, 6, 4), 4}, {pf_cfg_value(2, 3, 4), 3}, {pf_cfg_value(0, 0, 4), 0},
                           {pf_cfg_value(2, 7, 31), 2}};
  for (const CfgStep& s : steps) {
    for (int p = 0; p < 16; p++) {
      h.reg_write(SBK_PF_CFG_OFFSET(p), s.value);
      h.pf->write_cfg(p, s.value);
    }
    for (int p = 0; p < 16; p++) h.expect_reg(SBK_PF_CFG_OFFSET(p), h.pf->cfg(p), "PF_CFG read back");
    for (int p = 0; p < parts; p++)
      if (h.pf->level(p) != s.level)
        h.env.fail("model: level %d after PF_CFG 0x%x, expected %d", h.pf->level(p), s.value, s.level);
    for (int i = 0; i < 2; i++)
      h.expect_reg(SBK_PF_LEVEL_OFFSET(i), h.pf->level_reg(i), "PF_LEVEL after a PF_CFG write");
  }
  // PF_LEVEL read back to back after a PF_CFG write that moves the level, whose setup phase is in
  // the cycle after the write took effect
  for (const CfgStep& s : {CfgStep{pf_cfg_value(4, 4, 4), 4}, CfgStep{pf_cfg_value(0, 1, 4), 1}}) {
    const int p = int(env_rand(h.env, uint64_t(parts)));
    bool written = false;
    h.apb->push(ApbOp{true, SBK_PF_CFG_OFFSET(p), s.value, 0xF, [&](uint32_t, bool, uint64_t) { written = true; }});
    h.pf->write_cfg(p, s.value);
    std::vector<std::pair<uint64_t, int>> reads;
    for (int n = 0; n < 8; n++)
      h.apb->push(ApbOp{false, SBK_PF_LEVEL_OFFSET(p / 8), 0, 0xF,
                        [&reads, p](uint32_t v, bool, uint64_t at) { reads.push_back({at, pf_level_of(v, p)}); }});
    h.run_until([&] { return written && reads.size() == 8; }, 1000, "PF_LEVEL reads after a PF_CFG write");
    int late = -1;
    for (size_t n = 0; n < reads.size(); n++)
      if (reads[n].second != s.level) late = int(n);
    if (late >= 0)
      h.env.fail("PF_CFG 0x%x of partition %d: %d back-to-back reads of PF_LEVEL after the write still give the old "
                 "level, the first one with its access phase at cycle %" PRIu64,
                 s.value, p, late + 1, reads.empty() ? 0 : reads[0].first);
  }
  h.reg_write(SBK_PF_LEVEL_OFFSET(0), 0);
  h.reg_write(SBK_PF_ISSUED_OFFSET(0), 5);
  h.reg_write(SBK_PF_USEFUL_OFFSET(0), 5);
  h.expect_reg(SBK_PF_LEVEL_OFFSET(0), h.pf->level_reg(0), "PF_LEVEL is read only");
  h.expect_reg(SBK_PF_ISSUED_OFFSET(0), 0, "PF_ISSUED is read only");
  h.expect_reg(SBK_PF_USEFUL_OFFSET(0), 0, "PF_USEFUL is read only");
  for (int p = 0; p < 16; p++) {
    h.reg_write(SBK_PF_CFG_OFFSET(p), SBK_PF_CFG_RESET);
    h.pf->write_cfg(p, SBK_PF_CFG_RESET);
  }
  for (int i = 0; i < 2; i++) h.expect_reg(SBK_PF_LEVEL_OFFSET(i), 0, "PF_LEVEL at PF_CFG reset");

  // settings under which a stride stream sends no prefetch, each followed by its positive case
  h.mem->knobs = MemKnobs{};
  struct Case {
    const char* name;
    uint32_t ctrl;
    uint32_t cfg;
    bool prefetch;
  };
  const int mshrs = h.build.mshrs_per_bank;
  const Case cases[] = {
      {"PF_CFG at reset", SBK_PF_CTRL_RESET, SBK_PF_CFG_RESET, false},
      {"level 4, MSHR_MAX 0", SBK_PF_CTRL_RESET, pf_cfg_value(4, 4, 0), false},
      {"level 4, RESERVE MSHRS_PER_BANK", pf_ctrl_value(true, mshrs, 8, 4), pf_cfg_value(4, 4, 4), false},
      {"level 4, ENABLE 0", pf_ctrl_value(false, 2, 8, 4), pf_cfg_value(4, 4, 4), false},
      {"level 4", SBK_PF_CTRL_RESET, pf_cfg_value(4, 4, 4), true},
      {"level 1, RESERVE MSHRS_PER_BANK - 1", pf_ctrl_value(true, mshrs - 1, 8, 4), pf_cfg_value(1, 1, 1), true},
  };
  const int lines_held = h.build.num_banks * h.build.sets_per_bank * h.build.num_ways;
  const int stream_lines = 96;
  uint64_t region = 0x30;
  for (const Case& c : cases) {
    pf_control(h, c.ctrl);
    for (int p = 0; p < parts; p++) pf_config(h, p, int(c.cfg & 7), int((c.cfg >> 4) & 7), int((c.cfg >> 8) & 31));
    const PrefetchCounts start = pf_clear(h);
    const size_t mark = h.mem->log.size();
    const int part = int(env_rand(h.env, uint64_t(parts)));
    const std::vector<TxnPtr> reads = read_stream(h, 0, part, fresh_page(h, region++) * 64, 1, stream_lines, 1);
    int outside = 0;
    const int fills = stream_fills(h, mark, reads, &outside);
    PrefetchCounts now;
    const uint32_t off = c.prefetch ? partition_bits(h) & ~(1u << part) : partition_bits(h);
    pf_check_counts(h, start, off, c.name, false, &now);
    printf("%s: partition %d, %d fills of the stream's %d lines, %d of other lines, PF_ISSUED %u, PF_USEFUL %u\n",
           c.name, part, fills, stream_lines, outside, now.issued[size_t(part)], now.useful[size_t(part)]);
    // a prefetched line takes the oldest rank of its set, so in a cache of a few sets a prefetch can
    // evict one sent ahead of it before its read, which then fetches the line again
    if ((!c.prefetch || lines_held >= 1024) && fills != stream_lines)
      h.env.fail("%s: %d fills for %d lines read once each", c.name, fills, stream_lines);
    if (!c.prefetch && outside) h.env.fail("%s: %d fills of lines that no port read", c.name, outside);
    if (c.prefetch && now.useful[size_t(part)] == 0)
      h.env.fail("%s: no useful prefetch in a stride stream", c.name);
  }

  // CNT_CLEAR clears both prefetch counters
  h.quiesce();
  h.reg_write(SBK_CNT_CLEAR_OFFSET, 1);
  h.run(8);
  for (int p = 0; p < 16; p++) {
    h.expect_reg(SBK_PF_ISSUED_OFFSET(p), 0, "PF_ISSUED after CNT_CLEAR");
    h.expect_reg(SBK_PF_USEFUL_OFFSET(p), 0, "PF_USEFUL after CNT_CLEAR");
  }
}
SBK_TEST("top_pf_regs", test_pf_regs);

// Stream coverage: one port reads a stream of whole lines at a stride, one read open at a time,
// over several 4 KiB pages with 60-cycle memory at level 4. A demand read counts as covered when
// the downstream read of its line was sent before its AR handshake, which only a prefetch can
// have done in a stream that reads each line once from an empty cache.
static void stream_coverage(Harness& h, int stride) {
  h.mem->knobs = MemKnobs{};
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 60;
  const char* arg = h.plusarg("pf_max");
  const int level = arg ? atoi(arg) : 4;
  const int part = int(env_rand(h.env, uint64_t(h.build.num_partitions)));
  pf_config(h, part, level, level, 4);
  const PrefetchCounts start = pf_clear(h);
  const size_t mark = h.mem->log.size();
  const int count = 512, warm = 8;
  const uint64_t page = fresh_page(h, 0x40);
  const uint64_t first = stride > 0 ? page * 64 : (page + 8) * 64 - 1;
  const std::vector<TxnPtr> reads = read_stream(h, 0, part, first, stride, count, 1);
  if (h.hung()) return;

  std::unordered_map<uint64_t, uint64_t> demand_at;
  for (const TxnPtr& t : reads) demand_at[line_of(t->burst.addr)] = t->t_addr;
  const std::unordered_map<uint64_t, uint64_t> fills = first_fills(h, mark);
  std::unordered_map<uint64_t, int> fetched;
  int outside_window = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind != DownEvent::kRead) continue;
    fetched[e.line]++;
    const auto d = demand_at.find(e.line);
    const bool prefetch = d == demand_at.end() || e.cycle < d->second;
    if (prefetch && !h.pf_window.count(e.line)) {
      if (outside_window++ < 4)
        h.env.fail("stream: prefetch of line 0x%llx at cycle %" PRIu64 " lies in no trigger's window",
                   (unsigned long long)e.line, e.cycle);
    }
  }
  int covered = 0, measured = 0, twice = 0;
  std::map<int, int> missed_at;
  for (size_t k = size_t(warm); k < reads.size(); k++) {
    const uint64_t line = line_of(reads[k]->burst.addr);
    measured++;
    const auto f = fills.find(line);
    const bool hit = f != fills.end() && f->second < reads[k]->t_addr;
    covered += hit;
    if (!hit) missed_at[int(line & 63)]++;
  }
  std::string missed;
  for (const auto& [index, n] : missed_at) missed += " " + std::to_string(index) + "x" + std::to_string(n);
  printf("stream: uncovered reads by line index in the page (index x count):%s\n", missed.c_str());
  for (const auto& f : fetched)
    if (f.second > 1 && twice++ < 4)
      h.env.fail("stream: line 0x%llx read %d times from memory", (unsigned long long)f.first, f.second);
  PrefetchCounts now;
  pf_check_counts(h, start, partition_bits(h) & ~(1u << part), "stream", false, &now);
  const double share = double(covered) / double(measured);
  const double useful = double(now.useful[size_t(part)]) / double(count);
  printf("stream stride %d at level %d, partition %d: %d of %d demand reads after the first %d covered at the pins, "
         "PF_ISSUED %u, PF_USEFUL %u (%.1f%% of the %d reads), %d prefetches outside every trigger's window\n",
         stride, level, part, covered, measured, warm, now.issued[size_t(part)], now.useful[size_t(part)],
         100.0 * useful, count, outside_window);
  char name[64];
  snprintf(name, sizeof name, "stream coverage stride %d", stride);
  h.print_result(name, 100.0 * share, "% of demand reads", ">= 90", share >= 0.9);
  if (share < 0.9)
    h.env.fail("stream stride %d: %.1f%% of demand reads covered by a prefetch, requirement at least 90%%", stride,
               100.0 * share);
}

SBK_TEST("top_pf_stream", [](Harness& h) { stream_coverage(h, 1); });
SBK_TEST("top_pf_stream_down", [](Harness& h) { stream_coverage(h, -1); });
SBK_TEST("top_pf_stream_stride3", [](Harness& h) { stream_coverage(h, 3); });

// Throttle over epochs of 65,536 cycles. The traffic stops 3,000 cycles before each epoch end and
// the block drains, so the counts read then are those of the epoch. The model applies the rules to
// its own trigger counts and to the PF_ISSUED and PF_USEFUL deltas, and the level read after the
// end must be the model's and the step that the test expects.
class ThrottleRun {
 public:
  explicit ThrottleRun(Harness& h) : h_(h) {
    h.reg_write(SBK_EPOCH_LEN_OFFSET, 65536);
    h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
    h.on_cycle = [this] { watch_.sample(h_.dut(), h_.env.cycle); };
    next_end_ = h.init_done_cycle() + 65536;
  }
  ~ThrottleRun() { h_.on_cycle = nullptr; }

  void epoch(const std::function<void()>& traffic, const std::vector<std::pair<int, int>>& expected) {
    const size_t seen = watch_.ends.size();
    while (!h_.hung() && h_.env.cycle + 3000 < next_end_) {
      traffic();
      h_.tick();
    }
    h_.drain();
    h_.quiesce(64);
    if (watch_.ends.size() != seen) h_.env.fail("throttle: an epoch ended before the traffic had drained");
    std::array<uint32_t, 16> di{}, du{}, triggers{};
    std::array<int, 16> before{};
    for (int p = 0; p < h_.build.num_partitions; p++) {
      const uint32_t i = h_.reg_read(SBK_PF_ISSUED_OFFSET(p)), u = h_.reg_read(SBK_PF_USEFUL_OFFSET(p));
      di[size_t(p)] = i - issued_[size_t(p)];
      du[size_t(p)] = u - useful_[size_t(p)];
      issued_[size_t(p)] = i;
      useful_[size_t(p)] = u;
      triggers[size_t(p)] = h_.pf->triggers(p);
      before[size_t(p)] = h_.pf->level(p);
    }
    h_.run_until([&] { return watch_.ends.size() > seen; }, 10000, "epoch end");
    h_.run(8);
    h_.pf->epoch_end(di, du);
    epochs_++;
    for (int i = 0; i < 2; i++) h_.expect_reg(SBK_PF_LEVEL_OFFSET(i), h_.pf->level_reg(i), "PF_LEVEL at an epoch end");
    for (const auto& [part, want] : expected) {
      const int level = pf_read_level(h_, part);
      printf("epoch %d, partition %d: level %d, triggers %u, issued %u, useful %u, level read %d, model %d\n", epochs_,
             part, before[size_t(part)], triggers[size_t(part)], di[size_t(part)], du[size_t(part)], level,
             h_.pf->level(part));
      if (level != want)
        h_.env.fail("throttle: partition %d at level %d after epoch %d, expected %d", part, level, epochs_, want);
    }
    h_.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
    if (!watch_.ends.empty()) next_end_ = watch_.ends.back() + 65536;
  }

 private:
  Harness& h_;
  EpochWatch watch_;
  uint64_t next_end_ = 0;
  std::array<uint32_t, 16> issued_{}, useful_{};
  int epochs_ = 0;
};

// a stride-1 stream of whole lines on one port, one read open at a time
struct StreamSource {
  Harness& h;
  int port, part;
  uint64_t next;
  int id = 0;
  void operator()() {
    AxiMaster& m = *h.ports[size_t(port)];
    if (m.queued() || m.reads_out()) return;
    m.push(h.make_read(port, id, part, line_burst(next++)));
    id = (id + 1) % 16;
  }
};

// Random single-line reads and writes on a few ports. Every access goes to a page that no other
// access touches, so no entry gets a stride and the trigger count is 0 in any order of training.
struct RandomSource {
  Harness& h;
  std::vector<int> ports;
  int part;
  std::set<uint64_t> pages;
  void operator()() {
    for (int p : ports) {
      AxiMaster& m = *h.ports[size_t(p)];
      if (m.queued() > 1 || m.reads_out() + m.writes_out() > 6) continue;
      uint64_t page;
      do page = (uint64_t(0x60) << 20) + env_rand(h.env, 1u << 20);
      while (!pages.insert(page).second);
      const uint64_t line = page * 64 + env_rand(h.env, 64);
      const int id = int(env_rand(h.env, 16));
      const bool write = h.env.chance(0.3);
      m.push(write ? h.make_write(p, id, part, line_burst(line)) : h.make_read(p, id, part, line_burst(line)));
    }
  }
};

static std::array<int, 3> three_partitions(Harness& h) {
  std::vector<int> all;
  for (int p = 0; p < h.build.num_partitions; p++) all.push_back(p);
  std::shuffle(all.begin(), all.end(), h.env.rng);
  return {all[0], all[1], all[2]};
}

// A partition at MIN 0 and MAX 4 under a stride stream whose prefetches are used rises one level
// per epoch from 0 to 4. In the same epochs another one, moved to level 4 and then given MIN 1 and
// MAX 4, falls one level per epoch to 1 under random traffic.
static void test_pf_throttle_rise(Harness& h) {
  busy_memory_knobs(h.mem->knobs, 60);
  const auto [rise, fall, unused] = three_partitions(h);
  (void)unused;
  pf_config(h, rise, 0, 4, 4);
  // the timing of the move is checked by top_pf_regs
  pf_config(h, fall, 4, 4, 4);
  h.run(8);
  if (pf_read_level(h, fall) != 4) h.env.fail("throttle: PF_CFG MIN 4 MAX 4 did not move the level to 4");
  pf_config(h, fall, 1, 4, 4);
  h.run(8);
  if (pf_read_level(h, fall) != 4) h.env.fail("throttle: PF_CFG MIN 1 MAX 4 moved a level of 4");
  ThrottleRun run(h);
  StreamSource stream{h, 0, rise, fresh_page(h, 0x50) * 64};
  RandomSource random{h, {1, 2}, fall, {}};
  const int falls[] = {3, 2, 1, 1};
  for (int e = 1; e <= 4 && !h.hung(); e++)
    run.epoch([&] { stream(); random(); }, {{rise, e}, {fall, falls[e - 1]}});
}
SBK_TEST("top_pf_throttle_rise", test_pf_throttle_rise);

// The same fall alone to MIN 2, a partition at MIN 0 and MAX 4 under random traffic that stays at
// 0, and one under a used stride stream at MIN 0 and MAX 2 that rises to 2 and is held there.
static void test_pf_throttle_fall(Harness& h) {
  busy_memory_knobs(h.mem->knobs, 60);
  const auto [fall, idle, held] = three_partitions(h);
  pf_config(h, fall, 4, 4, 4);
  pf_config(h, fall, 2, 4, 4);
  pf_config(h, idle, 0, 4, 4);
  pf_config(h, held, 0, 2, 4);
  ThrottleRun run(h);
  StreamSource stream{h, 0, held, fresh_page(h, 0x50) * 64};
  RandomSource random{h, {1, 2}, fall, {}};
  RandomSource other{h, {3}, idle, {}};
  const int falls[] = {3, 2, 2, 2}, holds[] = {1, 2, 2, 2};
  for (int e = 0; e < 4 && !h.hung(); e++)
    run.epoch([&] { stream(); random(); other(); }, {{fall, falls[e]}, {held, holds[e]}, {idle, 0}});
}
SBK_TEST("top_pf_throttle_fall", test_pf_throttle_fall);

// A downstream read from its AR handshake to its last R beat, or to the first address handshake
// of a port request of its line, after which the entry may be a demand entry. A read sent after such
// a handshake is left out, so every interval is a prefetch entry in the block, which holds its
// entry at least that long.
struct PrefetchFill {
  uint64_t line;
  int bank;
  uint64_t start, end;
};

static std::vector<PrefetchFill> prefetch_fills(const Harness& h, size_t log_mark, size_t done_mark,
                                                const std::unordered_map<uint64_t, uint64_t>& demand_at) {
  std::vector<PrefetchFill> out;
  std::vector<bool> used(h.mem->fills_done.size(), false);
  for (size_t i = log_mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind != DownEvent::kRead) continue;
    uint64_t end = h.env.cycle;
    for (size_t k = done_mark; k < h.mem->fills_done.size(); k++) {
      if (used[k] || h.mem->fills_done[k].id != e.id || h.mem->fills_done[k].cycle < e.cycle) continue;
      used[k] = true;
      end = h.mem->fills_done[k].cycle;
      break;
    }
    const auto d = demand_at.find(e.line);
    if (d != demand_at.end() && d->second <= e.cycle) continue;
    if (d != demand_at.end()) end = std::min(end, d->second);
    out.push_back(PrefetchFill{e.line, int(e.id >> 4), e.cycle, end});
  }
  return out;
}

// the most intervals open at once among those the filter keeps
static int most_open(const std::vector<PrefetchFill>& fills, const std::function<bool(const PrefetchFill&)>& keep) {
  std::vector<std::pair<uint64_t, int>> edges;
  for (const PrefetchFill& f : fills)
    if (keep(f)) {
      edges.push_back({f.start, 1});
      edges.push_back({f.end, -1});
    }
  std::sort(edges.begin(), edges.end());
  int open = 0, most = 0;
  for (const auto& e : edges) most = std::max(most, open += e.second);
  return most;
}

static void note_demands(const std::vector<TxnPtr>& txns, std::unordered_map<uint64_t, uint64_t>& demand_at) {
  for (const TxnPtr& t : txns) {
    const uint64_t line = line_of(t->burst.addr);
    const auto it = demand_at.find(line);
    if (it == demand_at.end() || t->t_addr < it->second) demand_at[line] = t->t_addr;
  }
}

// Back-to-back prefetches of one bank at 4 MSHRs per bank: streams at a stride of NUM_BANKS lines
// keep every line of a trigger in one bank, and slow memory keeps the fills open. Prefetch entries
// never exceed PF_CFG.MSHR_MAX per partition and bank, nor MSHRS_PER_BANK - PF_CTRL.RESERVE per
// bank, since each allocation needs more than RESERVE free entries.
static void test_pf_limits(Harness& h) {
  if (h.build.mshrs_per_bank != 4) {
    h.env.fail("top_pf_limits_m4 needs the build with 4 MSHRs per bank, this one has %d", h.build.mshrs_per_bank);
    return;
  }
  h.mem->knobs = MemKnobs{};
  h.mem->knobs.read_latency_min = 150;
  h.mem->knobs.read_latency_max = 250;
  const int banks = h.build.num_banks;
  struct Phase {
    int reserve, mshr_max, partitions;
  };
  const Phase phases[] = {{1, 2, 2}, {1, 31, 1}, {2, 31, 1}};
  const auto [part_a, part_b, idle] = three_partitions(h);
  const int parts[2] = {part_a, part_b};
  uint64_t region = 0x70;
  for (const Phase& ph : phases) {
    pf_control(h, pf_ctrl_value(true, ph.reserve, 8, 4));
    for (int k = 0; k < 2; k++) pf_config(h, parts[k], 4, 4, ph.mshr_max);
    h.quiesce();
    const size_t log_mark = h.mem->log.size(), done_mark = h.mem->fills_done.size();
    const PrefetchCounts start = pf_clear(h);
    // The first four lines of every page are read beforehand by a partition at level 0, so the
    // stream's training reads hit and hold no entry when its first trigger sends four lines.
    std::vector<TxnPtr> all, warm;
    std::vector<uint64_t> pages[2];
    for (int k = 0; k < ph.partitions; k++) {
      h.ports[size_t(k)]->knobs.max_reads = 1;
      uint64_t page = fresh_page(h, region++);
      for (int n = 0; n < 4; n++) pages[k].push_back(page + uint64_t(n));
      for (uint64_t pg : pages[k]) {
        for (int i = 0; i < 4 * banks; i += banks)
          warm.push_back(h.make_read(4, int(warm.size() % 16), idle, line_burst(pg * 64 + uint64_t(i))));
        for (int i = 0; i < 64; i += banks)
          all.push_back(h.make_read(k, int(all.size() % 16), parts[k], line_burst(pg * 64 + uint64_t(i))));
      }
    }
    if (!run_concurrent(h, warm, 400000)) return;
    h.quiesce();
    // the second stream starts once the first one's trigger has filled its bank queue
    for (const TxnPtr& t : all)
      if (t->port == 1) {
        t->not_before = h.env.cycle + 80;
        break;
      }
    if (!run_concurrent(h, all, 4000000)) return;
    h.quiesce();
    std::unordered_map<uint64_t, uint64_t> demand_at;
    note_demands(all, demand_at);
    note_demands(warm, demand_at);
    const std::vector<PrefetchFill> fills = prefetch_fills(h, log_mark, done_mark, demand_at);
    auto owner = [&](const PrefetchFill& f) {
      for (int k = 0; k < ph.partitions; k++)
        for (uint64_t pg : pages[k])
          if ((f.line >> 6) == pg) return k;
      return -1;
    };
    const int bank_limit = h.build.mshrs_per_bank - ph.reserve;
    const int part_limit = std::min(ph.mshr_max, bank_limit);
    int most_part = 0, most_bank = 0;
    for (int b = 0; b < banks; b++) {
      const int in_bank = most_open(fills, [&](const PrefetchFill& f) { return f.bank == b; });
      most_bank = std::max(most_bank, in_bank);
      if (in_bank > bank_limit)
        h.env.fail("RESERVE %d: %d prefetch fills open at once in bank %d, at most %d allowed", ph.reserve, in_bank, b,
                   bank_limit);
      for (int k = 0; k < ph.partitions; k++) {
        const int n = most_open(fills, [&](const PrefetchFill& f) { return f.bank == b && owner(f) == k; });
        most_part = std::max(most_part, n);
        if (n > ph.mshr_max)
          h.env.fail("MSHR_MAX %d: %d prefetch fills of partition %d open at once in bank %d",
                     ph.mshr_max, n, parts[k], b);
      }
    }
    int strays = 0;
    for (const PrefetchFill& f : fills) strays += owner(f) < 0;
    if (strays) h.env.fail("%d prefetch fills outside the streams' pages", strays);
    char what[64];
    snprintf(what, sizeof what, "limits RESERVE %d MSHR_MAX %d", ph.reserve, ph.mshr_max);
    pf_check_counts(h, start, partition_bits(h) & ~(1u << part_a) & ~(1u << part_b), what);
    printf("%s: %zu prefetch fills, at most %d open in one bank and %d of one partition in one bank (limits %d and "
           "%d)\n",
           what, fills.size(), most_bank, most_part, bank_limit, part_limit);
    // A limit that the traffic never reached was not tested. With two partitions the first phase
    // tests MSHR_MAX, and its bank total is only reported, since the later phases test RESERVE.
    if (most_part < part_limit || (ph.partitions == 1 && most_bank < bank_limit))
      h.env.fail("%s: the prefetch fills never reached the limit, so it was not tested", what);
  }
}
SBK_TEST("top_pf_limits_m4", test_pf_limits);

// A prefetch fill that fails, with a port read of its line on another port whose AR handshake is
// swept over the cycles around the fill's last R beat. A read that saw the failed fill (merged
// before the free, or sent before the prefetch took an entry) is answered SLVERR on every beat,
// sends no fill of its own and logs DN_FILL_ERR. A later one fetches the line itself and gets OKAY
// with the line's data, and nothing is logged.
static void test_pf_fill_error(Harness& h) {
  h.check_responses = false;
  h.mem->knobs = MemKnobs{};
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 80;
  const int part = int(env_rand(h.env, uint64_t(h.build.num_partitions)));
  pf_config(h, part, 4, 4, 4);
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_DN_ERR_MASK);
  uint64_t region = 0x80;
  int64_t lead = -1;
  int merged = 0, own = 0, skipped = 0, first_own = 1000, last_merged = -1000;
  for (int offset = -24; offset <= 12 && !h.hung(); offset++) {
    const bool calibrate = lead < 0;
    const uint64_t page = fresh_page(h, region++);
    const uint64_t x = page * 64 + 4;
    h.errors.set_read_error_once(x, kSlvErr);
    h.quiesce();
    const size_t log_mark = h.mem->log.size(), done_mark = h.mem->fills_done.size();
    h.ports[0]->knobs.max_reads = 1;
    std::vector<TxnPtr> train;
    for (int i = 0; i < 4; i++) train.push_back(h.make_read(0, i, part, line_burst(page * 64 + uint64_t(i))));
    for (const TxnPtr& t : train) h.issue(t);
    h.run_until([&] { return train[3]->addr_done; }, 100000, "training reads");
    TxnPtr demand;
    if (!calibrate) {
      demand = h.make_read(1, 5, part, line_burst(x));
      demand->not_before = train[3]->t_addr + uint64_t(lead + offset);
      h.issue(demand);
    }
    h.run_until([&] { return all_done(train) && (!demand || demand->done); }, 100000, "fill error trial");
    h.quiesce();
    uint64_t fail_done = 0;
    int x_fills = 0;
    for (size_t k = done_mark; k < h.mem->fills_done.size(); k++)
      if (h.mem->fills_done[k].line == x && h.mem->fills_done[k].resp != kOkay && !fail_done)
        fail_done = h.mem->fills_done[k].cycle;
    x_fills = fills_of(h, log_mark, x);
    if (calibrate) {
      if (!fail_done || x_fills != 1) {
        h.env.fail("fill error: the trigger's prefetch of line 0x%llx was not seen (%d fills)",
                   (unsigned long long)x, x_fills);
        return;
      }
      lead = int64_t(fail_done - train[3]->t_addr);
      h.check_error_log("failed prefetch fill with no request of its line");
      printf("fill error: the failed prefetch fill of line +4 ends %" PRId64 " cycles after the fourth read's AR\n",
             lead);
      offset--;
      continue;
    }
    h.errors.clear();
    const int64_t at = int64_t(demand->t_addr) - int64_t(fail_done ? fail_done : demand->t_addr);
    const bool slverr = demand->rresp[0] == kSlvErr;
    bool same = true;
    for (int b = 0; b < 4; b++) same = same && (demand->rresp[size_t(b)] == kSlvErr) == slverr;
    if (!same) h.env.fail("fill error: the read at %+" PRId64 " has SLVERR on some beats only", at);
    if (!fail_done) {
      skipped++;
      printf("fill error: offset %+d, no failed fill of the line seen, %d fills\n", offset, x_fills);
      h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
      h.reg_write(SBK_IRQ_STATUS_OFFSET, 0xFF);
      h.model->clear_errors();
      h.model->error_log().irq_status = 0;
      continue;
    }
    if (slverr) {
      merged++;
      last_merged = std::max(last_merged, int(at));
      if (x_fills != 1)
        h.env.fail("fill error: the read at %+" PRId64 " failed but %d fills of its line were sent", at, x_fills);
      h.model->log_event(CacheModel::kErrDnFill, x, h.model->bank_of(x), h.model->set_of(x), 0);
    } else {
      own++;
      first_own = std::min(first_own, int(at));
      if (x_fills != 2)
        h.env.fail("fill error: the read at %+" PRId64 " got OKAY after %d fills of its line", at, x_fills);
      const LineData want = h.mem->image.line(x);
      for (int b = 0; b < 4; b++)
        for (int l = 0; l < 16; l++)
          if (demand->rdata[size_t(b)][size_t(l)] != want[size_t(16 * b + l)]) {
            h.env.fail("fill error: the read at %+" PRId64 " returned wrong data", at);
            b = 4;
            break;
          }
    }
    printf("fill error: AR %+" PRId64 " cycles from the failed fill's last beat: %s, %d fills of the line\n", at,
           slverr ? "SLVERR" : "OKAY", x_fills);
    h.check_error_log("read of a line whose prefetch fill failed");
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.reg_write(SBK_IRQ_STATUS_OFFSET, 0xFF);
    h.model->clear_errors();
    h.model->error_log().irq_status = 0;
  }
  printf("fill error: %d reads saw the failed fill (latest at %+d), %d fetched the line again (earliest at %+d), %d "
         "trials without the prefetch\n",
         merged, last_merged, own, first_own, skipped);
  if (!merged || !own) h.env.fail("fill error: the sweep did not reach both sides of the free");
  if (merged && own && last_merged >= first_own)
    h.env.fail("fill error: a read at %+d saw the failed fill after one at %+d had fetched the line",
               last_merged, first_own);
  if (skipped > 4) h.env.fail("fill error: %d of the trials had no prefetch of the line", skipped);
}
SBK_TEST("top_pf_fill_error", test_pf_fill_error);

// settings drawn at random, and the partitions that may issue no prefetch under them
static uint32_t random_prefetch_settings(Harness& h) {
  const int mshrs = h.build.mshrs_per_bank;
  const bool enable = h.env.chance(0.9);
  const int reserve =
      h.env.chance(0.8) ? int(env_rand(h.env, uint64_t(mshrs))) : int(h.env.rand_range(uint64_t(mshrs), 31));
  pf_control(h, pf_ctrl_value(enable, reserve, int(env_rand(h.env, 21)), int(env_rand(h.env, 21))));
  uint32_t off = 0;
  for (int p = 0; p < h.build.num_partitions; p++) {
    const int lo = int(env_rand(h.env, 6)), hi = int(env_rand(h.env, 6));
    const int mshr_max = h.env.chance(0.1) ? 0 : int(h.env.rand_range(1, uint64_t(mshrs + 2)));
    pf_config(h, p, lo, hi, mshr_max);
    if (h.pf->level(p) == 0 || mshr_max == 0) off |= 1u << p;
  }
  if (!enable || reserve >= mshrs) off = partition_bits(h);
  printf("prefetch settings: PF_CTRL 0x%08x, levels", h.pf->ctrl());
  for (int p = 0; p < h.build.num_partitions; p++) printf(" %d/%d", h.pf->level(p), h.pf->mshr_max(p));
  printf(", no prefetch from 0x%04x\n", off);
  return off;
}

// a port that streams whole-line reads and some writes at a random stride, moving to a new page,
// stride and partition every few dozen lines
struct StrideTraffic {
  Harness& h;
  int port;
  std::vector<int> parts;
  int left;
  uint64_t line = 0;
  int stride = 1, part = 0, run = 0;
  void step() {
    AxiMaster& m = *h.ports[size_t(port)];
    if (left <= 0 || m.queued() >= 2) return;
    if (run == 0) {
      static const int strides[] = {1, -1, 2, -2, 3, 4, -4, 7, 1, 1};
      stride = strides[env_rand(h.env, 10)];
      part = parts[env_rand(h.env, parts.size())];
      run = int(h.env.rand_range(16, 96));
      line = ((uint64_t(0x90) << 20) + env_rand(h.env, 1u << 12)) * 64 + env_rand(h.env, 64);
    }
    run--;
    left--;
    const int id = int(env_rand(h.env, 13));
    TxnPtr t;
    if (h.env.chance(0.2)) {
      t = h.make_write(port, id, part, line_burst(line));
      h.fill_write(*t, h.env.chance(0.5));
    } else {
      t = h.make_read(port, id, part, line_burst(line));
    }
    h.issue(t);
    line = uint64_t(int64_t(line) + stride);
  }
};

// random traffic at random prefetch settings under the scoreboard: two ports stream at strides
// through partitions 0 to 3, three send random bursts over a pool of conflicting lines with
// exclusive pairs in partitions 4 and 5, and some lines of both kinds fail their fills
static void test_pf_random(Harness& h) {
  const uint32_t off = random_prefetch_settings(h);
  busy_memory_knobs(h.mem->knobs, 120);
  h.mem->knobs.error_one_beat = true;
  for (auto& m : h.ports) busy_port_knobs(*m);
  std::vector<int> sets;
  for (int s = 0; s < 8; s++) sets.push_back(s * 5);
  const std::vector<uint64_t> pool = lines_in_sets(h, sets, 0x20, h.build.num_ways + 8);
  for (int i = 0; i < 4; i++) h.errors.set_read_error(pool[size_t(i * 37) % pool.size()], i % 2 ? kDecErr : kSlvErr);
  std::vector<TrafficMix> mixes(5);
  for (int p = 2; p < 5; p++) {
    mixes[size_t(p)].lines = pool;
    mixes[size_t(p)].partitions = {4, 5};
    mixes[size_t(p)].exclusive_pair = 0.03;
    for (int i = 0; i < 15; i++)
      mixes[size_t(p)].exclusive_lines.push_back(h.line_in(i % h.build.num_banks, 200 + i, 0x300 + uint64_t(p)));
  }
  const PrefetchCounts start = pf_clear(h);
  TrafficRunner run(h, mixes);
  run.start(500);
  StrideTraffic streams[2] = {{h, 0, {0, 1, 2, 3}, 1500}, {h, 1, {0, 1, 2, 3}, 1500}};
  run.every_cycle = [&] {
    for (StrideTraffic& s : streams) s.step();
    // the stride ports end with the others; a random line of theirs fails at times
    if (h.env.chance(0.002)) h.errors.set_read_error_once(streams[env_rand(h.env, 2)].line, kSlvErr);
  };
  run.run(4000000);
  while (!h.hung() && (streams[0].left > 0 || streams[1].left > 0)) {
    for (StrideTraffic& s : streams) s.step();
    h.tick();
  }
  h.drain();
  pf_check_counts(h, start, off, "random");
  printf("random: %" PRIu64 " transactions on the pool ports, %" PRIu64 " exclusive pairs succeeded, %" PRIu64
         " triggers in the model\n",
         run.issued, run.exclusive_ok, h.pf_triggers);
  h.errors.clear();
}
SBK_TEST("top_pf_random", test_pf_random);

// Resets in mid-traffic with prefetches queued and in flight, then accesses from the first cycle
// after the sweep. After each reset every prefetch register is at its reset value, and with
// PF_CFG at reset a stream over the same pages fetches only the lines it reads, so no prefetch
// queued before the reset is sent. Prefetching at level 4 then covers a stream again.
static void test_pf_reset(Harness& h) {
  std::vector<int> sets;
  for (int s = 0; s < 8; s++) sets.push_back(s * 3);
  const std::vector<uint64_t> pool = lines_in_sets(h, sets, 0x30, h.build.num_ways + 6);
  for (int round = 0; round < 3 && !h.hung(); round++) {
    for (int p = 0; p < h.build.num_partitions; p++) pf_config(h, p, 4, 4, int(h.env.rand_range(1, 4)));
    pf_control(h, pf_ctrl_value(true, int(env_rand(h.env, 3)), 8, 4));
    busy_memory_knobs(h.mem->knobs, 200);
    std::vector<TrafficMix> mixes(5);
    for (int p = 3; p < 5; p++) {
      mixes[size_t(p)].lines = pool;
      mixes[size_t(p)].partitions = {p};
    }
    TrafficRunner run(h, mixes);
    run.start(100000);
    StrideTraffic streams[3] = {{h, 0, {0}, 100000}, {h, 1, {1}, 100000}, {h, 2, {2}, 100000}};
    const uint64_t stop = h.env.cycle + h.env.rand_range(800, 5000);
    while (h.env.cycle < stop && !h.hung()) {
      run.step();
      for (StrideTraffic& s : streams) s.step();
      h.tick();
    }
    const uint64_t pages[3] = {streams[0].line >> 6, streams[1].line >> 6, streams[2].line >> 6};
    printf("reset round %d at cycle %" PRIu64 ": %d transactions open or queued at the ports, %d fills open "
           "downstream\n",
           round, h.env.cycle, h.outstanding(), h.mem->reads_open());

    // accesses presented through the sweep, taken in the first cycle the ports are ready
    std::vector<TxnPtr> first;
    h.set_reset_hook([&] {
      first.clear();
      first.push_back(h.make_read(0, 1, 0, line_burst(pages[0] * 64)));
      first.push_back(h.make_write(1, 2, 1, line_burst(pages[1] * 64 + 1)));
      for (const TxnPtr& t : first) h.issue(t);
    });
    h.reset(int(h.env.rand_range(1, 12)));
    h.set_reset_hook(nullptr);
    h.drain();
    uint64_t taken = ~0ull;
    for (const TxnPtr& t : first) taken = std::min(taken, t->t_addr);
    if (taken != h.first_addr_ready_cycle())
      h.env.fail("reset: first address handshake at cycle %" PRIu64 ", an address ready first high at %" PRIu64, taken,
                 h.first_addr_ready_cycle());
    h.expect_reg(SBK_PF_CTRL_OFFSET, SBK_PF_CTRL_RESET, "PF_CTRL after reset");
    for (int p = 0; p < 16; p++) {
      h.expect_reg(SBK_PF_CFG_OFFSET(p), h.pf->cfg(p), "PF_CFG after reset");
      h.expect_reg(SBK_PF_ISSUED_OFFSET(p), 0, "PF_ISSUED after reset");
      h.expect_reg(SBK_PF_USEFUL_OFFSET(p), 0, "PF_USEFUL after reset");
    }
    for (int i = 0; i < 2; i++) h.expect_reg(SBK_PF_LEVEL_OFFSET(i), 0, "PF_LEVEL after reset");

    // the same pages with PF_CFG at reset, then at level 4
    h.mem->knobs = MemKnobs{};
    const size_t mark = h.mem->log.size();
    std::vector<TxnPtr> again;
    for (int k = 0; k < 3; k++)
      for (int i = 0; i < 24; i++)
        again.push_back(h.make_read(k, i % 16, k, line_burst(pages[k] * 64 + uint64_t(i + 2))));
    for (auto& m : h.ports) m->knobs = MasterKnobs{};
    for (int k = 0; k < 3; k++) h.ports[size_t(k)]->knobs.max_reads = 1;
    run_concurrent(h, again, 400000);
    h.quiesce();
    int outside = 0;
    const int fills = stream_fills(h, mark, again, &outside);
    if (fills != int(again.size()) || outside)
      h.env.fail("reset: %d fills for %zu lines read once with prefetching off, and %d fills of other lines", fills,
                 again.size(), outside);
    pf_config(h, 0, 4, 4, 4);
    const size_t mark4 = h.mem->log.size();
    const std::vector<TxnPtr> on = read_stream(h, 0, 0, pages[0] * 64 + 32, 1, 24, 1);
    stream_fills(h, mark4, on, &outside);
    if (!outside && !h.hung()) h.env.fail("reset: no prefetch at level 4 after the reset");
  }
}
SBK_TEST("top_pf_reset", test_pf_reset);

// Meetings with a prefetch. In each trial four reads of a fresh page on port 0 train a stream at
// level 4, whose trigger sends lines 4 to 7 of the page, and another request meets line 4 (x) at
// an offset from the fourth read's AR handshake. The offsets run from before the prefetch takes an
// entry to after its install. What each trial shows at the pins decides which order the block took
// where the outcome depends on it, and the rest of the outcome is checked against that order.
struct Trial {
  int offset = 0;
  uint64_t page = 0, x = 0;
  uint64_t trained = 0;   // AR handshake of the fourth read
  uint64_t x_fill = 0;    // AR handshake of the first fill of x, 0 for none
  uint64_t x_done = 0;    // last R beat of that fill
  int x_fills = 0;
  uint64_t other_at = 0;  // the other request's address handshake, or the start of its command
  size_t log_mark = 0;
  PrefetchCounts start;
  PrefetchCounts end;
  std::vector<TxnPtr> txns;
};

struct Meeting {
  const char* name;
  // starts the other request at cycle `at`; every transaction it issues goes to t.txns
  std::function<void(Harness&, Trial&, uint64_t at)> start;
  // runs until the other request is complete
  std::function<bool(Harness&, Trial&)> done;
  // checks after the trial has drained
  std::function<void(Harness&, Trial&)> check;
  int part = 0;
  int probe_part = 0;  // a partition with an empty mask, for probes
  bool counts = true;  // pf_check_counts applies (no engine fills)
};

static void run_meeting(Harness& h, Meeting& m, int first_offset, int last_offset, int step) {
  h.mem->knobs = MemKnobs{};
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 60;
  const int parts = h.build.num_partitions;
  m.part = int(env_rand(h.env, uint64_t(parts - 1)));
  m.probe_part = parts - 1;
  set_masks(h, {{m.probe_part, 0}});
  pf_config(h, m.part, 4, 4, 4);
  uint64_t region = 0xA0;
  int trials = 0, before = 0, after = 0;
  for (int offset = first_offset; offset <= last_offset && !h.hung(); offset += step) {
    Trial t;
    t.offset = offset;
    t.page = fresh_page(h, region++);
    t.x = t.page * 64 + 4;
    h.quiesce();
    t.start = pf_clear(h);
    t.log_mark = h.mem->log.size();
    const size_t done_mark = h.mem->fills_done.size();
    h.ports[0]->knobs.max_reads = 1;
    std::vector<TxnPtr> train;
    for (int i = 0; i < 4; i++) train.push_back(h.make_read(0, i, m.part, line_burst(t.page * 64 + uint64_t(i))));
    for (const TxnPtr& r : train) h.issue(r);
    h.run_until([&] { return train[3]->addr_done; }, 100000, "training reads");
    t.trained = train[3]->t_addr;
    m.start(h, t, t.trained + uint64_t(std::max(0, offset)));
    h.run_until([&] { return all_done(train) && m.done(h, t); }, 400000, m.name);
    h.quiesce();
    for (size_t i = t.log_mark; i < h.mem->log.size(); i++)
      if (h.mem->log[i].kind == DownEvent::kRead && h.mem->log[i].line == t.x && !t.x_fill)
        t.x_fill = h.mem->log[i].cycle;
    for (size_t k = done_mark; k < h.mem->fills_done.size(); k++)
      if (h.mem->fills_done[k].line == t.x && !t.x_done) t.x_done = h.mem->fills_done[k].cycle;
    t.x_fills = fills_of(h, t.log_mark, t.x);
    if (!t.other_at && !t.txns.empty()) t.other_at = t.txns[0]->t_addr;
    m.check(h, t);
    if (m.counts) {
      char what[96];
      snprintf(what, sizeof what, "%s at %+d", m.name, offset);
      pf_check_counts(h, t.start, partition_bits(h) & ~(1u << m.part), what, false, &t.end);
    }
    trials++;
    (t.x_fill && t.x_fill < t.other_at ? after : before)++;
  }
  printf("%s: %d trials, %d with the prefetch's fill of x first, %d with the other request first\n", m.name, trials,
         after, before);
  // a sweep that never met an open prefetch, or never came first, did not test the meeting
  if (!after || !before) h.env.fail("%s: the sweep did not give both orders", m.name);
  set_masks(h, {{m.probe_part, (1u << h.build.num_ways) - 1u}});
}

static bool txns_done(Harness&, Trial& t) { return all_done(t.txns); }

// the prefetch of x came first: its fill was sent before the other request's handshake
static bool prefetch_first(const Trial& t) { return t.x_fill && t.x_fill < t.other_at; }

static void expect_useful(Harness& h, const Meeting& m, const Trial& t, bool hit_later) {
  const uint32_t useful = h.reg_read(SBK_PF_USEFUL_OFFSET(m.part));
  if (useful > 1 + uint32_t(hit_later))
    h.env.fail("%s at %+d: PF_USEFUL %u after one request of a prefetched line", m.name, t.offset, useful);
  if (prefetch_first(t) && useful == 0)
    h.env.fail("%s at %+d: the request met the prefetch of its line, yet PF_USEFUL is 0", m.name, t.offset);
}

static void collide_read(Harness& h) {
  Meeting m{"read", nullptr, txns_done, nullptr};
  m.start = [&m](Harness& h, Trial& t, uint64_t at) {
    TxnPtr r = h.make_read(1, 7, m.part, line_burst(t.x));
    r->not_before = at;
    t.txns.push_back(r);
    h.issue(r);
  };
  m.check = [&m](Harness& h, Trial& t) {
    if (t.x_fills != 1) h.env.fail("read at %+d: %d fills of line x", t.offset, t.x_fills);
    expect_useful(h, m, t, false);
  };
  run_meeting(h, m, 0, 64, 4);
}
SBK_TEST("top_pf_collide_read", collide_read);

// a write of x, then a clean of x, whose write-back must carry the memory's line with the write's
// bytes, since a write merged into a prefetch entry installs the line dirty
static void collide_write(Harness& h, bool full) {
  Meeting m{full ? "full write" : "partial write", nullptr, txns_done, nullptr};
  m.start = [&m, full](Harness& h, Trial& t, uint64_t at) {
    const uint64_t strobe = full ? ~0ull : (h.env.rng() | 1ull);
    TxnPtr w = line_write(h, 1, 7, m.part, t.x, strobe);
    w->not_before = at;
    t.txns.push_back(w);
    h.issue(w);
  };
  m.check = [&m](Harness& h, Trial& t) {
    const TxnPtr& w = t.txns[0];
    if (w->bresp != kOkay) h.env.fail("%s at %+d: BRESP %d", m.name, t.offset, w->bresp);
    if (t.x_fills > 1) h.env.fail("%s at %+d: %d fills of line x", m.name, t.offset, t.x_fills);
    expect_useful(h, m, t, false);
    LineData want = h.mem->image.line(t.x);
    for (int n = 0; n < 4; n++)
      for (int l = 0; l < 16; l++)
        if ((w->wstrb[size_t(n)] >> l) & 1) want[size_t(16 * n + l)] = w->wdata[size_t(n)][size_t(l)];
    const size_t mark = h.mem->log.size();
    h.maint_command(kClean, kRange, 0, t.x << 6, (t.x << 6) + 63);
    h.quiesce();
    int writes = 0;
    for (size_t i = mark; i < h.mem->log.size(); i++) {
      const DownEvent& e = h.mem->log[i];
      if (e.kind != DownEvent::kWrite || e.line != t.x) continue;
      writes++;
      if (e.strobe != ~0ull || e.data != want)
        h.env.fail("%s at %+d: the clean of x wrote other data", m.name, t.offset);
    }
    if (writes != 1) h.env.fail("%s at %+d: the clean of the written line x sent %d writes", m.name, t.offset, writes);
  };
  run_meeting(h, m, 0, 64, 4);
}
SBK_TEST("top_pf_collide_write_partial", [](Harness& h) { collide_write(h, false); });
SBK_TEST("top_pf_collide_write_full", [](Harness& h) { collide_write(h, true); });

// an exclusive read of x at the offset and its exclusive write after it; the prefetch leaves the
// monitor alone, so both answer EXOKAY
static void collide_exclusive(Harness& h) {
  Meeting m{"exclusive pair", nullptr, nullptr, nullptr};
  m.start = [&m](Harness& h, Trial& t, uint64_t at) {
    TxnPtr r = h.make_read(1, 9, m.part, line_burst(t.x), true);
    r->not_before = at;
    r->on_done = [&h, &t, &m](AxiTxn&) {
      TxnPtr w = h.make_write(1, 9, m.part, line_burst(t.x), true);
      t.txns.push_back(w);
      h.issue(w);
    };
    t.txns.push_back(r);
    h.issue(r);
  };
  m.done = [](Harness&, Trial& t) { return t.txns.size() == 2 && all_done(t.txns); };
  m.check = [&m](Harness& h, Trial& t) {
    for (int n = 0; n < 4; n++)
      if (t.txns[0]->rresp[size_t(n)] != kExOkay)
        h.env.fail("exclusive read at %+d: RRESP %d", t.offset, t.txns[0]->rresp[size_t(n)]);
    if (t.txns[1]->bresp != kExOkay) h.env.fail("exclusive write at %+d: BRESP %d", t.offset, t.txns[1]->bresp);
    if (t.x_fills != 1) h.env.fail("exclusive pair at %+d: %d fills of line x", t.offset, t.x_fills);
    expect_useful(h, m, t, false);
  };
  run_meeting(h, m, 0, 64, 4);
}
SBK_TEST("top_pf_collide_exclusive", collide_exclusive);

// A preload of x at the offset. It never merges into the prefetch entry, so x is fetched once, and
// it locks the line. A line the prefetch installed stays flagged, so the read after the preload
// counts as useful.
static void collide_preload(Harness& h) {
  Meeting m{"preload", nullptr, nullptr, nullptr};
  m.counts = false;
  bool busy = false;
  m.start = [&m, &busy](Harness& h, Trial& t, uint64_t at) {
    while (h.env.cycle < at) h.tick();
    t.other_at = h.env.cycle;
    h.start_lock(kPreload, m.part, t.x << 6, (t.x << 6) + 63);
    busy = true;
  };
  m.done = [&busy](Harness& h, Trial&) {
    if (busy && h.wait_done(SBK_LOCK_STATUS_OFFSET, 50000, "preload")) busy = false;
    return !busy;
  };
  m.check = [&m](Harness& h, Trial& t) {
    h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, "preload of a prefetched line");
    if (t.x_fills != 1) h.env.fail("preload at %+d: %d fills of line x", t.offset, t.x_fills);
    const uint32_t before = h.reg_read(SBK_PF_USEFUL_OFFSET(m.part));
    TxnPtr r = h.make_read(1, 3, m.part, line_burst(t.x));
    h.issue(r);
    h.run_until([&] { return r->done; }, 10000, "read after the preload");
    h.quiesce();
    if (fills_of(h, t.log_mark, t.x) != 1) h.env.fail("preload at %+d: the read of the locked line x missed", t.offset);
    h.run(16);
    const uint32_t gained = h.reg_read(SBK_PF_USEFUL_OFFSET(m.part)) - before;
    if (gained > 1) h.env.fail("preload at %+d: one read gained %u useful prefetches", t.offset, gained);
    printf("preload at %+d: fill of x %s the preload command, read after it %s\n", t.offset,
           t.x_fill ? "seen with" : "not seen with", gained ? "useful" : "not useful");
    h.lock_command(kRelease, m.part);
  };
  run_meeting(h, m, 0, 48, 4);
}
SBK_TEST("top_pf_collide_preload", collide_preload);

// Maintenance that invalidates x by range, or every line of the partition, from the offset on. A
// range request waits for a prefetch entry of x that was open when the command started, so x is
// not cached after DONE. A partition operation visits ways and does not wait for miss entries, so
// x must be absent after DONE only when its fill ended well before the command started.
static void collide_maintenance(Harness& h, bool by_partition) {
  Meeting m{by_partition ? "invalidate by partition" : "invalidate by range", nullptr, nullptr, nullptr};
  m.counts = false;
  bool busy = false;
  uint64_t issued_at = 0, done_at = 0;
  m.start = [&](Harness& h, Trial& t, uint64_t at) {
    while (h.env.cycle < at) h.tick();
    issued_at = t.other_at = h.env.cycle;
    if (by_partition)
      h.start_maint(kInvalidate, kPartition, Harness::maint_target(m.part, 0, 0, 0));
    else
      h.start_maint(kInvalidate, kRange, 0, t.x << 6, (t.x << 6) + 63);
    busy = true;
  };
  m.done = [&](Harness& h, Trial&) {
    if (busy && h.wait_done(SBK_MAINT_STATUS_OFFSET, 100000, "maintenance")) {
      busy = false;
      done_at = h.env.cycle;
    }
    return !busy;
  };
  m.check = [&](Harness& h, Trial& t) {
    if (t.x_fills > 1) h.env.fail("%s at %+d: %d fills of line x", m.name, t.offset, t.x_fills);
    const bool open_at_start = t.x_fill && t.x_fill < issued_at;
    if (!by_partition && open_at_start && t.x_done > done_at)
      h.env.fail("%s at %+d: DONE read at cycle %" PRIu64 " before the last beat of x's fill at %" PRIu64, m.name,
                 t.offset, done_at, t.x_done);
    const bool cached = probe_line(h, m.probe_part, t.x);
    const bool installed_before = t.x_done && t.x_done + 64 < issued_at;
    if ((by_partition ? installed_before : open_at_start) && cached)
      h.env.fail("%s at %+d: x is cached after DONE", m.name, t.offset);
    printf("%s at %+d: fill of x %s the command, x %s after DONE\n", m.name, t.offset,
           !t.x_fill ? "absent at" : (installed_before ? "done before" : (open_at_start ? "open at" : "after")),
           cached ? "cached" : "absent");
  };
  if (by_partition)
    run_meeting(h, m, 0, 168, 24);
  else
    run_meeting(h, m, 0, 48, 4);
}
SBK_TEST("top_pf_collide_maint_range", [](Harness& h) { collide_maintenance(h, false); });
SBK_TEST("top_pf_collide_maint_partition", [](Harness& h) { collide_maintenance(h, true); });

// The partition's active mask is made empty by a commit at the offset. A prefetch whose fill data
// arrives after the commit has no way at its fill pass and installs nothing.
static void collide_mask_commit(Harness& h) {
  Meeting m{"mask commit", nullptr, nullptr, nullptr};
  uint64_t committed = 0;
  m.start = [&](Harness& h, Trial& t, uint64_t at) {
    while (h.env.cycle < at) h.tick();
    t.other_at = h.env.cycle;
    h.write_mask(m.part, 0);
    h.commit_masks();
    committed = h.env.cycle;
  };
  m.done = [](Harness&, Trial&) { return true; };
  m.check = [&](Harness& h, Trial& t) {
    const bool cached = probe_line(h, m.probe_part, t.x);
    if (t.x_fill && t.x_done > committed && cached)
      h.env.fail("mask commit at %+d: x installed after a commit that left its partition no way", t.offset);
    printf("mask commit at %+d: fill of x %s, x %s\n", t.offset,
           !t.x_fill ? "not sent" : (t.x_done > committed ? "ends after the commit" : "ends before it"),
           cached ? "cached" : "absent");
    h.write_mask(m.part, (1u << h.build.num_ways) - 1u);
    h.commit_masks();
  };
  run_meeting(h, m, 0, 96, 8);
}
SBK_TEST("top_pf_collide_mask_commit", collide_mask_commit);

// A partition whose active mask is empty, or whose mask holds only locked lines in the sets of the
// stream, issues no prefetch at level 4.
static void collide_no_way(Harness& h) {
  h.mem->knobs = MemKnobs{};
  const int part = int(env_rand(h.env, uint64_t(h.build.num_partitions)));
  pf_config(h, part, 4, 4, 4);
  set_masks(h, {{part, 0}});
  PrefetchCounts start = pf_clear(h);
  size_t mark = h.mem->log.size();
  std::vector<TxnPtr> reads = read_stream(h, 0, part, fresh_page(h, 0xB0) * 64, 1, 64, 1);
  int outside = 0;
  stream_fills(h, mark, reads, &outside);
  pf_check_counts(h, start, partition_bits(h), "empty mask");
  if (outside) h.env.fail("empty mask: %d fills of lines no port read", outside);

  // one way in the mask, locked in every set of the next stream's page by lines one cache size
  // away, which a build with fewer than 64 sets in all has not got
  const uint64_t span = uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
  if (span < 64) {
    printf("locked mask: %" PRIu64 " sets in all, so the lines of one page cannot be kept out by locks alone\n", span);
    set_masks(h, {{part, (1u << h.build.num_ways) - 1u}});
    return;
  }
  const uint64_t page = fresh_page(h, 0xB1);
  set_masks(h, {{part, 1u}});
  h.lock_command(kPreload, part, (page * 64 + span) << 6, ((page * 64 + span + 63) << 6) | 63);
  h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, "preload into the single way");
  start = pf_clear(h);
  mark = h.mem->log.size();
  reads = read_stream(h, 0, part, page * 64, 1, 64, 1);
  stream_fills(h, mark, reads, &outside);
  if (outside) h.env.fail("locked mask: %d fills of lines no port read", outside);
  pf_check_counts(h, start, partition_bits(h), "locked mask");
  h.lock_command(kRelease, part);
  set_masks(h, {{part, (1u << h.build.num_ways) - 1u}});
}
SBK_TEST("top_pf_collide_no_way", collide_no_way);

// Prefetched lines under a patrol scrub, one of them with a single-bit error that the scrubber
// corrects. The passes leave the prefetched flag alone, so a later read of each line is useful.
static void collide_scrub(Harness& h) {
  h.mem->knobs = MemKnobs{};
  const int part = int(env_rand(h.env, uint64_t(h.build.num_partitions)));
  pf_config(h, part, 4, 4, 4);
  const uint64_t page = fresh_page(h, 0xC0);
  const PrefetchCounts start = pf_clear(h);
  const size_t mark = h.mem->log.size();
  read_stream(h, 0, part, page * 64, 1, 4, 1);
  std::vector<uint64_t> prefetched;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    if (h.mem->log[i].kind == DownEvent::kRead && (h.mem->log[i].line & 63) >= 4)
      prefetched.push_back(h.mem->log[i].line);
  if (prefetched.empty()) {
    h.env.fail("scrub: the stream sent no prefetch");
    return;
  }
  // Every way of the set of the first prefetched line gets a single flipped data bit, since the way
  // that holds it is not known. The patrol corrects the valid ones and ignores the others.
  const uint64_t x = prefetched[0];
  const int bank = h.model->bank_of(x), set = h.model->set_of(x);
  for (int w = 0; w < h.build.num_ways; w++) h.flip_data_bit(bank, set, w, 2, 17);
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  h.run(uint64_t(h.build.sets_per_bank) * uint64_t(h.build.num_ways) + 2000);
  stop_scrubber(h);
  const uint32_t corrected = h.reg_read(SBK_ERR_CORR_CNT_OFFSET);
  const uint32_t before = h.reg_read(SBK_PF_USEFUL_OFFSET(part));
  std::vector<TxnPtr> reads;
  for (uint64_t line : prefetched) reads.push_back(h.make_read(1, int(reads.size() % 16), part, line_burst(line)));
  run_concurrent(h, reads);
  h.quiesce();
  h.run(16);
  const uint32_t gained = h.reg_read(SBK_PF_USEFUL_OFFSET(part)) - before;
  printf("scrub: %zu prefetched lines, %u corrections, %u useful reads after the patrol\n", prefetched.size(),
         corrected, gained);
  if (!corrected) h.env.fail("scrub: the patrol corrected nothing");
  if (gained != prefetched.size())
    h.env.fail("scrub: %u of %zu reads of prefetched lines were useful after the patrol", gained, prefetched.size());
  for (uint64_t line : prefetched)
    if (fills_of(h, mark, line) != 1)
      h.env.fail("scrub: prefetched line 0x%llx fetched again", (unsigned long long)line);
  pf_check_counts(h, start, partition_bits(h) & ~(1u << part), "scrub");
  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  h.reg_write(SBK_IRQ_STATUS_OFFSET, 0xFF);
}
SBK_TEST("top_pf_collide_scrub", collide_scrub);

}  // namespace sbk
