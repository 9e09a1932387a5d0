#include "harness.h"

// The build's parameters are read in this file alone, so that every other file of the harness
// compiles to the same object at every build and the compiler cache can hand it on.
#ifndef SBK_NUM_BANKS
#define SBK_NUM_BANKS 4
#endif
#ifndef SBK_NUM_WAYS
#define SBK_NUM_WAYS 16
#endif
#ifndef SBK_SETS_PER_BANK
#define SBK_SETS_PER_BANK 256
#endif
#ifndef SBK_MSHRS_PER_BANK
#define SBK_MSHRS_PER_BANK 16
#endif
#ifndef SBK_UMON_SAMPLED_SETS
#define SBK_UMON_SAMPLED_SETS 32
#endif
#ifndef SBK_NUM_PARTITIONS
#define SBK_NUM_PARTITIONS 16
#endif
#ifndef SBK_PF_STREAMS
#define SBK_PF_STREAMS 8
#endif

namespace sbk {

Build compiled_build() {
  Build build;
  build.num_banks = SBK_NUM_BANKS;
  build.num_ways = SBK_NUM_WAYS;
  build.sets_per_bank = SBK_SETS_PER_BANK;
  build.mshrs_per_bank = SBK_MSHRS_PER_BANK;
  build.umon_sampled_sets = SBK_UMON_SAMPLED_SETS;
  build.num_partitions = SBK_NUM_PARTITIONS;
  build.pf_streams = SBK_PF_STREAMS;
  return build;
}

}  // namespace sbk
