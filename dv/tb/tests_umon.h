#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"

namespace sbk {

// one single-line request of the monitor tests
struct MonitorStep {
  enum Kind { kRead, kFullWrite, kPartialWrite, kNarrowRead, kWrapRead, kExclusiveRead, kExclusiveWrite };
  int port = 0;
  int partition = 0;
  uint64_t line = 0;
  Kind kind = kRead;
};

struct OrderedStats {
  uint64_t issued = 0;
  uint64_t held = 0;
  uint64_t cycles = 0;
};

std::vector<int> sampled_sets(const Harness& h);
bool is_sampled(const Harness& h, uint64_t line);
// UMON_BIND[slot] and the model
void bind_slot(Harness& h, int slot, bool enable, int partition);
// issues the steps on their ports, one request at a time per sampled set, and applies each
// request to the model's monitors when it is issued
bool run_ordered(Harness& h, const std::vector<MonitorStep>& steps, uint64_t limit, OrderedStats* stats);
int check_monitor_counters(Harness& h, const char* what);
uint64_t slot_hits(const Harness& h, int slot);
uint64_t wait_epoch(Harness& h, uint64_t limit);

}  // namespace sbk
