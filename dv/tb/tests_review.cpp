#include <cinttypes>
#include <set>

#include "prefetch_util.h"
#include "sbk_llc_regs.h"
#include "traffic.h"

namespace sbk {

// DR-1: two reads to one missing line on consecutive cycles, from two ports
// and from one port with two IDs; exactly one fill, one copy afterwards
static void test_dr1(Harness& h) {
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 40;
  for (int variant = 0; variant < 2 && !h.hung(); variant++) {
    for (int gap = 0; gap <= 6 && !h.hung(); gap++) {
      const int bank = gap % h.build.num_banks;
      const uint64_t line = h.line_in(bank, 20 + gap + 8 * variant, 0x77);
      h.quiesce();
      const size_t mark = h.mem->log.size();
      const uint64_t t0 = h.env.cycle + 4;
      TxnPtr a, b;
      if (variant == 0) {
        a = h.make_read(0, 1, 0, line_burst(line));
        b = h.make_read(1, 2, 1, line_burst(line));
      } else {
        a = h.make_read(2, 3, 2, line_burst(line));
        b = h.make_read(2, 4, 2, burst_at((line << 6) + 16, 1, 4, kIncr));
      }
      a->not_before = t0;
      b->not_before = t0 + uint64_t(gap);
      run_concurrent(h, {a, b});
      const int fills = fills_of(h, mark, line);
      h.env.note("DR-1 variant %d gap %d: AR handshakes at +%" PRIu64 " and +%" PRIu64 ", %d fills", variant, gap,
                 a->t_addr - t0, b->t_addr - t0, fills);
      if (fills != 1)
        h.env.fail("DR-1 %s, reads %" PRIu64 " cycles apart: %d fills of line 0x%llx, expected 1",
                   variant ? "one port two IDs" : "two ports", b->t_addr - a->t_addr, fills, (unsigned long long)line);
      replay(h, {a, b});
      h.quiesce();
      h.compare_downstream(mark, "DR-1 reads");
      // a write then reads from every port must all see one copy
      h.exact_line_write(3, 5, 0, line, 0x0F0F'0000'FFFF'0001ull);
      for (int p = 0; p < kNumPorts; p++) h.exact_line_read(p, 6, p, line);
    }
  }
  // push one of the lines out: exactly one write-back
  const uint64_t line = h.line_in(0, 20, 0x77);
  for (int t = 0; t < h.build.num_ways && !h.hung(); t++) h.exact_line_read(0, 1, 0, h.line_in(0, 20, 0x100 + uint64_t(t)));
  expect(h, h.model->find_way(line) < 0, "DR-1: the line was not evicted in the model");
}
SBK_TEST("top_dr1_two_reads_same_line", test_dr1);

// DR-2: a read of the victim line just behind the pass that evicts it, with a
// memory in which a read can overtake an earlier write
static void test_dr2(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 50;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 120;
  h.write_mask(5, 0x0001);
  h.commit_masks();
  const int bank = h.build.num_banks > 2 ? 2 : 0;
  for (int delta = -8; delta <= 16 && !h.hung(); delta++) {
    const int set = 100 + delta + 8;
    const uint64_t a = h.line_in(bank, set, 1), b = h.line_in(bank, set, 2);
    h.exact_line_write(0, 1, 5, a, ~0ull);
    h.quiesce();
    TxnPtr evict = h.make_read(0, 2, 5, line_burst(b));
    evict->not_before = h.env.cycle + 2;
    TxnPtr again = h.make_read(1, 3, delta % 2 ? 5 : 0, line_burst(a));
    again->not_before = evict->not_before + uint64_t(50 + delta);
    run_concurrent(h, {evict, again});
    h.quiesce();
  }
  printf("dr2: %" PRIu64 " downstream reads were sent while a write to their line was outstanding\n", h.mem->overtakes);
  h.write_mask(5, 0xFFFF);
  h.commit_masks();
}
SBK_TEST("top_dr2_read_behind_eviction", test_dr2);

// DR-4: more than eight stores and more than eight reads to one missing line
static void test_dr4(Harness& h) {
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  h.watchdog = 20000;
  struct Mix {
    int stores, reads;
    bool full;
  };
  const Mix mixes[] = {{12, 10, false}, {12, 0, false}, {0, 12, false}, {10, 10, true}, {20, 20, false}};
  int round = 0;
  for (const Mix& m : mixes) {
    if (h.hung()) break;
    const uint64_t line = h.line_in(round % h.build.num_banks, 40 + round, 9);
    round++;
    h.quiesce();
    const size_t mark = h.mem->log.size();
    std::vector<TxnPtr> txns;
    const uint64_t t0 = h.env.cycle + 3;
    for (int i = 0; i < m.stores + m.reads; i++) {
      const bool store = (i % 2 == 0 && i / 2 < m.stores) || i / 2 >= m.reads;
      const int port = i % kNumPorts;
      const int id = (i / kNumPorts) % 16;
      TxnPtr t;
      if (store) {
        const AxiBurst b = m.full ? line_burst(line) : burst_at((line << 6) + uint64_t(5 * i % 64), 0, 0, kIncr);
        t = h.make_write(port, id, port, b);
      } else {
        t = h.make_read(port, id, port, burst_at((line << 6) + uint64_t(16 * (i % 4)), 0, 4, kIncr));
      }
      t->not_before = t0 + uint64_t(i / kNumPorts);
      txns.push_back(t);
    }
    run_concurrent(h, txns);
    const int fills = fills_of(h, mark, line);
    if (fills > 1) h.env.fail("DR-4 round %d: %d fills of one line", round, fills);
    if (m.full) {
      // full-line stores overlap, so the last one is free; the scoreboard checks the read
      TxnPtr last = h.make_read(0, 1, 0, line_burst(line));
      run_concurrent(h, {last});
      continue;
    }
    if (fills != 1) h.env.fail("DR-4 round %d: %d fills, expected 1", round, fills);
    replay(h, txns);
    h.quiesce();
    h.compare_downstream(mark, "DR-4 burst of requests");
    h.exact_line_read(0, 1, 0, line);
  }
}
SBK_TEST("top_dr4_target_overflow", test_dr4);

static void configure_busy_traffic(Harness& h, std::vector<TrafficMix>& mixes, const std::vector<uint64_t>& pool,
                                   bool exclusives) {
  for (int p = 0; p < kNumPorts; p++) {
    AxiMaster& m = *h.ports[size_t(p)];
    busy_port_knobs(m);
    TrafficMix mix;
    mix.lines = pool;
    mix.partitions = {p, p < 4 ? 8 : 9};
    if (exclusives) {
      mix.exclusive_pair = 0.03;
      mix.exclusive_shared = 0.01;
      for (int i = 0; i < 15; i++) mix.exclusive_lines.push_back(h.line_in(i % h.build.num_banks, 200 + i, 0x300));
    }
    mixes.push_back(mix);
  }
  busy_memory_knobs(h.mem->knobs, 120);
  h.mem->knobs.error_one_beat = true;
  h.mem->knobs.exokay = true;
}

// random traffic on all five ports with backpressure everywhere
static void test_random(Harness& h) {
  h.write_mask(8, 0x0003);
  h.write_mask(9, 0x0000);
  h.commit_masks();
  std::vector<int> sets;
  for (int s = 0; s < 8; s++) sets.push_back(s * 5);
  std::vector<uint64_t> pool = lines_in_sets(h, sets, 0x20, h.build.num_ways + 8);
  for (int i = 0; i < 4; i++) h.errors.set_read_error(pool[size_t(i * 37) % pool.size()], i % 2 ? kDecErr : kSlvErr);
  std::vector<TrafficMix> mixes;
  configure_busy_traffic(h, mixes, pool, true);
  TrafficRunner run(h, mixes);
  run.start(1500);
  run.run(3000000);
  h.quiesce();
  printf("random: %" PRIu64 " transactions, %" PRIu64 " exclusive pairs succeeded, %" PRIu64
         " downstream reads behind a write to their line\n",
         run.issued, run.exclusive_ok, h.mem->overtakes);
  expect(h, run.exclusive_ok > 0, "random: no exclusive pair completed");
  h.errors.clear();
}
SBK_TEST("top_random", test_random);

// DR-5: MSHR quota 1 with 4 MSHRs per bank, random traffic under the watchdog
static void test_dr5(Harness& h) {
  if (h.build.mshrs_per_bank != 4) {
    h.env.fail("top_dr5_quota_one_random needs the build with 4 MSHRs per bank, this one has %d", h.build.mshrs_per_bank);
    return;
  }
  for (int p = 0; p < 16; p++) h.reg_write(SBK_PART_CFG_OFFSET(p), 1);
  for (int p = 0; p < 16; p++)
    if ((h.reg_read(SBK_PART_CFG_OFFSET(p)) & 0x1F) != 1) h.env.fail("PART_CFG[%d] quota does not read 1", p);
  h.write_mask(8, 0x0003);
  h.write_mask(9, 0x0000);
  h.commit_masks();
  std::vector<uint64_t> pool = lines_in_sets(h, {3, 4}, 0x80, 64);
  std::vector<TrafficMix> mixes;
  configure_busy_traffic(h, mixes, pool, false);
  for (TrafficMix& m : mixes) {
    m.write_share = 0.4;
    m.short_len = 4;
  }
  h.mem->knobs.read_latency_min = 20;
  h.mem->knobs.read_latency_max = 200;
  h.watchdog = 20000;
  TrafficRunner run(h, mixes);
  run.start(1200);
  run.run(4000000);
  // quota 1 for one partition shared by four ports, the others at the default
  for (int p = 0; p < 16; p++) h.reg_write(SBK_PART_CFG_OFFSET(p), p == 0 ? 1u : 4u);
  for (TrafficMix& m : mixes) m.partitions = {0};
  mixes[4].partitions = {4};
  TrafficRunner second(h, mixes);
  second.start(800);
  second.run(4000000);
  h.quiesce();
  printf("dr5: %" PRIu64 " transactions, %" PRIu64 " downstream reads\n", run.issued + second.issued, h.mem->ar_count);
}
SBK_TEST("top_dr5_quota_one_random", test_dr5);

// mask commit under traffic, and while a fill is in flight to a way that changes owner
static void test_mask_commit(Harness& h) {
  const int bank = h.build.num_banks - 1;
  const int set = 60;
  const int ways = h.build.num_ways;
  for (int t = 1; t <= ways; t++) h.exact_line_read(0, 1, 0, h.line_in(bank, set, uint64_t(t)));
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  h.quiesce();
  size_t mark = h.mem->log.size();
  TxnPtr miss = h.make_read(0, 2, 0, line_burst(h.line_in(bank, set, 100)));
  h.issue(miss);
  h.run_until([&] { return fills_of(h, mark, h.line_in(bank, set, 100)) == 1; }, 10000, "fill request");
  h.write_mask(0, 0x00F0 & ((1u << ways) - 1));
  h.commit_masks();
  expect(h, !miss->done, "mask-commit: the fill finished before the commit");
  h.run_until([&] { return miss->done; }, 10000, "fill");
  replay(h, {miss});
  h.quiesce();
  h.compare_downstream(mark, "read miss across a commit");
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
  for (int t = 1; t <= ways; t++) h.exact_line_read(1, 1, 0, h.line_in(bank, set, uint64_t(t)));
  h.write_mask(0, 0xFFFF);
  h.commit_masks();

  // random traffic on sets 0 to 63 with commits every 1500 cycles
  std::vector<int> sets;
  for (int s = 0; s < 64; s += 9) sets.push_back(s);
  std::vector<uint64_t> pool = lines_in_sets(h, sets, 0x10, ways + 4);
  std::vector<TrafficMix> mixes;
  configure_busy_traffic(h, mixes, pool, false);
  TrafficRunner run(h, mixes);
  int commits = 0;
  std::array<uint32_t, 16> shadow{};
  run.every_cycle = [&] {
    if (h.env.cycle % 1500 != 0 || !h.apb->idle()) return;
    for (int p = 0; p < 10; p++) {
      uint32_t m = uint32_t(h.env.rng()) & ((1u << ways) - 1u);
      if (h.env.chance(0.1)) m = 0;
      shadow[size_t(p)] = m;
      h.reg_write_async(SBK_MASK_SHADOW_OFFSET(p), m);
    }
    h.reg_write_async(SBK_COMMIT_OFFSET, 1);
    commits++;
    for (int p = 0; p < 10; p++) {
      const uint32_t want = shadow[size_t(p)];
      h.reg_read_async(SBK_MASK_ACTIVE_OFFSET(p), [&h, p, want](uint32_t v, bool, uint64_t) {
        if (v != want) h.env.fail("MASK_ACTIVE[%d] 0x%04x after COMMIT, expected 0x%04x", p, v, want);
      });
    }
  };
  run.start(1500);
  run.run(3000000);
  h.quiesce();
  for (int p = 0; p < 16; p++) h.write_mask(p, 0xFFFF);
  h.commit_masks();
  printf("mask-commit: %d commits under traffic\n", commits);
  expect(h, commits >= 5, "mask-commit: fewer than five commits under traffic");
}
SBK_TEST("top_mask_commit", test_mask_commit);

// isolation: disjoint masks, one partition's working set fits its ways, the
// other four stream through theirs; after warm-up it takes no extra misses
static void test_isolation(Harness& h) {
  const int ways = h.build.num_ways;
  const int own = 4;
  const int others = (ways - own) / 4;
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
  TrafficRunner run(h, mixes);
  run.start(2000);
  run.run(4000000);
  h.quiesce();
  uint64_t extra = 0;
  std::set<uint64_t> mine_set(working.begin(), working.end());
  uint64_t other_fills = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    if (h.mem->log[i].kind != DownEvent::kRead) continue;
    if (mine_set.count(h.mem->log[i].line))
      extra++;
    else
      other_fills++;
  }
  printf("isolation: %zu working-set lines, %" PRIu64 " fills for the other partitions\n", working.size(), other_fills);
  expect(h, other_fills > 1000, "isolation: the other partitions did not stream");
  h.print_result("isolation extra misses", double(extra), "misses", "0", extra == 0);
  if (extra) h.env.fail("isolation: %" PRIu64 " extra misses in the isolated partition", extra);
  for (int p = 0; p < 5; p++) h.write_mask(p, 0xFFFF);
  h.commit_masks();
}
SBK_TEST("top_isolation", test_isolation);

// the four streaming partitions prefetch at level 4, the isolated one not at all
SBK_TEST("top_pf_perf_isolation", [](Harness& h) {
  pf_everywhere(h, 4, 0x1Eu);
  test_isolation(h);
});

// reset in mid-traffic, several times, then traffic again
static void test_reset_traffic(Harness& h) {
  std::vector<int> sets;
  for (int s = 0; s < 8; s++) sets.push_back(s * 3);
  std::vector<uint64_t> pool = lines_in_sets(h, sets, 0x30, h.build.num_ways + 6);
  for (int round = 0; round < 4 && !h.hung(); round++) {
    std::vector<TrafficMix> mixes;
    configure_busy_traffic(h, mixes, pool, true);
    TrafficRunner run(h, mixes);
    run.start(100000);
    const uint64_t stop = h.env.cycle + h.env.rand_range(500, 6000);
    while (h.env.cycle < stop && !h.hung()) {
      run.step();
      h.tick();
    }
    const int in_flight = h.outstanding();
    const bool mem_busy = !h.mem->idle();
    h.env.note("reset in round %d with %d ports busy, downstream %s", round, in_flight, mem_busy ? "busy" : "idle");
    h.reset(int(h.env.rand_range(2, 20)));
  }
  std::vector<TrafficMix> mixes;
  configure_busy_traffic(h, mixes, pool, true);
  TrafficRunner run(h, mixes);
  run.start(600);
  run.run(3000000);
  h.quiesce();
}
SBK_TEST("top_reset_traffic", test_reset_traffic);

// an access presented through the whole sweep is taken in the first cycle the ports are ready
static void test_reset_access(Harness& h) {
  for (int round = 0; round < 3 && !h.hung(); round++) {
    const uint64_t a = h.line_in(0, 90 + round, 1), b = h.line_in(0, 90 + round, 2);
    h.exact_line_write(0, 1, 0, a, ~0ull);
    std::vector<TxnPtr> txns;
    h.set_reset_hook([&] {
      txns.clear();
      txns.push_back(h.make_read(0, 1, 0, line_burst(a)));
      txns.push_back(h.make_write(1, 2, 0, line_burst(b)));
      txns.push_back(h.make_read(2, 3, 0, line_burst(b)));
      txns.push_back(h.make_read(3, 4, 1, burst_at(a << 6, 0, 0, kIncr)));
      txns.push_back(h.make_write(4, 5, 2, burst_at((a << 6) + 5, 0, 0, kIncr)));
      txns.push_back(h.make_write(3, 6, 1, burst_at((b << 6) + 8, 0, 3, kIncr), true));
      for (const TxnPtr& t : txns) h.issue(t);
    });
    h.reset(3 + round * 7);
    h.set_reset_hook(nullptr);
    const uint64_t sweep = h.init_done_cycle() - h.reset_release_cycle();
    uint64_t first = ~0ull;
    h.drain();
    for (const TxnPtr& t : txns) first = std::min(first, t->t_addr);
    printf("reset-access round %d: STATUS.INIT_DONE read 1 %" PRIu64 " cycles after release, first ready at +%" PRIu64
           ", first handshake at +%" PRIu64 "\n",
           round, sweep, h.first_ready_cycle() - h.reset_release_cycle(), first - h.reset_release_cycle());
    if (first != h.first_addr_ready_cycle())
      h.env.fail("reset-access: first address handshake at cycle %" PRIu64 ", an address ready first high at %" PRIu64,
                 first, h.first_addr_ready_cycle());
    if (first > h.init_done_cycle() + 1)
      h.env.fail("reset-access: STATUS.INIT_DONE read 1 at cycle %" PRIu64 " but the first access was taken at %" PRIu64,
                 h.init_done_cycle(), first);
    // the monitor is empty after reset, so the exclusive write fails
    if (txns[5]->bresp != kOkay) h.env.fail("reset-access: exclusive write after reset gave BRESP %d, expected OKAY", txns[5]->bresp);
    replay(h, txns);
    h.quiesce();
    h.model->take_down_ops();
    h.exact_line_read(0, 1, 0, a);
    h.exact_line_read(0, 1, 0, b);
  }
}
SBK_TEST("top_reset_access", test_reset_access);

}  // namespace sbk

namespace sbk {

// DR-3: byte stores back to back into one word, and a byte store followed by
// a fill that picks its way under a one-way mask
static void test_dr3(Harness& h) {
  h.write_mask(3, 0x0001);
  h.commit_masks();
  for (int round = 0; round < 8 && !h.hung(); round++) {
    const int bank = round % h.build.num_banks;
    const uint64_t a = h.line_in(bank, 120 + round, 1), b = h.line_in(bank, 120 + round, 2);
    h.exact_line_write(0, 1, 3, a, ~0ull);
    h.quiesce();
    const uint64_t t0 = h.env.cycle + 3;
    std::vector<TxnPtr> stores;
    for (int p = 0; p < 4; p++) {
      TxnPtr s = h.make_write(p, 2, 3, burst_at((a << 6) + uint64_t(8 * (round % 8) + p), 0, 0, kIncr));
      s->not_before = t0 + uint64_t(p / 2);
      stores.push_back(s);
    }
    TxnPtr fill = h.make_read(4, 3, 3, line_burst(b));
    fill->not_before = t0 + uint64_t(round % 4);
    std::vector<TxnPtr> all = stores;
    all.push_back(fill);
    run_concurrent(h, all);
    h.quiesce();
    // stores to distinct bytes commute; the read may come before or after them
    TxnPtr check = h.make_read(0, 4, 0, line_burst(a));
    run_concurrent(h, {check});
    h.quiesce();
  }
  h.write_mask(3, 0xFFFF);
  h.commit_masks();
}
SBK_TEST("top_dr3_store_then_fill_one_way", test_dr3);

// DR-10: dirty evictions in every bank at once with slow write responses, so
// the eviction buffer runs full; the scoreboard checks every read
static void test_dr10(Harness& h) {
  std::vector<uint64_t> pool = lines_in_sets(h, {5, 6}, 0x700, h.build.num_ways * 3);
  std::vector<TrafficMix> mixes;
  for (int p = 0; p < kNumPorts; p++) {
    TrafficMix m;
    m.lines = pool;
    m.partitions = {p};
    m.write_share = 0.7;
    m.narrow = 0.1;
    m.long_incr = 0.0;
    m.incr = 1.0;
    m.short_len = 4;
    m.within_line = true;
    mixes.push_back(m);
    h.ports[size_t(p)]->knobs.max_writes = 16;
    h.ports[size_t(p)]->knobs.max_reads = 16;
  }
  h.mem->knobs.write_latency_min = 150;
  h.mem->knobs.write_latency_max = 300;
  h.mem->knobs.read_latency_min = 10;
  h.mem->knobs.read_latency_max = 60;
  h.mem->knobs.aw_ready = 0.8;
  h.mem->knobs.w_ready = 0.8;
  h.mem->knobs.interleave = true;
  TrafficRunner run(h, mixes);
  run.start(1200);
  run.run(4000000);
  h.quiesce();
  printf("dr10: %" PRIu64 " downstream writes, at most %d outstanding at once\n", h.mem->aw_count,
         h.mem->max_writes_out);
  expect(h, h.mem->max_writes_out >= 12, "dr10: the eviction buffer never came close to full");
}
SBK_TEST("top_dr10_all_banks_evict", test_dr10);

// DR-11: from a random initial state the first victims of a set follow the model
static void test_dr11(Harness& h) {
  const int ways = h.build.num_ways;
  for (int bank = 0; bank < h.build.num_banks && !h.hung(); bank++) {
    for (int set : {0, 77, 255}) {
      for (int t = 0; t < ways + 3; t++) h.exact_line_read(bank, t % 16, 0, h.line_in(bank, set, 0x900 + uint64_t(t)));
      for (int t = 0; t < 5; t++) h.exact_line_read(bank, 1, 0, h.line_in(bank, set, 0x900 + uint64_t(t)));
    }
    // the first victim under a narrow mask is its lowest way
    h.write_mask(2, 0x0F00 & ((1u << ways) - 1u));
    h.commit_masks();
    for (int t = 0; t < 6; t++) h.exact_line_read(bank, 2, 2, h.line_in(bank, 31, 0xA00 + uint64_t(t)));
    for (int t = 0; t < 3; t++) h.exact_line_read(bank, 2, 0, h.line_in(bank, 31, 0xA00 + uint64_t(t)));
    h.write_mask(2, 0xFFFF);
    h.commit_masks();
  }
}
SBK_TEST("top_dr11_random_initial_state", test_dr11);

// DR-12: a bypass write makes a partial entry behind a full victim entry of
// the same line; a later read must see the bypass bytes
static void test_dr12(Harness& h) {
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const int bank = round % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 140 + round, 1), y = h.line_in(bank, 140 + round, 2);
    h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 10;
    h.exact_line_write(0, 1, 3, x, ~0ull);
    h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 400;
    TxnPtr evict = h.make_read(0, 2, 3, line_burst(y));
    run_concurrent(h, {evict});
    TxnPtr bypass = h.make_write(1, 3, 5, burst_at((x << 6) + 4 + uint64_t(round), 1, 2, kIncr));
    h.issue(bypass);
    h.run_until([&] { return bypass->addr_done; }, 1000, "bypass AW");
    h.run(100);
    TxnPtr read = h.make_read(2, 4, 0, line_burst(x));
    run_concurrent(h, {read}, 20000);
    h.run_until([&] { return bypass->done; }, 20000, "bypass write");
    const std::vector<AxiBeat> beats = bypass->burst.expand();
    for (size_t n = 0; n < beats.size(); n++) {
      for (int lane = beats[n].lane_lo; lane <= beats[n].lane_hi; lane++) {
        if (!((bypass->wstrb[n] >> lane) & 1)) continue;
        const uint64_t addr = beats[n].byte_addr(lane);
        const uint8_t got = read->rdata[size_t((addr & 63) / 16)][size_t(addr & 15)];
        if (got != bypass->wdata[n][size_t(lane)])
          h.env.fail("DR-12 round %d: byte 0x%llx read %02x after the bypass write of %02x was accepted", round,
                     (unsigned long long)addr, got, bypass->wdata[n][size_t(lane)]);
      }
    }
    h.quiesce();
  }
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 10;
  h.write_mask(3, 0xFFFF);
  h.write_mask(5, 0xFFFF);
  h.commit_masks();
}
SBK_TEST("top_dr12_bypass_write_after_victim", test_dr12);

}  // namespace sbk
