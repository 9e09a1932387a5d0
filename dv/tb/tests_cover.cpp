#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

constexpr uint32_t kWeightShift[kNumPorts + 1] = {
    SBK_WEIGHT_PORT0_SHIFT, SBK_WEIGHT_PORT1_SHIFT, SBK_WEIGHT_PORT2_SHIFT,
    SBK_WEIGHT_PORT3_SHIFT, SBK_WEIGHT_PORT4_SHIFT, SBK_WEIGHT_ENGINE_SHIFT};

void set_weights(Harness& h, uint32_t weight) {
  uint32_t word = 0;
  for (uint32_t shift : kWeightShift) word |= weight << shift;
  h.reg_write(SBK_WEIGHT_OFFSET, word);
  const uint32_t got = h.reg_read(SBK_WEIGHT_OFFSET);
  if (got != word) h.env.fail("WEIGHT reads %08x after %08x was written", got, word);
}

// Random traffic on every port, with long bursts that queue many line requests per bank, and
// cleans over a long range that keep the engine input of every bank busy.
void weight_traffic(Harness& h, uint64_t tag_base) {
  std::vector<int> sets;
  for (int s = 0; s < 8; s++) sets.push_back(s * 5 + 1);
  const std::vector<uint64_t> pool = lines_in_sets(h, sets, tag_base, 4);
  std::vector<TrafficMix> mixes(kNumPorts);
  for (auto& mix : mixes) {
    mix.lines = pool;
    mix.write_share = 0.4;
    mix.long_incr = 0.3;
  }
  TrafficRunner runner(h, mixes);
  runner.start(600);
  uint64_t next = h.env.cycle + 200;
  int cleans = 0;
  bool maint_busy = true;
  runner.every_cycle = [&] {
    if (h.env.cycle < next || !h.apb->idle()) return;
    next = h.env.cycle + 1500;
    h.reg_read_async(SBK_STATUS_OFFSET, [&](uint32_t v, bool, uint64_t) { maint_busy = v & SBK_STATUS_MAINT_BUSY_MASK; });
    if (maint_busy && cleans > 0) return;
    const uint64_t first = pool[h.env.rng() % pool.size()];
    h.reg_write_async(SBK_MAINT_START_LO_OFFSET, uint32_t(byte_addr(first)));
    h.reg_write_async(SBK_MAINT_START_HI_OFFSET, uint32_t(byte_addr(first) >> 32));
    h.reg_write_async(SBK_MAINT_END_LO_OFFSET, uint32_t(line_end(first + 1024)));
    h.reg_write_async(SBK_MAINT_END_HI_OFFSET, uint32_t(line_end(first + 1024) >> 32));
    h.reg_write_async(SBK_MAINT_CMD_OFFSET, uint32_t(SBK_MAINT_CMD_OP_CLEAN));
    maint_busy = true;
    cleans++;
  };
  if (!runner.run(4000000)) h.env.fail("traffic did not finish");
  h.wait_done(SBK_MAINT_STATUS_OFFSET, 400000, "last clean");
  printf("weights %08x: %llu bursts, %d cleans\n", h.reg_read(SBK_WEIGHT_OFFSET),
         (unsigned long long)runner.issued, cleans);
  if (cleans < 2) h.env.fail("only %d cleans were sent under traffic", cleans);

  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < pool.size(); i++) reads.push_back(h.make_read(int(i % kNumPorts), 2, 0, line_burst(pool[i])));
  run_concurrent(h, reads);
}

// every arbiter weight at 0, which acts as 1, then at 15
void cover_weights(Harness& h) {
  set_weights(h, 0);
  weight_traffic(h, 0x3000);
  set_weights(h, 15);
  weight_traffic(h, 0x3100);
}

}  // namespace

SBK_TEST("top_cover_weights", cover_weights);

}  // namespace sbk
