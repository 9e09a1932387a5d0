#include <cinttypes>

#include "test_util.h"

namespace sbk {

namespace {

constexpr int kPrefetchPart = 3;
constexpr int kPlainPart = 0;

uint32_t pf_cfg(int min_level, int max_level, int mshr_max) {
  return uint32_t(min_level) << SBK_PF_CFG_MIN_LEVEL_SHIFT | uint32_t(max_level) << SBK_PF_CFG_MAX_LEVEL_SHIFT |
         uint32_t(mshr_max) << SBK_PF_CFG_MSHR_MAX_SHIFT;
}

int level_of(Harness& h, int part) {
  const uint32_t word = h.reg_read(SBK_PF_LEVEL_OFFSET(uint32_t(part / 8)));
  return int(word >> (4 * (part % 8))) & 7;
}

// one line read at a time, so the prefetcher can run ahead of the stream
void paced_reads(Harness& h, int port, int part, uint64_t first, int stride, int count) {
  for (int n = 0; n < count && !h.hung(); n++) {
    h.issue(h.make_read(port, n % 8, part, line_burst(first + uint64_t(n * stride))));
    h.run_until([&] { return h.outstanding() == 0; }, 20000, "paced stride read");
  }
}

}  // namespace

// Prefetching on for one partition under stride streams of reads and writes, checked by the
// scoreboard, with a second partition left at level 0. The reference model does not predict
// prefetches, so the test runs in free order and checks only what the specification fixes
// without it: the data, prefetches issued for the enabled partition, none for the other, and no
// more useful prefetches than issued ones.
static void test_pf_smoke(Harness& h) {
  h.expect_reg(SBK_PF_CTRL_OFFSET, SBK_PF_CTRL_RESET, "PF_CTRL after reset");
  h.expect_reg(SBK_PF_CFG_OFFSET(kPrefetchPart), SBK_PF_CFG_RESET, "PF_CFG after reset");
  h.expect_reg(SBK_PF_ISSUED_OFFSET(kPrefetchPart), 0, "PF_ISSUED after reset");
  expect(h, level_of(h, kPrefetchPart) == 0, "pf smoke: level not 0 after reset");

  // A MIN_LEVEL of 2 holds the level at 2 or more from the write on, so the stream prefetches
  // without waiting for an epoch end.
  const uint32_t cfg = pf_cfg(2, 4, 4);
  h.reg_write(SBK_PF_CFG_OFFSET(kPrefetchPart), cfg);
  h.expect_reg(SBK_PF_CFG_OFFSET(kPrefetchPart), cfg, "PF_CFG written");
  const int level = level_of(h, kPrefetchPart);
  expect(h, level >= 2 && level <= 4, "pf smoke: the level is outside PF_CFG after the write");

  // ascending unit stride over three pages, descending stride 3, and unit stride at level 0
  const uint64_t page = 64;
  paced_reads(h, 0, kPrefetchPart, 0x1230 * page, 1, int(3 * page));
  paced_reads(h, 1, kPrefetchPart, 0x2460 * page + page - 1, -3, 40);
  paced_reads(h, 2, kPlainPart, 0x3690 * page, 1, int(page));

  // full-line writes of a stride-2 stream, then the same lines read back in a burst of requests
  std::vector<TxnPtr> txns;
  for (int n = 0; n < 48 && !h.hung(); n++) {
    txns.push_back(h.make_write(3, n % 8, kPrefetchPart, line_burst(0x48C0 * page + uint64_t(2 * n))));
    h.issue(txns.back());
  }
  h.drain();
  for (int n = 0; n < 48 && !h.hung(); n++) {
    txns.push_back(h.make_read(4, n % 8, kPrefetchPart, line_burst(0x48C0 * page + uint64_t(2 * n))));
    h.issue(txns.back());
  }
  h.drain();
  expect(h, all_done(txns), "pf smoke: a write or read of the write stream did not complete");
  h.quiesce();

  const uint32_t issued = h.reg_read(SBK_PF_ISSUED_OFFSET(kPrefetchPart));
  const uint32_t useful = h.reg_read(SBK_PF_USEFUL_OFFSET(kPrefetchPart));
  const uint32_t plain_issued = h.reg_read(SBK_PF_ISSUED_OFFSET(kPlainPart));
  const uint32_t plain_useful = h.reg_read(SBK_PF_USEFUL_OFFSET(kPlainPart));
  printf("pf smoke: partition %d at level %d issued %u prefetches, %u useful; partition %d issued %u, %u useful\n",
         kPrefetchPart, level_of(h, kPrefetchPart), issued, useful, kPlainPart, plain_issued, plain_useful);
  expect(h, issued > 0, "pf smoke: PF_ISSUED of the prefetching partition is 0");
  expect(h, useful <= issued, "pf smoke: PF_USEFUL exceeds PF_ISSUED");
  expect(h, plain_issued == 0 && plain_useful == 0, "pf smoke: a partition at level 0 counted prefetches");

  // CNT_CLEAR clears both counters, here read once they have settled (see top_pf_clear_timing)
  h.reg_write(SBK_CNT_CLEAR_OFFSET, 1);
  h.run(8);
  h.expect_reg(SBK_PF_ISSUED_OFFSET(kPrefetchPart), 0, "PF_ISSUED after CNT_CLEAR");
  h.expect_reg(SBK_PF_USEFUL_OFFSET(kPrefetchPart), 0, "PF_USEFUL after CNT_CLEAR");
}
SBK_TEST("top_pf_smoke", test_pf_smoke);

// PF_ISSUED and PF_USEFUL are cleared by CNT_CLEAR with the timing of HIT, MISS and WB, and a
// write takes effect in the cycle after its access phase, so a read right behind the CNT_CLEAR
// write reads 0 from every one of these counters. The harness starts that read's setup phase in
// the cycle after the write's access phase.
static void test_pf_clear_timing(Harness& h) {
  h.reg_write(SBK_PF_CFG_OFFSET(kPrefetchPart), pf_cfg(2, 4, 4));
  const struct {
    uint32_t offset;
    const char* name;
  } reads[] = {{SBK_PF_ISSUED_OFFSET(kPrefetchPart), "PF_ISSUED"},
               {SBK_PF_USEFUL_OFFSET(kPrefetchPart), "PF_USEFUL"},
               {SBK_HIT_OFFSET(kPrefetchPart), "HIT"}};
  uint64_t first = 0x1230 * 64;
  for (const auto& r : reads) {
    paced_reads(h, 0, kPrefetchPart, first, 1, 64);
    first += 4 * 64;
    h.quiesce();
    const uint32_t before = h.reg_read(r.offset);
    h.reg_write(SBK_CNT_CLEAR_OFFSET, 1);
    const uint32_t after = h.reg_read(r.offset);
    printf("pf clear timing: %s reads %u before CNT_CLEAR and %u right after it\n", r.name, before, after);
    if (before == 0) h.env.fail("%s is 0 before CNT_CLEAR, so the clear is not seen", r.name);
    if (after != 0) h.env.fail("%s reads %u right after CNT_CLEAR", r.name, after);
  }
}
SBK_TEST("top_pf_clear_timing", test_pf_clear_timing);

}  // namespace sbk
