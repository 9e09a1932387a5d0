#include <algorithm>
#include <cinttypes>
#include <set>

#include "dut_io.h"
#include "sbk_llc_regs.h"
#include "test_util.h"
#include "tests_umon.h"
#include "traffic.h"

namespace sbk {

namespace {

constexpr uint32_t kEpochLength = 0x10000;

uint32_t way_bits(const Harness& h) { return (1u << h.build.num_ways) - 1u; }
int popcount(uint32_t v) { return __builtin_popcount(v); }

void write_part_cfg(Harness& h, int partition, int min_ways, bool automatic) {
  const uint32_t value = uint32_t(h.build.mshrs_per_bank) | (uint32_t(min_ways) << SBK_PART_CFG_MIN_WAYS_SHIFT) |
                         (automatic ? SBK_PART_CFG_AUTO_MASK : 0u);
  h.reg_write(SBK_PART_CFG_OFFSET(partition), value);
  h.model->write_part_cfg(partition, value);
}

void set_auto(Harness& h, bool on) {
  h.reg_write(SBK_CTRL_OFFSET, on ? SBK_CTRL_AUTO_ALLOC_EN_MASK : 0u);
  h.model->set_auto_alloc(on);
}

void set_pool(Harness& h, uint32_t pool, uint32_t pin) {
  h.reg_write(SBK_ALLOC_POOL_OFFSET, pool);
  h.reg_write(SBK_ALLOC_PIN_OFFSET, pin);
  h.model->set_pool(pool);
  h.model->set_pin(pin);
}

// runs until irq_epoch rises (IRQ_ENABLE.EPOCH set), then clears IRQ_STATUS.EPOCH
uint64_t wait_epoch_pin(Harness& h, uint64_t limit) {
  const uint64_t start = h.env.cycle;
  while (!h.dut()->irq_epoch) {
    if (h.hung() || h.env.cycle - start > limit) {
      h.env.fail("irq_epoch did not rise within %" PRIu64 " cycles", limit);
      return 0;
    }
    h.tick();
  }
  const uint64_t at = h.env.cycle;
  h.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
  return at;
}

int check_masks(Harness& h, const char* what) {
  int wrong = 0;
  for (int p = 0; p < 16; p++) {
    const uint32_t active = h.reg_read(SBK_MASK_ACTIVE_OFFSET(p));
    const uint32_t want = p < h.build.num_partitions ? h.model->active_mask(p) : 0u;
    if (active != want) {
      h.env.fail("%s: MASK_ACTIVE[%d] = 0x%04x, model 0x%04x", what, p, active, want);
      wrong++;
    }
    const uint32_t shadow = h.reg_read(SBK_MASK_SHADOW_OFFSET(p));
    const uint32_t want_shadow = p < h.build.num_partitions ? h.model->shadow_mask(p) : 0u;
    if (shadow != want_shadow) {
      h.env.fail("%s: MASK_SHADOW[%d] = 0x%04x, model 0x%04x", what, p, shadow, want_shadow);
      wrong++;
    }
  }
  return wrong;
}

void check_status(Harness& h, const char* what) {
  const uint32_t status = h.reg_read(SBK_STATUS_OFFSET);
  if (status & SBK_STATUS_ALLOC_BUSY_MASK) h.env.fail("%s: STATUS.ALLOC_BUSY still 1", what);
  const bool err = status & SBK_STATUS_ALLOC_ERR_MASK;
  if (err != h.model->alloc_err()) h.env.fail("%s: STATUS.ALLOC_ERR %d, model %d", what, err, h.model->alloc_err());
}

// cyclic reuse over depth tags in every sampled set of every bank, rounds times: after the first
// round every access hits the directory at rank depth-1 (C of index depth), the first round misses;
// one port carries each set's steps of a partition, so they keep their order
void reuse_steps(Harness& h, std::vector<MonitorStep>& out, int partition, int depth, int rounds, uint64_t tag_base,
                 int port_offset) {
  const std::vector<int> sets = sampled_sets(h);
  for (int r = 0; r < rounds; r++)
    for (int t = 0; t < depth; t++)
      for (int b = 0; b < h.build.num_banks; b++)
        for (int set : sets) {
          MonitorStep s;
          s.port = int((set + b + port_offset) % kNumPorts);
          s.partition = partition;
          s.line = h.line_in(b, set, tag_base + uint64_t(t));
          s.kind = (t + r) % 3 == 0 ? MonitorStep::kFullWrite : MonitorStep::kRead;
          out.push_back(s);
        }
}

std::string mask_text(const Harness& h, const std::vector<int>& parts) {
  std::string s;
  char buf[32];
  for (int p : parts) {
    snprintf(buf, sizeof buf, " %d:0x%04x", p, h.model->active_mask(p));
    s += buf;
  }
  return s;
}

}  // namespace

// new masks predicted exactly over six epochs of automatic allocation, with a pinned way, a
// repeated slot, a monitored partition without AUTO, minima above the pool, a recovery and ties
static void test_alloc_epochs(Harness& h) {
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  const int ways = h.build.num_ways;
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
  h.reg_write(SBK_EPOCH_LEN_OFFSET, kEpochLength);
  for (int s = 0; s < 4; s++) bind_slot(h, s, true, s + 1);
  bind_slot(h, 4, true, 2);
  bind_slot(h, 5, true, 6);
  write_part_cfg(h, 1, 1, true);
  write_part_cfg(h, 2, 0, true);
  write_part_cfg(h, 3, 0, true);
  write_part_cfg(h, 4, 2, true);
  write_part_cfg(h, 6, 0, false);
  set_pool(h, way_bits(h), 1u << (ways - 1));
  set_auto(h, true);
  const std::vector<int> parts{1, 2, 3, 4, 6};
  const uint32_t start_masks = h.model->active_mask(1);
  const int last_pool = std::min(7, ways);
  const int last_left = last_pool >= 6 ? last_pool - 6 : last_pool - 3;
  const int last_first = 3 + (last_left >= 1 ? 1 : 0);
  const int last_second = (last_pool >= 6 ? 3 : 0) + (last_left >= 2 ? 1 : 0);

  // reuse depths per epoch and partition 1 to 4; the last epoch starts from cleared counters with
  // no minimum and no pin, so its equal curves tie, and the pool of min(7, NUM_WAYS) ways goes out
  // 3 ways at a time to the lowest slot with none, until fewer than 3 are left, which are handed
  // out from slot 0: 4 and 3 ways from 7, 4 and 0 from 4
  const int depth[6][4] = {{2, 5, 9, 14}, {12, 3, 3, 6}, {1, 16, 7, 4}, {4, 4, 4, 4}, {6, 2, 11, 1}, {3, 3, 3, 3}};
  bool changed = false;
  for (int e = 0; e < 6 && !h.hung(); e++) {
    if (e == 3) write_part_cfg(h, 2, ways, true);
    if (e == 4) write_part_cfg(h, 2, 0, true);
    if (e == 5) {
      set_pool(h, 0x007F, 0);
      write_part_cfg(h, 1, 0, true);
      write_part_cfg(h, 4, 0, true);
      for (int s = 0; s < 4; s++) bind_slot(h, s, true, s + 1);
      h.run(50);
    }
    std::vector<MonitorStep> steps;
    for (int q = 0; q < 4; q++) reuse_steps(h, steps, q + 1, depth[e][q], 3, 0x1000 * uint64_t(e + 1) + 0x40 * uint64_t(q), q);
    // the monitored partition without AUTO, and traffic outside the sampled sets
    for (int t = 0; t < 40; t++) {
      MonitorStep s;
      s.port = t % kNumPorts;
      s.partition = t % 2 ? 6 : 7;
      s.line = h.line_in(0, 3 + t % 5, 0x77 + uint64_t(t % 9));
      steps.push_back(s);
    }
    OrderedStats st;
    run_ordered(h, steps, 200000, &st);
    h.quiesce(300);
    const uint64_t end_due = h.init_done_cycle() + uint64_t(e + 1) * kEpochLength;
    if (h.env.cycle + 200 > end_due) {
      h.env.fail("epoch %d: traffic ran to cycle %" PRIu64 ", past the epoch end at about %" PRIu64, e, h.env.cycle,
                 end_due);
      return;
    }
    // STATUS.ALLOC_BUSY is 1 from the epoch end until the engine commits
    if (e != 3) {
      h.run(end_due + 4 - h.env.cycle);
      if (!(h.reg_read(SBK_STATUS_OFFSET) & SBK_STATUS_ALLOC_BUSY_MASK) && !h.dut()->irq_epoch)
        h.env.fail("epoch %d: STATUS.ALLOC_BUSY read 0 just after the epoch end", e);
    }
    const uint64_t seen = wait_epoch_pin(h, 2 * kEpochLength);
    if (!seen) return;
    h.model->epoch_end();
    // the engine takes about 300 cycles after the epoch end
    if (seen < end_due - 8 || seen > end_due + 2000)
      h.env.fail("epoch %d: EPOCH interrupt at cycle %" PRIu64 ", epoch end due at %" PRIu64, e, seen, end_due);
    char what[64];
    snprintf(what, sizeof what, "epoch %d", e);
    check_status(h, what);
    check_masks(h, what);
    check_monitor_counters(h, what);
    printf("epoch %d: %" PRIu64 " requests in %" PRIu64 " cycles, interrupt %" PRIu64
           " cycles after the epoch end, ALLOC_ERR %d, masks%s\n",
           e, st.issued, st.cycles, seen - end_due, h.model->alloc_err(), mask_text(h, parts).c_str());
    changed = changed || h.model->active_mask(1) != start_masks;
    if (e == 3 && !h.model->alloc_err()) h.env.fail("epoch 3: the model did not raise ALLOC_ERR");
    if (e == 5 && (popcount(h.model->active_mask(1) & 0x7F) != last_first ||
                   popcount(h.model->active_mask(2) & 0x7F) != last_second))
      h.env.fail("epoch 5: the model did not give %d and %d pool ways to slots 0 and 1", last_first, last_second);
  }
  if (!changed) h.env.fail("no epoch changed a mask, so the test shows nothing");
  h.quiesce();
}
SBK_TEST("top_alloc_epochs", test_alloc_epochs);

namespace {

// ways 0-3 hold dirty lines of partition 1, ways 4-7 older dirty lines of partition 2
void fill_set(Harness& h, int bank, int set, uint64_t tag_a, uint64_t tag_b) {
  for (int i = 0; i < 4; i++) h.exact_line_write(0, 1, 2, h.line_in(bank, set, tag_b + uint64_t(i)), ~0ull);
  for (int i = 0; i < 4; i++) h.exact_line_write(0, 1, 1, h.line_in(bank, set, tag_a + uint64_t(i)), ~0ull);
}

// the read whose fill is in flight across the mask change, checked against the model
void finish_read(Harness& h, const TxnPtr& t, size_t mark, const char* what) {
  h.run_until([&] { return t->done; }, 100000, what);
  h.quiesce();
  const ReadResult want = h.model->read(t->port, t->id, t->user, t->burst, false);
  for (size_t n = 0; n < want.beat_data.size(); n++) {
    if (t->rresp[n] != want.beat_resp[n]) h.env.fail("%s: beat %zu RRESP %d, model %d", what, n, t->rresp[n], want.beat_resp[n]);
    if (t->rdata[n] != want.beat_data[n]) h.env.fail("%s: beat %zu data differs from the model", what, n);
  }
  h.compare_downstream(mark, what);
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) h.env.fail("model invariant: %s", inv.c_str());
}

}  // namespace

// a mask commit while a fill is in flight into a set whose ways change owner, first by software,
// then by the engine at an epoch end; the victim, seen as the write-back it makes, follows the
// mask at the fill pass
static void test_alloc_commit_fill(Harness& h) {
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
  h.reg_write(SBK_EPOCH_LEN_OFFSET, kEpochLength);
  const int bank = h.build.num_banks > 1 ? 1 : 0;
  h.write_mask(1, 0x000F);
  h.write_mask(2, 0x00F0);
  h.commit_masks();

  // software commit
  fill_set(h, bank, 5, 0x10, 0x20);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 400;
  h.quiesce();
  h.model->take_down_ops();
  size_t mark = h.mem->log.size();
  const uint64_t x = h.line_in(bank, 5, 0x99);
  TxnPtr t = h.make_read(0, 3, 1, line_burst(x));
  h.issue(t);
  h.run_until([&] { return fills_of(h, mark, x) > 0; }, 10000, "software commit: fill sent");
  h.write_mask(1, 0x00F0);
  h.write_mask(2, 0x000F);
  h.commit_masks();
  if (t->done) h.env.fail("software commit: the read finished before the commit, so the case was not built");
  finish_read(h, t, mark, "software commit with a fill in flight");
  Outcome o;
  h.exact_line_read(1, 2, 1, h.line_in(bank, 5, 0x10), &o);
  if (o != Outcome::kHit) h.env.fail("software commit: model says line 0x10 was evicted");
  printf("software commit: the fill of partition 1 evicted a line of partition 2 from way %d\n", h.model->find_way(x));

  // engine commit: partition 1 gains ways 6 and 7 of partition 2 at the epoch end
  h.write_mask(1, 0x000F);
  h.write_mask(2, 0x00F0);
  h.commit_masks();
  fill_set(h, bank, 9, 0x30, 0x40);
  bind_slot(h, 0, true, 1);
  bind_slot(h, 1, true, 2);
  write_part_cfg(h, 1, 0, true);
  write_part_cfg(h, 2, 0, true);
  set_pool(h, 0x00FF, 0);
  std::vector<MonitorStep> steps;
  reuse_steps(h, steps, 1, 6, 3, 0x500, 0);
  reuse_steps(h, steps, 2, 2, 3, 0x600, 1);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
  run_ordered(h, steps, 40000, nullptr);
  set_auto(h, true);
  h.quiesce(100);
  const AllocResult plan = allocate_ways(h.model->alloc_snapshot(h.model->monitors().counters()), h.build.num_ways,
                                         h.build.num_partitions);
  const uint32_t new_mask = plan.commit ? plan.masks[1] : h.model->active_mask(1);
  printf("engine commit: planned masks 1:0x%04x 2:0x%04x\n", new_mask, plan.commit ? plan.masks[2] : 0u);
  if (!(new_mask & 0x00F0)) h.env.fail("engine commit: the plan gives partition 1 none of partition 2's ways");

  const uint64_t end_due = h.init_done_cycle() + kEpochLength;
  if (h.env.cycle + 400 > end_due) {
    h.env.fail("engine commit: setup ran to cycle %" PRIu64 ", past the first epoch end", h.env.cycle);
    return;
  }
  h.run(end_due - 300 - h.env.cycle);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 2000;
  h.model->take_down_ops();
  mark = h.mem->log.size();
  const uint64_t y = h.line_in(bank, 9, 0x99);
  t = h.make_read(2, 4, 1, line_burst(y));
  h.issue(t);
  const uint64_t seen = wait_epoch_pin(h, 4000);
  h.model->epoch_end();
  uint64_t fill_at = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    if (h.mem->log[i].kind == DownEvent::kRead && h.mem->log[i].line == y) fill_at = h.mem->log[i].cycle;
  if (!fill_at || fill_at >= end_due) h.env.fail("engine commit: the fill was not sent before the epoch end");
  if (t->done) h.env.fail("engine commit: the read finished before the engine committed");
  finish_read(h, t, mark, "engine commit with a fill in flight");
  check_masks(h, "engine commit");
  if (seen && fill_at)
    printf("engine commit: interrupt %" PRIu64 " cycles after the epoch end, fill sent %" PRIu64
           " cycles before it, line installed in way %d\n",
           seen - end_due, end_due - fill_at, h.model->find_way(y));
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
  h.quiesce();
}
SBK_TEST("top_alloc_commit_fill", test_alloc_commit_fill);

namespace {

struct StallRun {
  std::vector<uint64_t> trace;
  uint64_t init_done = 0;
  uint64_t preload_end = 0;
  std::array<uint32_t, 5> masks{};
  uint64_t epoch_at = 0;  // cycle of the interrupt, counted from the window start
  uint64_t beats = 0;
};

// five ports of seeded 64-byte hit reads over a resident working set; the window holds the
// first epoch end of a 65,536-cycle epoch
StallRun stall_run(Harness& h, bool realloc) {
  StallRun out;
  // both runs start from the same knobs, or the loading of the working set differs
  for (auto& p : h.ports) p->knobs = MasterKnobs{};
  h.reset(8);
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
  h.reg_write(SBK_EPOCH_LEN_OFFSET, kEpochLength);
  for (int s = 0; s < 4; s++) bind_slot(h, s, true, s + 1);
  for (int p = 1; p <= 4; p++) write_part_cfg(h, p, 1, true);
  set_auto(h, realloc);

  std::vector<uint64_t> lines;
  for (int set = 0; set < 64; set++)
    for (int bank = 0; bank < h.build.num_banks; bank++)
      for (int t = 0; t < 4; t++) lines.push_back(h.line_in(bank, set * 4, 0x200 + uint64_t(t)));
  for (uint64_t line : lines) h.issue(h.make_read(int(line % kNumPorts), int(line % 16), 1 + int(line % 4), line_burst(line)));
  h.drain();
  h.quiesce();

  out.init_done = h.init_done_cycle() - h.reset_release_cycle();
  out.preload_end = h.env.cycle - h.init_done_cycle();
  const uint64_t window_start = h.init_done_cycle() + kEpochLength - 3000;
  const uint64_t window = 8000;
  if (h.env.cycle >= window_start) {
    h.env.fail("stall: the working set took until cycle %" PRIu64 ", after the window start", h.env.cycle);
    return out;
  }
  h.run(window_start - h.env.cycle);
  for (auto& p : h.ports) {
    p->knobs.max_reads = 16;
    p->knobs.r_ready = 1.0;
  }
  std::mt19937_64 rng(1234);
  uint64_t beats0 = 0;
  for (auto& p : h.ports) beats0 += p->r_beats();
  const uint64_t ar0 = h.mem->ar_count;
  bool irq_was = h.dut()->irq_epoch;
  for (uint64_t c = 0; c < window && !h.hung(); c++) {
    for (int p = 0; p < kNumPorts; p++) {
      AxiMaster& m = *h.ports[size_t(p)];
      if (m.queued() < 2) {
        const uint64_t line = lines[rng() % lines.size()];
        m.push(h.make_read(p, int(rng() % 16), 1 + p % 4, line_burst(line)));
      }
    }
    h.tick();
    Vsbk_llc* d = h.dut();
    uint64_t word = 0;
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t ar = get_bits(d->s_arvalid, p, 1) & get_bits(d->s_arready, p, 1);
      const uint64_t r = get_bits(d->s_rvalid, p, 1) & get_bits(d->s_rready, p, 1);
      const uint64_t last = get_bits(d->s_rlast, p, 1) & r;
      const uint64_t id = r ? get_bits(d->s_rid, p * 4, 4) : 0;
      word |= (ar | r << 1 | last << 2 | id << 3) << (7 * p);
    }
    out.trace.push_back(word);
    if (d->irq_epoch && !irq_was) out.epoch_at = c;
    irq_was = d->irq_epoch;
  }
  for (auto& p : h.ports) out.beats += p->r_beats();
  out.beats -= beats0;
  h.drain();
  h.quiesce();
  if (h.mem->ar_count != ar0) h.env.fail("stall: %" PRIu64 " downstream reads in a hit-only window", h.mem->ar_count - ar0);
  for (int p = 0; p < 5; p++) out.masks[size_t(p)] = h.reg_read(SBK_MASK_ACTIVE_OFFSET(p));
  return out;
}

}  // namespace

// the same seeded hit traffic run twice from reset, with and without an automatic reallocation in
// the window; every cycle whose port handshakes differ counts as a stall cycle
static void test_realloc_stall(Harness& h) {
  const StallRun quiet = stall_run(h, false);
  const StallRun moved = stall_run(h, true);
  if (h.failed()) return;
  const uint32_t all = way_bits(h);
  bool changed = false;
  for (int p = 1; p <= 4; p++) {
    if (quiet.masks[size_t(p)] != all) h.env.fail("stall: MASK_ACTIVE[%d] changed with the engine off", p);
    changed = changed || moved.masks[size_t(p)] != all;
  }
  if (!changed) h.env.fail("stall: the engine changed no mask, so the window held no reallocation");
  if (!moved.epoch_at || !quiet.epoch_at) h.env.fail("stall: an epoch end fell outside the window");
  uint64_t differ = 0, first = 0;
  const size_t n = std::min(quiet.trace.size(), moved.trace.size());
  for (size_t c = 0; c < n; c++) {
    if (quiet.trace[c] != moved.trace[c]) {
      if (!differ) first = c;
      differ++;
    }
  }
  differ += std::max(quiet.trace.size(), moved.trace.size()) - n;
  printf("stall: window of %zu cycles, epoch interrupt at +%" PRIu64 " (engine) and +%" PRIu64
         " (no engine), %" PRIu64 " R beats with the engine, masks 1 to 4 after it: 0x%04x 0x%04x 0x%04x 0x%04x\n",
         n, moved.epoch_at, quiet.epoch_at, moved.beats, moved.masks[1], moved.masks[2], moved.masks[3], moved.masks[4]);
  printf("stall: INIT_DONE read %" PRIu64 " and %" PRIu64 " cycles after reset, working set loaded %" PRIu64 " and %" PRIu64
         " cycles after INIT_DONE\n",
         quiet.init_done, moved.init_done, quiet.preload_end, moved.preload_end);
  if (differ) {
    printf("stall: first differing cycle +%" PRIu64 "; per port AR, R, RLAST and RID, without and with the engine:\n", first);
    for (size_t c = first; c < std::min(n, size_t(first) + 4); c++) {
      printf("  +%zu", c);
      for (const StallRun* r : {&quiet, &moved}) {
        printf("  |");
        for (int p = 0; p < kNumPorts; p++) {
          const uint64_t w = r->trace[c] >> (7 * p);
          printf(" %d%d%d/%2d", int(w & 1), int((w >> 1) & 1), int((w >> 2) & 1), int((w >> 3) & 15));
        }
      }
      printf("\n");
    }
  }
  h.print_result("reallocation stall cycles", double(differ), "cycles", "0", differ == 0);
  if (differ) h.env.fail("reallocation: %" PRIu64 " cycles differ in the port handshakes", differ);
}
SBK_TEST("top_perf_realloc_stall", test_realloc_stall);

// the isolation target with the monitors bound to every partition in use, epochs running and the
// engine off
static void test_isolation_umon(Harness& h) {
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  const int ways = h.build.num_ways;
  const int own = 4;
  const int others = (ways - own) / 4;
  h.reg_write(SBK_EPOCH_LEN_OFFSET, kEpochLength);
  for (int s = 0; s < 5; s++) bind_slot(h, s, true, s);
  for (int p = 0; p < 5; p++) write_part_cfg(h, p, 0, true);
  set_auto(h, false);
  h.write_mask(0, (1u << own) - 1u);
  for (int p = 1; p < 5; p++) h.write_mask(p, ((1u << others) - 1u) << (own + (p - 1) * others));
  h.commit_masks();
  std::vector<int> sets;
  for (int s = 0; s < 32; s++) sets.push_back(s);
  std::vector<uint64_t> working = lines_in_sets(h, sets, 0x500, own);
  std::vector<uint64_t> stream = lines_in_sets(h, sets, 0x600, 40);
  for (int pass = 0; pass < 2; pass++)
    for (uint64_t line : working) h.issue(h.make_read(0, int(line % 16), 0, line_burst(line)));
  h.drain();
  h.quiesce();
  const size_t mark = h.mem->log.size();
  const uint64_t start = h.env.cycle;
  TrafficMix mine;
  mine.lines = working;
  mine.write_share = 0.3;
  mine.partitions = {0};
  mine.within_line = true;
  std::vector<TrafficMix> mixes{mine};
  for (int p = 1; p < 5; p++) {
    TrafficMix m;
    m.lines = stream;
    m.write_share = 0.5;
    m.partitions = {p};
    mixes.push_back(m);
  }
  for (TrafficMix& m : mixes) {
    m.long_incr = 0;
    m.incr = 1.0;
    m.narrow = 0.2;
    m.short_len = 4;
  }
  // rounds of traffic until at least two epoch ends have halved the counters under it
  int rounds = 0;
  while (h.env.cycle - start < 2 * kEpochLength + 10000 && !h.hung()) {
    TrafficRunner run(h, mixes);
    run.start(2000);
    run.run(4000000);
    rounds++;
  }
  h.quiesce();
  uint64_t extra = 0, other_fills = 0;
  std::set<uint64_t> mine_set(working.begin(), working.end());
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    if (h.mem->log[i].kind != DownEvent::kRead) continue;
    if (mine_set.count(h.mem->log[i].line))
      extra++;
    else
      other_fills++;
  }
  const uint64_t cycles = h.env.cycle - start;
  uint32_t slot0 = 0;
  for (int k = 0; k < 17; k++) slot0 += h.reg_read(SBK_UMON_CNT_OFFSET(0, k));
  for (int p = 0; p < 5; p++)
    if (h.reg_read(SBK_MASK_ACTIVE_OFFSET(p)) != h.model->active_mask(p)) h.env.fail("isolation: MASK_ACTIVE[%d] changed", p);
  printf("isolation with monitors: %d rounds in %" PRIu64 " cycles (%" PRIu64 " epochs of 65,536), %" PRIu64
         " fills for the other partitions, slot 0 counters sum to %u\n",
         rounds, cycles, cycles / kEpochLength, other_fills, slot0);
  expect(h, other_fills > 1000, "isolation: the other partitions did not stream");
  expect(h, slot0 > 0, "isolation: the monitor of partition 0 counted nothing");
  h.print_result("isolation extra misses with monitors running", double(extra), "misses", "0", extra == 0);
  if (extra) h.env.fail("isolation with monitors: %" PRIu64 " extra misses in the isolated partition", extra);
  for (int p = 0; p < 5; p++) h.write_mask(p, 0xFFFF);
  h.commit_masks();
}
SBK_TEST("top_isolation_umon", test_isolation_umon);

}  // namespace sbk
