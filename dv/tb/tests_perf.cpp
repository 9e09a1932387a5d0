#include <algorithm>
#include <cinttypes>

#include "prefetch_util.h"

namespace sbk {

// first R beat of an uncontended hit, counted from the AR handshake
static void test_hit_latency(Harness& h) {
  std::vector<uint64_t> lines;
  for (int bank = 0; bank < h.build.num_banks; bank++)
    for (int i = 0; i < 4; i++) lines.push_back(h.line_in(bank, 16 + i, 2));
  for (uint64_t line : lines) h.exact_line_read(0, 1, 0, line);
  uint64_t worst = 0, best = ~0ull;
  int n = 0;
  for (int port = 0; port < kNumPorts; port++) {
    for (uint64_t line : lines) {
      h.quiesce(16);
      const size_t mark = h.mem->log.size();
      TxnPtr t = h.make_read(port, int(line % 16), 0, line_burst(line));
      h.issue(t);
      h.run_until([&] { return t->done; }, 10000, "hit");
      if (fills_of(h, mark, line)) h.env.fail("hit-latency: line 0x%llx missed", (unsigned long long)line);
      const uint64_t lat = t->t_first - t->t_addr;
      worst = std::max(worst, lat);
      best = std::min(best, lat);
      n++;
    }
  }
  printf("hit latency over %d hits: best %" PRIu64 ", worst %" PRIu64 " cycles\n", n, best, worst);
  if (best != 8 || worst != 8)
    h.env.fail("hit latency %" PRIu64 " to %" PRIu64 " cycles; the specification gives exactly 8", best, worst);
  h.print_result("hit latency", double(worst), "cycles", "<= 8", worst <= 8);
  if (worst > 8) h.env.fail("hit latency %" PRIu64 " cycles, requirement at most 8", worst);
}
SBK_TEST("top_perf_hit_latency", test_hit_latency);

// five ports, uniform random 64-byte reads to a resident working set, every R ready
static void test_hit_bandwidth(Harness& h) {
  std::vector<uint64_t> lines;
  for (int set = 0; set < 64; set++)
    for (int bank = 0; bank < h.build.num_banks; bank++)
      for (int t = 0; t < 4; t++) lines.push_back(h.line_in(bank, set, 0x200 + uint64_t(t)));
  for (uint64_t line : lines) h.issue(h.make_read(int(line % kNumPorts), int(line % 16), 0, line_burst(line)));
  h.drain();
  for (uint64_t line : lines) h.issue(h.make_read(int(line % kNumPorts), int(line % 16), 0, line_burst(line)));
  h.drain();
  h.quiesce();
  for (auto& p : h.ports) {
    p->knobs.max_reads = 32;
    p->knobs.r_ready = 1.0;
  }
  const uint64_t warm = 1000, window = 20000;
  const uint64_t start = h.env.cycle;
  uint64_t beats0 = 0, ar0 = 0;
  while (h.env.cycle < start + warm + window && !h.hung()) {
    if (h.env.cycle == start + warm) {
      beats0 = 0;
      for (auto& p : h.ports) beats0 += p->r_beats();
      ar0 = h.mem->ar_count;
    }
    for (auto& p : h.ports)
      if (p->queued() < 2) {
        const uint64_t line = lines[env_rand(h.env, lines.size())];
        TxnPtr t = h.make_read(0, int(env_rand(h.env, 16)), 0, line_burst(line));
        p->push(t);
      }
    h.tick();
  }
  uint64_t beats = 0;
  for (auto& p : h.ports) beats += p->r_beats();
  beats -= beats0;
  const uint64_t misses = h.mem->ar_count - ar0;
  h.drain();
  const double rate = double(beats) / double(window);
  printf("hit bandwidth: %" PRIu64 " R beats in %" PRIu64 " cycles, %" PRIu64 " downstream reads in the window\n", beats,
         window, misses);
  if (misses) h.env.fail("hit bandwidth: %" PRIu64 " misses in a resident working set", misses);
  h.print_result("hit bandwidth", rate, "beats/cycle", ">= 3.2", rate >= 3.2);
  if (rate < 3.2) h.env.fail("hit bandwidth %.3f beats per cycle, requirement at least 3.2", rate);
}
SBK_TEST("top_perf_hit_bw", test_hit_bandwidth);

// one port streaming read misses, memory latency 60, downstream always ready
static double miss_bandwidth(Harness& h) {
  h.mem->knobs = MemKnobs{};
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 60;
  AxiMaster& port = *h.ports[0];
  port.knobs.max_reads = 64;
  uint64_t next = uint64_t(0x40'0000'0000ull) >> 6;
  int id = 0;
  const uint64_t warm = 2000, window = 20000;
  const uint64_t start = h.env.cycle;
  uint64_t busy0 = 0;
  while (h.env.cycle < start + warm + window && !h.hung()) {
    if (h.env.cycle == start + warm) busy0 = h.mem->r_busy;
    if (port.queued() < 2) {
      port.push(h.make_read(0, id, 0, line_burst(next++)));
      id = (id + 1) % 16;
    }
    h.tick();
  }
  const uint64_t busy = h.mem->r_busy - busy0;
  h.drain();
  printf("miss bandwidth: downstream R busy %" PRIu64 " of %" PRIu64 " cycles, at most %d fills outstanding\n", busy,
         window, h.mem->max_reads_out);
  return double(busy) / double(window);
}

static void test_miss_bandwidth(Harness& h) {
  const double share = miss_bandwidth(h);
  h.print_result("miss bandwidth", 100.0 * share, "% of cycles", ">= 90", share >= 0.9);
  if (share < 0.9) h.env.fail("miss bandwidth %.1f%% of cycles, requirement at least 90%%", 100.0 * share);
}
SBK_TEST("top_dr9_miss_bandwidth", test_miss_bandwidth);

// the same measurement at 4 MSHRs per bank, reported against the default build's target
static void test_miss_bandwidth_small(Harness& h) {
  if (h.build.mshrs_per_bank != 4) {
    h.env.fail("top_dr9_miss_bandwidth_m4 needs the build with 4 MSHRs per bank, this one has %d", h.build.mshrs_per_bank);
    return;
  }
  const double share = miss_bandwidth(h);
  printf("RESULT miss bandwidth at 4 MSHRs per bank = %.3f %% of cycles (reported; the 90%% target is the default "
         "build's)\n",
         100.0 * share);
}
SBK_TEST("top_dr9_miss_bandwidth_m4", test_miss_bandwidth_small);

// the same measurements and requirements with every partition prefetching at level 4
SBK_TEST("top_pf_perf_hit_latency", [](Harness& h) {
  pf_everywhere(h, 4);
  test_hit_latency(h);
});
SBK_TEST("top_pf_perf_hit_bw", [](Harness& h) {
  pf_everywhere(h, 4);
  test_hit_bandwidth(h);
});
SBK_TEST("top_pf_perf_miss_bw", [](Harness& h) {
  pf_everywhere(h, 4);
  test_miss_bandwidth(h);
});

}  // namespace sbk
