#pragma once

#include <array>
#include <cinttypes>
#include <cstdint>
#include <vector>

#include "test_util.h"

namespace sbk {

inline uint32_t pf_cfg_value(int min_level, int max_level, int mshr_max) {
  return uint32_t(min_level) | (uint32_t(max_level) << 4) | (uint32_t(mshr_max) << 8);
}

inline uint32_t pf_ctrl_value(bool enable, int reserve, int high, int low) {
  return uint32_t(enable) | (uint32_t(reserve) << 8) | (uint32_t(high) << 16) | (uint32_t(low) << 24);
}

// PF_CFG and PF_CTRL in the block and the model
inline void pf_config(Harness& h, int partition, int min_level, int max_level, int mshr_max) {
  const uint32_t v = pf_cfg_value(min_level, max_level, mshr_max);
  h.reg_write(SBK_PF_CFG_OFFSET(partition), v);
  h.pf->write_cfg(partition, v);
}

inline void pf_control(Harness& h, uint32_t value) {
  h.reg_write(SBK_PF_CTRL_OFFSET, value);
  h.pf->write_ctrl(value);
}

// the partitions of parts prefetching at a fixed level, and model order with prefetching on
inline void pf_everywhere(Harness& h, int level, uint32_t parts = 0xFFFFu) {
  for (int p = 0; p < h.build.num_partitions; p++)
    if ((parts >> p) & 1) pf_config(h, p, level, level, 4);
  h.prefetch_order = true;
}

inline int pf_level_of(uint32_t level_reg, int partition) { return int((level_reg >> (4 * (partition % 8))) & 7); }

inline int pf_read_level(Harness& h, int partition) {
  return pf_level_of(h.reg_read(SBK_PF_LEVEL_OFFSET(partition / 8)), partition);
}

// the counters of every partition with the harness's demand counts and the downstream reads
struct PrefetchCounts {
  std::array<uint32_t, 16> hit{}, miss{}, issued{}, useful{};
  std::array<uint64_t, 16> demand{};
  uint64_t fills = 0;
  uint64_t cycle = 0;
};

inline PrefetchCounts pf_snapshot(Harness& h, bool registers) {
  PrefetchCounts c;
  c.demand = h.demand_lines;
  c.fills = h.mem->ar_count;
  c.cycle = h.env.cycle;
  if (!registers) return c;
  for (int p = 0; p < h.build.num_partitions; p++) {
    c.hit[size_t(p)] = h.reg_read(SBK_HIT_OFFSET(p));
    c.miss[size_t(p)] = h.reg_read(SBK_MISS_OFFSET(p));
    c.issued[size_t(p)] = h.reg_read(SBK_PF_ISSUED_OFFSET(p));
    c.useful[size_t(p)] = h.reg_read(SBK_PF_USEFUL_OFFSET(p));
  }
  return c;
}

// CNT_CLEAR on a quiet block; the returned point starts the window of pf_check_counts
inline PrefetchCounts pf_clear(Harness& h) {
  h.quiesce();
  h.reg_write(SBK_CNT_CLEAR_OFFSET, 1);
  h.model->clear_counters();
  h.run(4);
  return pf_snapshot(h, false);
}

// After the traffic has drained, against the window that pf_clear started: HIT + MISS of each
// partition equals its line requests, PF_USEFUL never exceeds PF_ISSUED, the prefetches issued
// are at most the downstream reads, every downstream read is a demand miss or a prefetch (unless
// engines send fills of their own), and a partition in off_mask issued nothing.
inline bool pf_check_counts(Harness& h, const PrefetchCounts& start, uint32_t off_mask, const char* what,
                            bool engine_fills = false, PrefetchCounts* out = nullptr) {
  h.quiesce();
  h.run(32);
  const PrefetchCounts now = pf_snapshot(h, true);
  if (out) *out = now;
  bool ok = true;
  uint64_t issued = 0, miss = 0, demand = 0;
  for (int p = 0; p < h.build.num_partitions; p++) demand += now.demand[size_t(p)] - start.demand[size_t(p)];
  for (int p = 0; p < h.build.num_partitions; p++) {
    const size_t i = size_t(p);
    const uint32_t lines = uint32_t(now.demand[i] - start.demand[i]);
    if (uint32_t(now.hit[i] + now.miss[i]) != lines) {
      h.env.fail("%s: HIT[%d] + MISS[%d] = %u + %u, but the partition made %u line requests", what, p, p, now.hit[i],
                 now.miss[i], lines);
      ok = false;
    }
    if (now.useful[i] > now.issued[i]) {
      h.env.fail("%s: PF_USEFUL[%d] %u exceeds PF_ISSUED[%d] %u", what, p, now.useful[i], p, now.issued[i]);
      ok = false;
    }
    if (now.useful[i] > demand) {
      h.env.fail("%s: PF_USEFUL[%d] %u exceeds the %" PRIu64 " line requests of all partitions", what, p,
                 now.useful[i], demand);
      ok = false;
    }
    if (((off_mask >> p) & 1) && now.issued[i]) {
      h.env.fail("%s: PF_ISSUED[%d] is %u for a partition that may not prefetch", what, p, now.issued[i]);
      ok = false;
    }
    issued += now.issued[i];
    miss += now.miss[i];
  }
  const uint64_t fills = now.fills - start.fills;
  if (issued > fills) {
    h.env.fail("%s: %" PRIu64 " prefetches issued but only %" PRIu64 " downstream reads", what, issued, fills);
    ok = false;
  }
  if (!engine_fills && fills > miss + issued) {
    h.env.fail("%s: %" PRIu64 " downstream reads, more than the %" PRIu64 " misses and %" PRIu64 " prefetches", what,
               fills, miss, issued);
    ok = false;
  }
  printf("%s: %" PRIu64 " line requests, %" PRIu64 " misses, %" PRIu64 " prefetches issued, %" PRIu64
         " downstream reads\n",
         what, demand, miss, issued, fills);
  return ok;
}

// the first downstream read of each line since mark, by cycle of its handshake
inline std::unordered_map<uint64_t, uint64_t> first_fills(const Harness& h, size_t mark) {
  std::unordered_map<uint64_t, uint64_t> out;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind == DownEvent::kRead && !out.count(e.line)) out[e.line] = e.cycle;
  }
  return out;
}

// epoch ends seen on irq_epoch, with IRQ_ENABLE.EPOCH set by the test
class EpochWatch {
 public:
  void sample(Vsbk_llc* d, uint64_t now) {
    if (d->irq_epoch && !level_) ends.push_back(now);
    level_ = d->irq_epoch;
  }
  std::vector<uint64_t> ends;

 private:
  bool level_ = false;
};

}  // namespace sbk
