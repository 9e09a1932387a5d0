#include <algorithm>
#include <array>
#include <cinttypes>
#include <vector>

#include "Vsbk_llc.h"
#include "dut_io.h"
#include "prefetch_util.h"
#include "progress_bound.h"
#include "sbk_llc_regs.h"

namespace sbk {

namespace {

struct StarvationResult {
  uint64_t read_worst = 0, write_worst = 0, read_worst_bound = 0, write_worst_bound = 0;
  uint64_t others_worst = 0;
  uint64_t open_age = 0;
  int reads = 0, writes = 0, over = 0;
  int overtakes_worst = 0, over_overtakes = 0;
  uint64_t overtakes_worst_wait = 0, overtakes_allowed = 0;
  uint64_t cycles = 0;
};

void print_starvation(const char* phase, const StarvationResult& r, const MasterWatch& timer) {
  printf("starvation %s: port 0 %d reads, longest AR to first R %" PRIu64 " cycles (bound %" PRIu64
         "); %d writes, longest AW to B %" PRIu64 " cycles (bound %" PRIu64 "); open burst age %" PRIu64
         "; %d over the bound; at most %d fills of bank 0 sent ahead of port 0's own (%d bursts over %" PRIu64
         "); ports 1 to 4 longest AR to first R %" PRIu64 "; M %" PRIu64 "; %" PRIu64 " cycles\n",
         phase, r.reads, r.read_worst, r.read_worst_bound, r.writes, r.write_worst, r.write_worst_bound, r.open_age,
         r.over, r.overtakes_worst, r.over_overtakes, r.overtakes_allowed, r.others_worst, timer.longest, r.cycles);
}

// One phase of the starvation test at the given WEIGHT register value. Ports 1 to 4 keep the
// MSHRs of bank 0 full with read misses of partition 0 while port 0 sends one miss of partition 1
// at a time into the same bank, alternately a read and a partial write. The first half of its
// bursts follow each other back to back, so port 0 always has a request waiting, and the second
// half are sent 0 to 7 cycles after a fill of bank 0 returns on the master port, when an MSHR is
// about to be freed.
void starvation_phase(Harness& h, int phase, uint32_t weights) {
  const int mshrs = h.build.mshrs_per_bank;
  const int sets = h.build.sets_per_bank;
  const uint64_t weight_sum = weight_sum_of(weights);
  const uint64_t overtakes_allowed = overtake_bound(weight_sum, std::max(1u, weights & 0xF));
  h.reg_write(SBK_WEIGHT_OFFSET, weights);
  if (!h.quiesce()) return;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  const uint64_t start = h.env.cycle;

  char name[64];
  snprintf(name, sizeof name, "phase %d, WEIGHT 0x%06x", phase, weights);
  MasterWatch timer;
  StarvationResult result;
  result.overtakes_allowed = overtakes_allowed;
  h.on_cycle = [&] { timer.sample(h.dut(), h.env.cycle); };
  // the figures are printed also when a checker ends the run
  struct Report {
    const char* name;
    const StarvationResult& r;
    const MasterWatch& t;
    ~Report() { print_starvation(name, r, t); }
  } report{name, result, timer};

  const int bursts = 64;
  std::vector<TxnPtr> done;
  std::vector<uint64_t> own_lines;
  TxnPtr current;
  int issued = 0;
  uint64_t other = 0;
  uint64_t fill_seen = 0;
  bool waiting_fill = false;
  while ((issued < bursts || current) && !h.hung()) {
    for (int p = 1; p < kNumPorts; p++) {
      AxiMaster& m = *h.ports[size_t(p)];
      if (m.queued() < 2) {
        const uint64_t line =
            h.line_in(0, int(other % uint64_t(sets)), 0x4000 + 0x1000 * uint64_t(phase) + other / uint64_t(sets));
        TxnPtr t = h.make_read(p, int(other % 16), 0, line_burst(line));
        t->on_done = [&result](AxiTxn& x) { result.others_worst = std::max(result.others_worst, x.t_first - x.t_addr); };
        m.push(t);
        done.push_back(t);
        other++;
      }
    }

    if (current && current->done) {
      const uint64_t wait = current->write ? current->t_done - current->t_addr : current->t_first - current->t_addr;
      const uint64_t bound = wait_bound(h.build.num_banks, mshrs, weight_sum, timer.longest, 1);
      const uint64_t line = line_of(current->burst.addr);
      uint64_t& worst = current->write ? result.write_worst : result.read_worst;
      uint64_t& worst_bound = current->write ? result.write_worst_bound : result.read_worst_bound;
      if (wait > worst) {
        worst = wait;
        worst_bound = bound;
      }
      (current->write ? result.writes : result.reads)++;
      if (wait > bound) {
        if (result.over++ == 0)
          h.env.fail("starvation %s: port 0 %s of line 0x%llx waited %" PRIu64 " cycles, bound %" PRIu64 " (M %" PRIu64
                     ")",
                     name, current->write ? "write" : "read", (unsigned long long)line, wait, bound, timer.longest);
      }
      const int ahead = MasterWatch::ahead_of(timer.bank0_fills, current->t_addr, line);
      if (ahead < 0) h.env.fail("starvation %s: no fill seen for line 0x%llx", name, (unsigned long long)line);
      if (ahead > result.overtakes_worst) {
        result.overtakes_worst = ahead;
        result.overtakes_worst_wait = wait;
      }
      if (uint64_t(std::max(ahead, 0)) > overtakes_allowed) result.over_overtakes++;
      current.reset();
      waiting_fill = issued >= bursts / 2;
      fill_seen = timer.bank0_fills_done;
    }
    if (!current && issued < bursts && (!waiting_fill || timer.bank0_fills_done != fill_seen)) {
      const uint64_t line = h.line_in(0, issued % 64, 0x10 + 0x10 * uint64_t(phase) + uint64_t(issued / 64));
      if (issued % 2)
        current = h.make_write(0, 1, 1, burst_at(line << 6, 0, 4, kIncr));
      else
        current = h.make_read(0, 1, 1, line_burst(line));
      if (waiting_fill) current->not_before = h.env.cycle + uint64_t(issued / 2 % 8);
      h.issue(current);
      done.push_back(current);
      own_lines.push_back(line);
      issued++;
      waiting_fill = false;
    }
    if (current && current->addr_done && !current->done) result.open_age = h.env.cycle - current->t_addr;
    h.tick();
  }
  result.cycles = h.env.cycle - start;
  if (result.over_overtakes)
    h.env.fail("starvation %s: in %d bursts of port 0 more fills of its bank were sent after its handshake and "
               "ahead of its own than the %" PRIu64 " the fairness rule allows, at most %d (that burst waited %" PRIu64
               " cycles)",
               name, result.over_overtakes, overtakes_allowed, result.overtakes_worst, result.overtakes_worst_wait);
  if (!h.drain()) return;
  if (!h.quiesce()) return;
  h.on_cycle = nullptr;

  // every line is touched once and the evictions are clean, so the model may take the bursts in
  // any order
  replay(h, done);
  if (h.prefetch_order)
    h.model->take_down_ops();
  else
    h.compare_downstream(mark, name);
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) h.env.fail("starvation %s: model invariant: %s", name, inv.c_str());
  for (size_t i = 0; i < own_lines.size(); i += 7) h.exact_line_read(0, 2, 1, own_lines[i]);
  if (result.reads + result.writes != bursts)
    h.env.fail("starvation %s: %d of %d bursts of port 0 answered", name, result.reads + result.writes, bursts);
  printf("starvation %s: %" PRIu64 " reads of ports 1 to 4\n", name, other);
}

}  // namespace

// Port 0 against four ports that keep the MSHRs of its bank full, first at equal weights, then at
// weight 4 and at weight 15 for ports 1 to 4. The two partitions own disjoint halves of the ways, so port 0's
// lines stay in the cache and the others' evictions are clean. Memory answers fills in 300
// cycles.
static void progress_starvation(Harness& h) {
  const int half = h.build.num_ways / 2;
  const uint32_t low = (1u << half) - 1, high = ((1u << h.build.num_ways) - 1) & ~low;
  set_masks(h, {{0, high}, {1, low}});
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 10;
  for (int p = 1; p < kNumPorts; p++) h.ports[size_t(p)]->knobs.max_reads = 2 * h.build.mshrs_per_bank;
  starvation_phase(h, 0, 0x111111);
  starvation_phase(h, 1, 0x144441);
  starvation_phase(h, 2, 0x1FFFF1);
}
SBK_TEST("top_progress_starvation", progress_starvation);

// the same with every partition prefetching at level 4; the prefetch fills install lines the
// model does not know of, so the final comparison of the downstream traffic is left out
SBK_TEST("top_pf_perf_progress", [](Harness& h) {
  pf_everywhere(h, 4);
  progress_starvation(h);
});

}  // namespace sbk
