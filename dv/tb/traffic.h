#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "harness.h"

namespace sbk {

struct TrafficMix {
  std::vector<uint64_t> lines;  // lines a burst starts in
  std::vector<int> partitions{0};
  double write_share = 0.5;
  double incr = 0.6;
  double wrap = 0.2;  // the rest is fixed
  double narrow = 0.4;
  double unaligned = 0.5;
  double long_incr = 0.03;  // INCR up to 256 beats
  int short_len = 8;
  double sparse_strobes = 0.3;
  // share of writes sent with every strobe clear; at 0 no random number is drawn for it, so the
  // traffic of a seed stays as it was
  double zero_strobes = 0.0;
  int ids = 13;  // IDs 0..ids-1; the top IDs stay free for exclusive pairs
  double exclusive_pair = 0.0;
  std::vector<uint64_t> exclusive_lines;  // one per (port, pair ID), touched by nothing else
  double exclusive_shared = 0.0;  // exclusive accesses to shared lines, any outcome allowed
  bool within_line = false;       // every burst stays inside its start line
};

AxiBurst random_burst(Env& env, const TrafficMix& mix);

// keeps every port fed from its mix until each has issued count transactions
class TrafficRunner {
 public:
  TrafficRunner(Harness& h, std::vector<TrafficMix> mixes) : h_(h), mixes_(std::move(mixes)) {}
  void start(int count_per_port);
  void step();  // call once a cycle
  bool finished() const;
  bool run(uint64_t limit);
  std::function<void()> every_cycle;
  // applied to every random burst before it is issued
  std::function<void(AxiBurst&)> shape;
  uint64_t exclusive_ok = 0;
  uint64_t exclusive_failed = 0;
  uint64_t exclusive_shared_ok = 0;
  uint64_t issued = 0;
  uint64_t zero_strobe_writes = 0;

 private:
  void exclusive_pair(int port);
  Harness& h_;
  std::vector<TrafficMix> mixes_;
  std::vector<int> left_;
  std::vector<std::array<bool, 16>> pair_busy_;
};

std::vector<uint64_t> lines_in_sets(const Harness& h, const std::vector<int>& sets, uint64_t tag_base, int tags);

}  // namespace sbk
