#include <algorithm>
#include <array>
#include <cinttypes>
#include <functional>
#include <vector>

#include "Vsbk_llc.h"
#include "progress_bound.h"
#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

struct WaitResult {
  uint64_t read_worst = 0, write_worst = 0, worst_bound = 0;
  uint64_t open_age = 0;
  int reads = 0, writes = 0, over = 0;
  int ahead_worst = 0;
  uint64_t ahead_worst_wait = 0;
  int ahead_over = 0;
  uint64_t others = 0;
  uint64_t cycles = 0;
};

// What one phase drives. The other ports are fed by `feed_others` every cycle. Port 0 sends
// `bursts` line requests one at a time, made by `own_burst`, whose downstream trace is the
// master transaction of `trace_line` in `trace` (a fill of bank 0 or a write). The first half
// follow each other back to back, and the second half are sent 0 to 7 cycles after the event
// counted by `frees` moves, which is when a unit of the contended resource is returned.
struct WaitPhase {
  const char* name = "";
  uint32_t weights = 0x111111;
  int bursts = 32;
  std::function<void(std::vector<TxnPtr>&, uint64_t&)> feed_others;
  std::function<TxnPtr(int index, uint64_t& trace_line)> own_burst;
  bool trace_writes = false;
  std::function<uint64_t(const MasterWatch&)> frees;
  // most master transactions allowed ahead of port 0's own, unchecked when negative
  int ahead_allowed = -1;
};

// runs one phase and checks port 0's waits against the burst bound; the bursts are returned in
// the order they were sent for the model
bool run_wait_phase(Harness& h, const WaitPhase& phase, WaitResult& result, std::vector<TxnPtr>& sent) {
  const uint64_t weight_sum = weight_sum_of(phase.weights);
  h.reg_write(SBK_WEIGHT_OFFSET, phase.weights);
  if (!h.quiesce()) return false;
  const uint64_t start = h.env.cycle;
  MasterWatch watch;
  h.on_cycle = [&] { watch.sample(h.dut(), h.env.cycle); };
  struct Report {
    const WaitPhase& p;
    const WaitResult& r;
    const MasterWatch& w;
    ~Report() {
      printf("%s: port 0 %d reads, longest AR to first R %" PRIu64 "; %d writes, longest AW to B %" PRIu64
             "; bound at the longest %" PRIu64 "; open burst age %" PRIu64 "; %d over the bound; at most %d %s sent "
             "after port 0's handshake and ahead of its own (that burst waited %" PRIu64 "), %d bursts over %d; %" PRIu64
             " bursts of ports 1 to 4; M %" PRIu64 "; %" PRIu64 " cycles\n",
             p.name, r.reads, r.read_worst, r.writes, r.write_worst, r.worst_bound, r.open_age, r.over, r.ahead_worst,
             p.trace_writes ? "master writes" : "fills of bank 0", r.ahead_worst_wait, r.ahead_over, p.ahead_allowed, r.others, w.longest, r.cycles);
    }
  } report{phase, result, watch};

  TxnPtr current;
  uint64_t current_line = 0;
  struct Traced {
    uint64_t handshake, line, wait;
  };
  std::vector<Traced> traced;
  int issued = 0;
  uint64_t free_mark = 0;
  bool wait_free = false;
  bool stopped = false;
  while ((issued < phase.bursts || current) && !h.hung() && !stopped) {
    phase.feed_others(sent, result.others);

    if (current && current->done) {
      const uint64_t wait = current->write ? current->t_done - current->t_addr : current->t_first - current->t_addr;
      const uint64_t bound = wait_bound(h.build.num_banks, h.build.mshrs_per_bank, weight_sum, watch.longest, 1);
      uint64_t& worst = current->write ? result.write_worst : result.read_worst;
      if (wait > worst) worst = wait;
      result.worst_bound = std::max(result.worst_bound, bound);
      (current->write ? result.writes : result.reads)++;
      if (wait > bound && result.over++ == 0)
        h.env.fail("%s: port 0 %s of line 0x%llx waited %" PRIu64 " cycles, bound %" PRIu64 " (M %" PRIu64 ")",
                   phase.name, current->write ? "write" : "read", (unsigned long long)line_of(current->burst.addr), wait,
                   bound, watch.longest);
      traced.push_back({current->t_addr, current_line, wait});
      current.reset();
      wait_free = issued >= phase.bursts / 2;
      free_mark = phase.frees(watch);
    }

    if (!current && issued < phase.bursts && (!wait_free || phase.frees(watch) != free_mark)) {
      current = phase.own_burst(issued, current_line);
      if (wait_free) current->not_before = h.env.cycle + uint64_t(issued % 8);
      h.issue(current);
      sent.push_back(current);
      issued++;
      wait_free = false;
    }

    // an open burst past its bound ends the phase, since a starved port may wait without end
    if (current && current->addr_done && !current->done) {
      result.open_age = std::max(result.open_age, h.env.cycle - current->t_addr);
      const uint64_t bound = wait_bound(h.build.num_banks, h.build.mshrs_per_bank, weight_sum, watch.longest, 1);
      if (h.env.cycle - current->t_addr > bound) {
        result.over++;
        h.env.fail("%s: port 0 burst to line 0x%llx open for %" PRIu64 " cycles, bound %" PRIu64, phase.name,
                   (unsigned long long)line_of(current->burst.addr), h.env.cycle - current->t_addr, bound);
        stopped = true;
      }
    }
    h.tick();
  }
  result.cycles = h.env.cycle - start;
  if (stopped || !h.drain() || !h.quiesce()) return false;
  h.on_cycle = nullptr;

  // a write-back can be sent after the write that made its victim is answered, so the master
  // transactions ahead of each burst are counted once the phase has drained
  for (const Traced& t : traced) {
    const auto& trace = phase.trace_writes ? watch.writes : watch.bank0_fills;
    const int ahead = MasterWatch::ahead_of(trace, t.handshake, t.line);
    if (ahead < 0)
      h.env.fail("%s: no master transaction seen for line 0x%llx after the handshake in cycle %" PRIu64, phase.name,
                 (unsigned long long)t.line, t.handshake);
    if (ahead > result.ahead_worst) {
      result.ahead_worst = ahead;
      result.ahead_worst_wait = t.wait;
    }
    if (phase.ahead_allowed >= 0 && ahead > phase.ahead_allowed) result.ahead_over++;
  }
  if (result.ahead_over)
    h.env.fail("%s: in %d bursts of port 0 more %s were sent after its handshake and ahead of its own than the %d "
               "the wait order allows, at most %d (that burst waited %" PRIu64 " cycles)",
               phase.name, result.ahead_over, phase.trace_writes ? "master writes" : "fills of bank 0",
               phase.ahead_allowed, result.ahead_worst, result.ahead_worst_wait);
  if (!stopped && result.reads + result.writes != phase.bursts)
    h.env.fail("%s: %d of %d bursts of port 0 answered", phase.name, result.reads + result.writes, phase.bursts);
  return true;
}

// the model takes the bursts in the order they were sent, which gives the same end state because
// no line is written by two bursts and every line of a set is sent in order
bool compare_with_model(Harness& h, const std::vector<TxnPtr>& sent, size_t mark, const char* what) {
  replay(h, sent);
  bool ok = h.compare_downstream(mark, what);
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) {
    h.env.fail("%s: model invariant: %s", what, inv.c_str());
    ok = false;
  }
  for (const TxnPtr& t : sent) {
    const uint64_t line = line_of(t->burst.addr);
    if (t->write && h.mem->image.line(line) != h.model->memory().line(line)) {
      h.env.fail("%s: memory holds other data for line 0x%llx than the model", what, (unsigned long long)line);
      ok = false;
      break;
    }
  }
  return ok;
}

void quota_phase(Harness& h, int phase, uint32_t weights, int quota) {
  const int part = 0;
  const int other_sets = 128;
  char name[80];
  snprintf(name, sizeof name, "quota phase %d, quota %d, WEIGHT 0x%06x", phase, quota, weights);
  if (!h.quiesce()) return;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();

  WaitPhase p;
  p.name = name;
  p.weights = weights;
  p.bursts = 32;
  uint64_t other = 0;
  p.feed_others = [&](std::vector<TxnPtr>& sent, uint64_t& count) {
    for (int port = 1; port < kNumPorts; port++) {
      AxiMaster& m = *h.ports[size_t(port)];
      if (m.queued() >= 2) continue;
      const uint64_t line = h.line_in(0, int(other % other_sets), 0x4000 + 0x1000 * uint64_t(phase) + other / other_sets);
      TxnPtr t = h.make_read(port, int(other % 16), part, line_burst(line));
      m.push(t);
      sent.push_back(t);
      other++;
      count++;
    }
  };
  // port 0 alternates read misses and one-beat write misses, each a fill of its own line, in sets
  // the other ports never use
  p.own_burst = [&](int index, uint64_t& trace_line) {
    const uint64_t line = h.line_in(0, other_sets + index % 64, 0x10 + 0x10 * uint64_t(phase) + uint64_t(index / 64));
    trace_line = line;
    if (index % 2) return h.make_write(0, 1, part, burst_at(line << 6, 0, 4, kIncr));
    return h.make_read(0, 1, part, line_burst(line));
  };
  p.frees = [](const MasterWatch& w) { return w.bank0_fills_done; };
  // the grants of one round to the other sources while port 0's request reaches the bank, the
  // units that the sources ahead of it in the wait order take, and one fill allocated before its
  // handshake and sent after it
  p.ahead_allowed = int(overtake_bound(weight_sum_of(weights), std::max(1u, weights & 0xF)));

  h.reg_write(SBK_PART_CFG_OFFSET(part), uint32_t(quota));
  h.model->write_part_cfg(part, uint32_t(quota));
  WaitResult result;
  std::vector<TxnPtr> sent;
  if (!run_wait_phase(h, p, result, sent)) return;
  compare_with_model(h, sent, mark, name);
  h.exact_line_read(0, 2, part, line_of(sent.front()->burst.addr));
}

// Ports 1 and 2 send bypass writes of partition 2, whose mask is empty, and ports 3 and 4
// full-line write misses of partition 3, whose mask is one way, into sets that already hold one of
// their dirty lines. Both take eviction buffer entries in every bank. Port 0 sends bypass writes
// (kind 0) or full-line write misses of partition 1 that evict its own dirty lines (kind 1) into
// bank 0.
void eb_phase(Harness& h, int phase, uint32_t weights, int kind) {
  const int banks = h.build.num_banks;
  const int victim_sets = 64;
  const int own_sets = 8;
  const int own_set_base = 200;
  char name[96];
  snprintf(name, sizeof name, "buffer phase %d, port 0 %s, WEIGHT 0x%06x", phase,
           kind == 0 ? "bypass writes" : "dirty victims", weights);
  if (!h.quiesce()) return;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  std::vector<TxnPtr> sent;
  const uint64_t own_tag = 0x40 + 0x40 * uint64_t(phase);

  // a dirty line in every set that ports 3 and 4 and port 0 evict from
  std::vector<TxnPtr> setup;
  for (int b = 0; b < banks; b++)
    for (int s = 0; s < victim_sets; s++)
      setup.push_back(h.make_write(int(setup.size() % kNumPorts), 1, 3, line_burst(h.line_in(b, s, 0x8000 + 0x100 * uint64_t(phase)))));
  if (kind == 1)
    for (int s = 0; s < own_sets; s++) setup.push_back(h.make_write(0, 2, 1, line_burst(h.line_in(0, own_set_base + s, own_tag))));
  for (size_t i = 0; i < setup.size(); i += 40) {
    std::vector<TxnPtr> group(setup.begin() + long(i), setup.begin() + long(std::min(setup.size(), i + 40)));
    if (!run_concurrent(h, group)) return;
  }
  sent = setup;

  WaitPhase p;
  p.name = name;
  p.weights = weights;
  p.bursts = 32;
  p.trace_writes = true;
  uint64_t bypass = 0, victim = 0;
  p.feed_others = [&](std::vector<TxnPtr>& out, uint64_t& count) {
    for (int port = 1; port < kNumPorts; port++) {
      AxiMaster& m = *h.ports[size_t(port)];
      if (m.queued() >= 2) continue;
      TxnPtr t;
      if (port <= 2) {
        const uint64_t line = h.line_in(int(bypass % uint64_t(banks)), int(bypass / uint64_t(banks) % 128),
                                        0x9000 + 0x1000 * uint64_t(phase) + bypass / uint64_t(banks * 128));
        t = h.make_write(port, int(bypass % 16), 2, line_burst(line));
        bypass++;
      } else {
        const uint64_t slots = uint64_t(banks * victim_sets);
        const uint64_t line = h.line_in(int(victim % uint64_t(banks)), int(victim / uint64_t(banks) % victim_sets),
                                        0x8000 + 0x100 * uint64_t(phase) + 1 + victim / slots);
        t = h.make_write(port, int(victim % 16), 3, line_burst(line));
        victim++;
      }
      m.push(t);
      out.push_back(t);
      count++;
    }
  };
  p.own_burst = [&](int index, uint64_t& trace_line) {
    const int set = own_set_base + index % own_sets;
    if (kind == 0) {
      const uint64_t line = h.line_in(0, set, 0x7000 + 0x100 * uint64_t(phase) + uint64_t(index));
      trace_line = line;
      return h.make_write(0, 1, 2, line_burst(line));
    }
    const uint64_t round = uint64_t(index / own_sets);
    trace_line = h.line_in(0, set, own_tag + round);
    return h.make_write(0, 1, 1, line_burst(h.line_in(0, set, own_tag + round + 1)));
  };
  p.frees = [](const MasterWatch& w) { return w.write_responses; };

  WaitResult result;
  if (!run_wait_phase(h, p, result, sent)) return;
  compare_with_model(h, sent, mark, name);
}

}  // namespace

// Port 0 against ports 1 to 4 of its own partition, whose quota of MSHRs in bank 0 is small and
// which keep it used with read misses into bank 0. Memory answers fills in 200 cycles. Phases at
// equal weights and at weight 15 for ports 1 to 4.
static void progress_quota(Harness& h) {
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 200;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 10;
  for (int p = 1; p < kNumPorts; p++) h.ports[size_t(p)]->knobs.max_reads = 8;
  quota_phase(h, 0, 0x111111, 2);
  if (!h.failed()) quota_phase(h, 1, 0x1FFFF1, 2);
  if (!h.failed()) quota_phase(h, 2, 0x111111, 1);
}
SBK_TEST("top_progress_quota", progress_quota);

// Port 0 against ports 1 to 4, which keep the eviction buffer full from every bank with bypass
// writes and dirty victims. Memory answers writes in 300 cycles. Port 0 sends bypass writes and
// then dirty-victim misses, at equal weights and at weight 15 for ports 1 to 4.
static void progress_eb(Harness& h) {
  set_masks(h, {{1, 0x0001}, {2, 0x0000}, {3, 0x0002}});
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 300;
  for (int p = 1; p < kNumPorts; p++) h.ports[size_t(p)]->knobs.max_writes = 8;
  eb_phase(h, 0, 0x111111, 0);
  if (!h.failed()) eb_phase(h, 1, 0x1FFFF1, 0);
  if (!h.failed()) eb_phase(h, 2, 0x111111, 1);
  if (!h.failed()) eb_phase(h, 3, 0x1FFFF1, 1);
}
SBK_TEST("top_progress_eb", progress_eb);

}  // namespace sbk
