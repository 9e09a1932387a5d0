#include <cinttypes>

#include "Vsbk_llc.h"
#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

// OCC, HIT, MISS and WB predicted by the model in sequences whose order the test fixes
void counters(Harness& h) {
  const uint32_t all = (1u << h.build.num_ways) - 1;
  set_masks(h, {{1, 0x00F0 & all}, {2, 0x000F & all}, {3, 0}, {4, 0xF000 & all}});
  h.check_counters("after reset");

  // misses, hits, partial and full write misses, bursts over several lines
  for (int p = 0; p < 3; p++) {
    for (int t = 0; t < 4; t++) {
      const uint64_t line = h.line_in(t % h.build.num_banks, 10 + p, 0x10 + uint64_t(t));
      h.exact_line_read(p, 1, p, line);
      h.exact_line_write(p, 2, p, line, 0x00000000FFFF0000ull);
      h.exact_line_read((p + 1) % 5, 3, (p + 1) % 3, line);
    }
    h.exact_line_write(p, 2, p, h.line_in(0, 14 + p, 0x20), ~0ull);
    exact_write_random(h, p, 4, p, burst_at(byte_addr(h.line_in(0, 20 + p, 0x21)) + 40, 7, 4, kIncr), true);
    h.exact_read(p, 5, p, burst_at(byte_addr(h.line_in(1 % h.build.num_banks, 30, 0x22)) + 16, 15, 4, kWrap));
  }
  h.check_counters("misses and hits");

  // dirty evictions in a four-way mask
  for (int t = 0; t < 7; t++) h.exact_line_write(0, 1, 2, h.line_in(0, 40, 0x30 + uint64_t(t)), 0xFFull << (8 * (t % 8)));
  h.check_counters("evictions");

  // bypass writes and reads under an empty mask, a failed exclusive write
  h.exact_line_write(1, 1, 3, h.line_in(0, 41, 0x40), 0x0F);
  h.exact_line_read(1, 1, 3, h.line_in(0, 41, 0x41));
  exact_write_random(h, 2, 9, 0, burst_at(byte_addr(h.line_in(0, 10, 0x10)), 0, 3, kIncr), false, true);
  exact_write_random(h, 2, 9, 0, burst_at(byte_addr(h.line_in(0, 42, 0x42)), 0, 3, kIncr), false, true);
  h.check_counters("bypass and failed exclusive writes");

  // preloads: misses, a hit that changes the owner, a relocation with a dirty victim
  exact_preload(h, 4, byte_addr(h.line_in(0, 50, 0x50)), line_end(h.line_in(0, 51, 0x50)));
  exact_preload(h, 1, byte_addr(h.line_in(0, 10, 0x10)), line_end(h.line_in(0, 10, 0x10)));
  for (int t = 0; t < 4; t++) h.exact_line_write(0, 1, 4, h.line_in(1 % h.build.num_banks, 52, 0x60 + uint64_t(t)), ~0ull);
  const uint64_t moved = h.line_in(1 % h.build.num_banks, 52, 0x70);
  h.exact_line_write(0, 1, 2, moved, ~0ull);
  exact_preload(h, 4, byte_addr(moved), line_end(moved));
  h.check_counters("preloads");

  // maintenance: cleans count write-backs, invalidations lower the occupancy
  exact_maint(h, kClean, kRange, 0, 0, 0, 0, byte_addr(h.line_in(0, 40, 0x30)), line_end(h.line_in(0, 40, 0x36)));
  exact_maint(h, kInvalidate, kRange, 0, 0, 0, 0, byte_addr(h.line_in(0, 10, 0x10)), line_end(h.line_in(0, 13, 0x13)));
  const uint64_t sw = h.line_in(0, 14, 0x20);
  exact_maint(h, kCleanInvalidate, kSetWay, 0, 0, 14, h.model->find_way(sw));
  exact_maint(h, kCleanInvalidate, kPartition, 4, 0, 0, 0);
  h.check_counters("maintenance");

  h.reg_write(SBK_CNT_CLEAR_OFFSET, 1);
  h.model->clear_counters();
  h.check_counters("after CNT_CLEAR");
  h.exact_line_read(3, 1, 0, h.line_in(0, 60, 0x80));
  h.check_counters("after CNT_CLEAR and a miss");
}

struct IrqCheck {
  Harness& h;
  uint32_t expected = 0;

  int output(int bit) {
    Vsbk_llc* d = h.dut();
    return bit <= 4 ? d->irq_err : bit == 5 ? d->irq_epoch : d->irq_done;
  }

  // the source has set its bit; the outputs follow IRQ_ENABLE, and a 1 written clears the bit
  void source(int bit, uint32_t also, const char* name) {
    h.run(32);
    expected |= (1u << bit) | also;
    h.expect_reg(SBK_IRQ_STATUS_OFFSET, expected, name);
    h.run(2);
    if (h.dut()->irq_err || h.dut()->irq_epoch || h.dut()->irq_done)
      h.env.fail("%s: an interrupt output is high with IRQ_ENABLE 0", name);
    h.reg_write(SBK_IRQ_ENABLE_OFFSET, 1u << bit);
    h.expect_reg(SBK_IRQ_ENABLE_OFFSET, 1u << bit, name);
    h.run(2);
    for (int b : {0, 5, 6})
      if (output(b) != int(b == (bit <= 4 ? 0 : bit == 5 ? 5 : 6)))
        h.env.fail("%s: with IRQ_ENABLE bit %d the output of group %d is %d", name, bit, b, output(b));
    h.reg_write(SBK_IRQ_STATUS_OFFSET, ~expected & 0xFFu);
    h.expect_reg(SBK_IRQ_STATUS_OFFSET, expected, name);
    h.reg_write(SBK_IRQ_STATUS_OFFSET, expected);
    expected = 0;
    h.expect_reg(SBK_IRQ_STATUS_OFFSET, 0, name);
    h.run(2);
    if (output(bit)) h.env.fail("%s: the output stays high after the status bit was cleared", name);
    h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0);
  }
};

// every interrupt source: status set by its event, the outputs gated by IRQ_ENABLE, cleared by a 1
void irq_sources(Harness& h) {
  IrqCheck irq{h};
  h.reg_write(SBK_EPOCH_LEN_OFFSET, 0);
  const uint64_t epoch_start = h.init_done_cycle();
  h.expect_reg(SBK_IRQ_STATUS_OFFSET, 0, "after reset");

  const uint64_t a = h.line_in(0, 5, 0x10);
  h.exact_line_write(0, 1, 0, a, ~0ull);
  const int way = h.model->find_way(a);
  h.flip_data_bit(0, 5, way, 1, 7);
  h.exact_line_read(0, 2, 0, a);
  irq.source(SBK_IRQ_STATUS_ECC_CORR_SHIFT, 0, "ECC_CORR");

  h.flip_data_bit(0, 5, way, 6, 7);
  h.flip_data_bit(0, 5, way, 6, 8);
  h.errors.set_ecc_line(a);
  h.issue(h.make_read(0, 2, 0, line_burst(a)));
  h.quiesce();
  irq.source(SBK_IRQ_STATUS_ECC_UNCORR_SHIFT, 0, "ECC_UNCORR");

  const uint64_t b = h.line_in(0, 6, 0x11);
  h.errors.set_read_error(b, kSlvErr);
  h.exact_line_read(1, 3, 0, b);
  irq.source(SBK_IRQ_STATUS_DN_ERR_SHIFT, 0, "DN_ERR");

  // nine dirty lines with a poisoned word written back: the ninth finds the poison table full
  set_masks(h, {{5, 0x0001}});
  for (int i = 0; i < 9 && !h.hung(); i++) {
    const uint64_t x = h.line_in(0, 100 + i, 0x20), y = h.line_in(0, 100 + i, 0x21);
    h.exact_line_write(2, 4, 5, x, ~0ull);
    h.flip_data_bit(0, 100 + i, 0, 0, 3);
    h.flip_data_bit(0, 100 + i, 0, 0, 4);
    h.errors.set_ecc_line(x);
    h.issue(h.make_read(2, 5, 5, line_burst(y)));
    h.quiesce();
    if (i == 7) {
      h.run(32);
      if (h.reg_read(SBK_IRQ_STATUS_OFFSET) & SBK_IRQ_STATUS_FATAL_MASK)
        h.env.fail("IRQ_STATUS.FATAL set with eight lines in the poison table");
    }
  }
  irq.source(SBK_IRQ_STATUS_FATAL_SHIFT, SBK_IRQ_STATUS_ECC_UNCORR_MASK, "FATAL");

  if (h.build.num_partitions < 16) {
    h.exact_line_read(3, 6, h.build.num_partitions, h.line_in(0, 7, 0x12));
    irq.source(SBK_IRQ_STATUS_PART_ERR_SHIFT, 0, "PART_ERR");
  } else {
    printf("PART_ERR: every partition ID is valid at this build, checked by the p8 run\n");
  }

  h.lock_command(SBK_LOCK_CMD_CMD_SUSPEND, 0);
  irq.source(SBK_IRQ_STATUS_LOCK_DONE_SHIFT, 0, "LOCK_DONE");

  h.maint_command(kClean, kSetWay, Harness::maint_target(0, 0, 200, 3));
  irq.source(SBK_IRQ_STATUS_MAINT_DONE_SHIFT, 0, "MAINT_DONE");

  // the first epoch ends 65,536 cycles after INIT_DONE with EPOCH_LEN 0 and no allocation
  const uint64_t end = epoch_start + 65536;
  if (h.env.cycle + 64 < end) {
    h.run(end - h.env.cycle - 64);
    if (h.reg_read(SBK_IRQ_STATUS_OFFSET) & SBK_IRQ_STATUS_EPOCH_MASK)
      h.env.fail("IRQ_STATUS.EPOCH set before the epoch ended");
  }
  h.run(200);
  irq.source(SBK_IRQ_STATUS_EPOCH_SHIFT, 0, "EPOCH");
}

}  // namespace

SBK_TEST("top_counters", counters);
SBK_TEST("top_irq_sources", irq_sources);

}  // namespace sbk
