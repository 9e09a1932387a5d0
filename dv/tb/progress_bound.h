#ifndef SBK_PROGRESS_BOUND_H
#define SBK_PROGRESS_BOUND_H

#include <algorithm>
#include <cstdint>

#include "harness.h"

namespace sbk {

// fixed sizes of the interface specification
constexpr uint64_t kEvictEntries = 16;
constexpr uint64_t kBeatsPerLine = 4;
constexpr uint64_t kMaxTargets = 8;
constexpr uint64_t kHitLatency = 8;
// round-robin sources of a bank (the ports and the engine input), and the sources of the
// eviction buffer's order (those and the fill passes)
constexpr uint64_t kSources = kNumPorts + 1;
constexpr uint64_t kBufferSources = kNumPorts + 2;

// Bound on the wait of a burst of `units` line requests (its own and those of the bursts of its
// port open when it was accepted), from the build, the weight sum W and the longest memory answer
// M (interface specification, section Fairness and progress).
inline uint64_t wait_bound(int num_banks, int mshrs, uint64_t weight_sum, uint64_t memory, uint64_t units) {
  const uint64_t banks = uint64_t(num_banks), k = uint64_t(mshrs);
  const uint64_t round = 4 * (weight_sum + k + 2);
  const uint64_t trip = round + 8;
  const uint64_t entry_free = kEvictEntries * kBeatsPerLine + memory + kMaxTargets;
  const uint64_t tenure = entry_free + 2 * trip;
  const uint64_t buffer_wait = kBufferSources * banks * tenure;
  const uint64_t fill = k * (buffer_wait + trip);
  const uint64_t miss = 2 * memory + banks * k + fill + kMaxTargets + trip;
  const uint64_t alloc_wait = 2 * kSources * (miss + trip);
  const uint64_t unit = 2 * trip + std::max(alloc_wait, buffer_wait) + 2 * miss + kBeatsPerLine;
  const uint64_t line = kHitLatency + round;
  return line + units * unit;
}

// sum of the six round-robin weights of a WEIGHT value, a weight of 0 counting 1
inline uint64_t weight_sum_of(uint32_t weights) {
  uint64_t sum = 0;
  for (int s = 0; s < int(kSources); s++) sum += std::max(1u, (weights >> (4 * s)) & 0xF);
  return sum;
}

// Fills of its bank that may be sent after a burst's AR or AW handshake and ahead of its own fill:
// the grants of one round to the other round-robin sources while its request reaches the bank,
// the units that the sources ahead of it in the wait order take (S_A - 1), and one fill allocated
// before the handshake but sent after it.
inline uint64_t overtake_bound(uint64_t weight_sum, uint64_t own_weight) {
  return weight_sum - own_weight + kSources - 1 + 1;
}

}  // namespace sbk

#endif
