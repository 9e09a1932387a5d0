#include <algorithm>
#include <cinttypes>
#include <memory>
#include <set>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "tests_umon.h"

namespace sbk {

// Requests to one sampled set are kept one at a time: the next request to that set is issued
// only after the previous one has its response, and every request touches one line. The order
// of the requests to each sampled set is then the order in which they are issued, which is the
// order the model applies them in. Requests to unsampled sets run freely beside them.

static constexpr uint32_t kShortEpoch = 0x10000;

// every set is sampled when the block has fewer sets than the monitors sample
static int sample_step(const Harness& h) {
  const int step = h.build.num_banks * h.build.sets_per_bank / h.build.umon_sampled_sets;
  return step > 1 ? step : 1;
}

std::vector<int> sampled_sets(const Harness& h) {
  std::vector<int> out;
  for (int s = 0; s < h.build.sets_per_bank; s += sample_step(h)) out.push_back(s);
  return out;
}

bool is_sampled(const Harness& h, uint64_t line) { return h.model->set_of(line) % sample_step(h) == 0; }

void bind_slot(Harness& h, int slot, bool enable, int partition) {
  h.reg_write(SBK_UMON_BIND_OFFSET(slot), uint32_t(partition & 15) | (enable ? SBK_UMON_BIND_ENABLE_MASK : 0u));
  h.model->umon_bind(slot, enable, partition);
}

static AxiBurst step_burst(Env& env, const MonitorStep& s) {
  const uint64_t base = s.line << 6;
  switch (s.kind) {
    case MonitorStep::kNarrowRead:
    case MonitorStep::kExclusiveRead:
    case MonitorStep::kExclusiveWrite: {
      const int size = int(env.rand_range(0, 3));
      return burst_at(base + (env.rand_range(0, 63) & ~((uint64_t(1) << size) - 1)), 0, size, kIncr);
    }
    case MonitorStep::kPartialWrite:
      return burst_at(base + 16 * env.rand_range(0, 2), 0, 4, kIncr);
    case MonitorStep::kWrapRead:
      return burst_at(base + 0x20, 3, 4, kWrap);
    default:
      return line_burst(s.line);
  }
}

bool run_ordered(Harness& h, const std::vector<MonitorStep>& steps, uint64_t limit, OrderedStats* stats) {
  std::array<std::deque<MonitorStep>, kNumPorts> queues;
  for (const MonitorStep& s : steps) queues[size_t(s.port)].push_back(s);
  // sampled sets with a request in flight, by (bank, set); shared with the completion callbacks,
  // which may run after an early return
  struct State {
    std::set<uint64_t> busy_sets;
    int in_flight = 0;
  };
  auto state = std::make_shared<State>();
  auto set_key = [&](uint64_t line) { return uint64_t(h.model->bank_of(line)) * uint64_t(h.build.sets_per_bank) + uint64_t(h.model->set_of(line)); };
  const uint64_t start = h.env.cycle;
  uint64_t issued = 0, held = 0;
  std::array<int, kNumPorts> next_id{};
  while (true) {
    bool left = state->in_flight > 0;
    for (int p = 0; p < kNumPorts; p++) {
      std::deque<MonitorStep>& q = queues[size_t(p)];
      if (q.empty()) continue;
      left = true;
      if (h.ports[size_t(p)]->busy() >= 6) continue;
      const MonitorStep s = q.front();
      const bool sampled = is_sampled(h, s.line);
      const uint64_t key = set_key(s.line);
      if (sampled && state->busy_sets.count(key)) {
        held++;
        continue;
      }
      q.pop_front();
      const AxiBurst b = step_burst(h.env, s);
      const bool write = s.kind == MonitorStep::kFullWrite || s.kind == MonitorStep::kPartialWrite ||
                         s.kind == MonitorStep::kExclusiveWrite;
      const bool lock = s.kind == MonitorStep::kExclusiveRead || s.kind == MonitorStep::kExclusiveWrite;
      // exclusive reads use ID 14 and exclusive writes ID 15, so every exclusive write fails;
      // the rest rotate over 0 to 13
      const int id = lock ? 14 + (s.kind == MonitorStep::kExclusiveWrite) : next_id[size_t(p)]++ % 14;
      TxnPtr t = write ? h.make_write(p, id, s.partition, b, lock) : h.make_read(p, id, s.partition, b, lock);
      if (write) h.fill_write(*t, s.kind == MonitorStep::kPartialWrite);
      state->in_flight++;
      if (sampled) state->busy_sets.insert(key);
      t->on_done = [state, key, sampled](AxiTxn&) {
        state->in_flight--;
        if (sampled) state->busy_sets.erase(key);
      };
      // the issue order of a sampled set is its serialization order
      if (s.partition < h.build.num_partitions) h.model->monitors().observe(s.partition, s.line);
      h.issue(t);
      issued++;
    }
    if (!left) break;
    if (h.hung()) return false;
    if (h.env.cycle - start > limit) {
      h.env.fail("ordered monitor traffic: not done after %" PRIu64 " cycles (%d in flight)", limit, state->in_flight);
      return false;
    }
    h.tick();
  }
  if (stats) {
    stats->issued += issued;
    stats->held += held;
    stats->cycles += h.env.cycle - start;
  }
  return h.drain();
}

// every slot's 17 counters through the APB, after a few hundred idle cycles
int check_monitor_counters(Harness& h, const char* what) {
  h.quiesce(300);
  int wrong = 0;
  std::string first;
  uint64_t events = 0;
  for (int s = 0; s < 8; s++) {
    for (int k = 0; k < 17; k++) {
      const uint32_t seen = h.reg_read(SBK_UMON_CNT_OFFSET(s, k));
      const uint32_t want = h.model->monitors().counter(s, k);
      events += want;
      if (seen != want) {
        if (wrong < 12)
          h.env.fail("%s: UMON_CNT[%d][%d] = %u, model %u", what, s, k, seen, want);
        wrong++;
      }
    }
  }
  printf("%s: 136 monitor counters read, %d differ from the model (model total %" PRIu64 ")\n", what, wrong, events);
  return wrong;
}

uint64_t slot_hits(const Harness& h, int slot) {
  uint64_t n = 0;
  for (int k = 0; k < 16; k++) n += h.model->monitors().counter(slot, k);
  return n;
}

// waits for IRQ_STATUS.EPOCH, then clears it; returns the cycle it was seen
uint64_t wait_epoch(Harness& h, uint64_t limit) {
  const uint64_t start = h.env.cycle;
  while (h.env.cycle - start < limit && !h.hung()) {
    if (h.reg_read(SBK_IRQ_STATUS_OFFSET) & SBK_IRQ_STATUS_EPOCH_MASK) {
      const uint64_t at = h.env.cycle;
      h.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
      return at;
    }
    h.run(16);
  }
  h.env.fail("no epoch end within %" PRIu64 " cycles", limit);
  return 0;
}

namespace {

// random steps over sampled and unsampled sets, with tag pools per partition that give hits at
// every rank, misses, and partial-tag aliases
std::vector<MonitorStep> random_steps(Harness& h, const std::vector<int>& partitions, int count, uint64_t tag_base) {
  std::vector<MonitorStep> out;
  const std::vector<int> sets = sampled_sets(h);
  const uint64_t tag_max = (uint64_t(1) << (34 - 8 - (h.build.num_banks == 4 ? 2 : h.build.num_banks == 2 ? 1 : 0))) - 1;
  std::vector<std::vector<uint64_t>> pools;
  for (size_t i = 0; i < partitions.size(); i++) {
    static const int sizes[] = {3, 6, 12, 18, 24};
    std::vector<uint64_t> pool;
    const int n = sizes[(i + size_t(tag_base)) % 5];
    for (int t = 0; t < n; t++) pool.push_back(tag_base + 0x100 * uint64_t(i) + uint64_t(t));
    // tag b ^ 0x10001 folds to the same partial tag as b, and a high tag
    pool.push_back(pool[0] ^ 0x10001);
    pool.push_back(tag_max - uint64_t(i));
    pools.push_back(pool);
  }
  for (int n = 0; n < count; n++) {
    const size_t pi = size_t(h.env.rand_range(0, partitions.size() - 1));
    MonitorStep s;
    s.port = int(h.env.rand_range(0, kNumPorts - 1));
    s.partition = partitions[pi];
    const int bank = int(h.env.rand_range(0, uint64_t(h.build.num_banks - 1)));
    // a few sampled sets carry most of the traffic so that directories fill
    int set = sets[size_t(h.env.rand_range(0, std::min<uint64_t>(3, sets.size() - 1)))];
    if (h.env.chance(0.3)) set = sets[size_t(h.env.rand_range(0, sets.size() - 1))];
    if (h.env.chance(0.25)) set = set + 1 + int(h.env.rand_range(0, 2));
    const std::vector<uint64_t>& pool = pools[pi];
    // mostly recent tags, so that low ranks hit often
    const size_t reach = h.env.chance(0.5) ? std::min<size_t>(4, pool.size()) : pool.size();
    s.line = h.line_in(bank, set & 255, pool[size_t(h.env.rand_range(0, reach - 1))]);
    const int r = int(h.env.rand_range(0, 99));
    s.kind = r < 40 ? MonitorStep::kRead
             : r < 55 ? MonitorStep::kFullWrite
             : r < 70 ? MonitorStep::kPartialWrite
             : r < 82 ? MonitorStep::kNarrowRead
             : r < 88 ? MonitorStep::kWrapRead
             : r < 94 ? MonitorStep::kExclusiveRead
                      : MonitorStep::kExclusiveWrite;
    out.push_back(s);
  }
  return out;
}

void expect_counters_zero(Harness& h, const char* what) {
  int nonzero = 0;
  for (int s = 0; s < 8; s++)
    for (int k = 0; k < 17; k++)
      if (h.reg_read(SBK_UMON_CNT_OFFSET(s, k))) nonzero++;
  if (nonzero) h.env.fail("%s: %d monitor counters are not 0", what, nonzero);
}

}  // namespace

// every slot's counters predicted exactly under mixed traffic on five ports; then an epoch end
// halves them, a rebind clears one slot, and more traffic follows
static void test_umon_counters(Harness& h) {
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  const int parts = h.build.num_partitions;
  expect_counters_zero(h, "after reset");

  // slot 2 repeats partition 1 and sees nothing, slot 3 is disabled, slot 6 may be out of range
  bind_slot(h, 0, true, 1);
  bind_slot(h, 1, true, 2);
  bind_slot(h, 2, true, 1);
  bind_slot(h, 3, false, 3);
  bind_slot(h, 4, true, 4);
  bind_slot(h, 5, true, 0);
  bind_slot(h, 6, true, parts == 16 ? 15 : 9);
  bind_slot(h, 7, true, 5);
  h.run(50);

  // partitions bound, unbound (3, 6) and out of range where the build has 8
  std::vector<int> users{0, 1, 2, 3, 4, 5, 6, parts == 16 ? 15 : 9};
  OrderedStats st;
  run_ordered(h, random_steps(h, users, 3000, 0x40), 2000000, &st);
  printf("ordered traffic: %" PRIu64 " requests in %" PRIu64 " cycles, %" PRIu64 " holds for a busy sampled set\n",
         st.issued, st.cycles, st.held);
  const uint64_t since_init = h.env.cycle - h.init_done_cycle();
  if (since_init > 900000)
    h.env.fail("traffic ran %" PRIu64 " cycles, so the first epoch end (1,048,576) may fall in it", since_init);
  check_monitor_counters(h, "first epoch");
  for (int k = 0; k < 17; k++)
    if (h.model->monitors().counter(2, k) || h.model->monitors().counter(3, k)) h.env.fail("model: slot 2 or 3 counted");
  if (slot_hits(h, 0) == 0 || h.model->monitors().counter(0, 16) == 0) h.env.fail("slot 0 saw no hit or no miss");

  // an epoch end halves every counter
  h.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
  h.reg_write(SBK_EPOCH_LEN_OFFSET, 0);
  const uint64_t first_end = wait_epoch(h, 80000);
  h.model->epoch_end();
  h.reg_write(SBK_EPOCH_LEN_OFFSET, 0x100000);
  check_monitor_counters(h, "after the epoch end");
  // entries at and above NUM_PARTITIONS read 0
  for (int p = 0; p < 16; p++) {
    const uint32_t m = h.reg_read(SBK_MASK_ACTIVE_OFFSET(p));
    const uint32_t want = p < h.build.num_partitions ? h.model->active_mask(p) : 0u;
    if (m != want) h.env.fail("MASK_ACTIVE[%d] 0x%04x changed with the engine off", p, m);
  }

  // a rebind clears the slot and keeps its directory
  bind_slot(h, 7, true, 6);
  bind_slot(h, 2, true, 3);
  bind_slot(h, 3, true, 2);
  h.run(50);
  check_monitor_counters(h, "after the rebind");
  run_ordered(h, random_steps(h, users, 2000, 0x80), 2000000, &st);
  check_monitor_counters(h, "second epoch");

  // a length below the running count ends the epoch in the next cycle
  if (first_end) {
    const uint64_t run_to = first_end + 70000;
    if (h.env.cycle < run_to) h.run(run_to - h.env.cycle);
    // the irq_epoch pin shows the cycle; the APB write completes in the cycle before `written`
    h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
    h.reg_write(SBK_EPOCH_LEN_OFFSET, kShortEpoch);
    const uint64_t written = h.env.cycle;
    while (!h.dut()->irq_epoch && h.env.cycle - written < 1000 && !h.hung()) h.tick();
    const uint64_t rise = h.env.cycle;
    h.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
    h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0);
    h.model->epoch_end();
    printf("EPOCH_LEN written %" PRIu64 " cycles into the epoch: irq_epoch high %" PRIu64 " cycles after the write\n",
           written - first_end, rise - written);
    if (rise - written > 8)
      h.env.fail("EPOCH_LEN below the running count: irq_epoch rose %" PRIu64 " cycles after the write", rise - written);
    check_monitor_counters(h, "after the shortened epoch");
  }
  h.quiesce();
}
SBK_TEST("top_umon_counters", test_umon_counters);

// DR-7: a partition that uses one bank only still sees its reuse, in every bank
static void test_dr7(Harness& h) {
  h.model->set_sampled_sets(h.build.umon_sampled_sets);
  const int banks = h.build.num_banks;
  for (int b = 0; b < banks; b++) bind_slot(h, b, true, b + 1);
  h.run(50);
  const std::vector<int> sets = sampled_sets(h);
  std::vector<MonitorStep> steps;
  // six tags per sampled set in turn: every access after the first round hits at rank 5
  for (int round = 0; round < 4; round++)
    for (int t = 0; t < 6; t++)
      for (int b = 0; b < banks; b++)
        for (int set : sets) {
          MonitorStep s;
          // one port per set keeps the order of its six tags
          s.port = int((set / 8 + b) % kNumPorts);
          s.partition = b + 1;
          s.line = h.line_in(b, set, 0x300 + uint64_t(t));
          s.kind = MonitorStep::kRead;
          steps.push_back(s);
        }
  run_ordered(h, steps, 2000000, nullptr);
  check_monitor_counters(h, "DR-7");
  const uint64_t per_bank = sets.size();
  for (int b = 0; b < banks; b++) {
    const uint64_t c6 = h.model->monitors().counter(b, 5);
    if (c6 != 3 * 6 * per_bank || h.model->monitors().counter(b, 16) != 6 * per_bank)
      h.env.fail("DR-7 model: bank %d slot has C6 %" PRIu64 " and %u misses", b, c6, h.model->monitors().counter(b, 16));
    const uint32_t seen = h.reg_read(SBK_UMON_CNT_OFFSET(b, 5));
    printf("DR-7: partition %d uses bank %d only, %zu sampled sets there, C6 reads %u\n", b + 1, b, sets.size(), seen);
    if (seen == 0) h.env.fail("DR-7: partition %d, which uses bank %d only, shows no utility", b + 1, b);
  }
  h.quiesce();
}
SBK_TEST("top_dr7_sampling_all_banks", test_dr7);

}  // namespace sbk
