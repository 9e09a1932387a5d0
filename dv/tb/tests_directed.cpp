#include <algorithm>
#include <cinttypes>
#include <set>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

static void expect_outcome(Harness& h, Outcome got, Outcome want, const char* step) {
  if (got != want) h.env.fail("%s: model outcome %s, the sequence needs %s", step, outcome_name(got), outcome_name(want));
}

// one port: read miss, write hit, read back
static void test_smoke(Harness& h) {
  const uint64_t line = h.line_in(0, 3, 0x12);
  Outcome o = Outcome::kHit;
  h.exact_line_read(0, 1, 0, line, &o);
  expect_outcome(h, o, Outcome::kMiss, "smoke read");
  h.exact_line_write(0, 2, 0, line, 0x00FF'0000'F0F0'000Full, &o);
  expect_outcome(h, o, Outcome::kHit, "smoke write");
  h.exact_line_read(0, 1, 0, line, &o);
  expect_outcome(h, o, Outcome::kHit, "smoke read back");
}
SBK_TEST("top_smoke", test_smoke);

// hits, misses, evictions and write-backs on one port through one bank
static void test_directed(Harness& h) {
  const int bank = h.build.num_banks > 1 ? 1 : 0;
  const int set = 7;
  const int ways = h.build.num_ways;
  auto line = [&](uint64_t tag) { return h.line_in(bank, set, tag); };
  Outcome o = Outcome::kHit;

  for (int t = 1; t <= ways && !h.hung(); t++) {
    h.exact_line_read(0, t % 16, 0, line(uint64_t(t)), &o);
    expect_outcome(h, o, Outcome::kMiss, "fill every way");
  }
  for (int t = 1; t <= ways && !h.hung(); t++) {
    h.exact_line_read(0, 3, 0, line(uint64_t(t)), &o);
    expect_outcome(h, o, Outcome::kHit, "hit every way");
  }
  for (int t = 1; t <= ways && !h.hung(); t += 2) {
    h.exact_line_write(0, 5, 0, line(uint64_t(t)), 0x0F00'00FF'0000'F00Full << (t % 4), &o);
    expect_outcome(h, o, Outcome::kHit, "partial write hit");
  }
  const uint64_t wb_before = h.model->stats().write_backs;
  for (int t = ways + 1; t <= 2 * ways && !h.hung(); t++) {
    h.exact_line_read(0, 7, 0, line(uint64_t(t)), &o);
    expect_outcome(h, o, Outcome::kMiss, "evicting read");
  }
  expect(h, h.model->stats().write_backs > wb_before, "directed: the evictions wrote nothing back");

  // write misses: partial needs a fill, full line does not
  h.exact_line_write(0, 1, 0, line(0x80), 0x0000'0000'00FF'0000ull, &o);
  expect_outcome(h, o, Outcome::kMiss, "partial write miss");
  h.exact_line_write(0, 1, 0, line(0x81), ~0ull, &o);
  expect_outcome(h, o, Outcome::kMiss, "full-line write miss");
  h.exact_line_read(0, 2, 0, line(0x80), &o);
  expect_outcome(h, o, Outcome::kHit, "read after partial write miss");
  h.exact_line_read(0, 2, 0, line(0x81), &o);
  expect_outcome(h, o, Outcome::kHit, "read after full-line write miss");

  // every burst type inside one line
  const uint64_t base = line(0x80) << 6;
  const AxiBurst shapes[] = {
      burst_at(base + 32, 3, 4, kWrap), burst_at(base + 0x28, 7, 3, kWrap), burst_at(base + 0x06, 1, 1, kWrap),
      burst_at(base + 3, 5, 1, kIncr),  burst_at(base + 0x14, 7, 2, kFixed), burst_at(base + 0x3F, 3, 0, kFixed),
      burst_at(base + 9, 6, 3, kIncr),  burst_at(base + 0x31, 0, 4, kIncr),  burst_at(base, 63, 0, kIncr),
  };
  for (const AxiBurst& b : shapes) {
    if (h.hung()) break;
    exact_write_random(h, 0, 4, 0, b, true);
    h.exact_read(0, 4, 0, b);
    h.exact_read(0, 9, 0, line_burst(line(0x80)));
  }

  // masks: four ways, then an empty mask that bypasses
  h.write_mask(1, 0x000F);
  h.write_mask(2, 0x0000);
  h.commit_masks();
  for (int t = 0x90; t < 0x96 && !h.hung(); t++) {
    h.exact_line_read(0, 1, 1, line(uint64_t(t)), &o);
    expect_outcome(h, o, Outcome::kMiss, "read miss in four ways");
  }
  h.exact_line_read(0, 1, 2, line(0xA0), &o);
  expect_outcome(h, o, Outcome::kBypass, "read with an empty mask");
  h.exact_line_read(0, 1, 2, line(0xA0), &o);
  expect_outcome(h, o, Outcome::kBypass, "second read with an empty mask");
  h.exact_line_write(0, 1, 2, line(0xA1), 0x0000'FF00'0000'0000ull, &o);
  expect_outcome(h, o, Outcome::kBypass, "write with an empty mask");
  h.exact_line_read(0, 1, 0, line(0xA1), &o);
  h.exact_line_write(0, 1, 2, line(0x95), 0xFFull, &o);
  expect_outcome(h, o, Outcome::kHit, "write hit with an empty mask");
  h.exact_line_read(0, 1, 0, line(0x95), &o);
  expect_outcome(h, o, Outcome::kHit, "hit on another partition's way");
  h.write_mask(1, 0xFFFF);
  h.write_mask(2, 0xFFFF);
  h.commit_masks();

  // dirty full-line write, then push it out through a one-way mask
  h.write_mask(3, 0x0001);
  h.commit_masks();
  h.exact_line_write(0, 6, 3, line(0xB0), ~0ull, &o);
  h.exact_line_read(0, 6, 3, line(0xB1), &o);
  h.exact_line_read(0, 6, 3, line(0xB0), &o);
  expect_outcome(h, o, Outcome::kMiss, "read of the evicted line");
  h.write_mask(3, 0xFFFF);
  h.commit_masks();
  printf("directed: %" PRIu64 " hits, %" PRIu64 " misses, %" PRIu64 " bypasses, %" PRIu64 " write-backs in the model\n",
         h.model->stats().hits, h.model->stats().misses, h.model->stats().bypasses, h.model->stats().write_backs);
}
SBK_TEST("top_directed", test_directed);

// two different lines of one set; a FIXED burst repeats its one line, which is no conflict
static bool repeats_set(Harness& h, const AxiBurst& b) {
  std::set<uint64_t> lines;
  std::set<std::pair<int, int>> sets;
  for (const LineRun& r : b.line_requests())
    if (lines.insert(r.line).second && !sets.insert({h.model->bank_of(r.line), h.model->set_of(r.line)}).second)
      return true;
  return false;
}

// A burst that touches one set twice is checked in model order only where every lookup of the
// burst comes before its first fill pass, as the model assumes. Such a burst runs with a fill
// latency well above its length, and an INCR burst is shortened to the 24 lines of the port's RRB
// and to MSHRS_PER_BANK misses in every bank, because a burst past either limit waits for a fill
// before its later lookups. Other bursts run unchanged at the memory's own latency.
static AxiBurst fit_burst(Harness& h, AxiBurst b, int* cut) {
  const int rrb_lines = 24;
  auto over = [&](const AxiBurst& x) {
    const std::vector<LineRun> runs = x.line_requests();
    std::vector<int> misses(size_t(h.build.num_banks), 0);
    for (const LineRun& r : runs) misses[size_t(h.model->bank_of(r.line))] += h.model->find_way(r.line) < 0;
    const bool too_many = int(runs.size()) > rrb_lines ||
                          *std::max_element(misses.begin(), misses.end()) > h.build.mshrs_per_bank;
    return too_many && repeats_set(h, x);
  };
  // one line fewer at a time, so that the burst keeps as many lines of one set as the limits allow
  const int line_beats = 64 >> b.size;
  bool shortened = false;
  while (b.burst == kIncr && b.len > 0 && over(b)) {
    b.len = std::max(0, b.len - line_beats);
    shortened = true;
  }
  *cut += shortened;
  return b;
}

static void burst_op(Harness& h, bool write, int id, const AxiBurst& shape, bool sparse, int* cut, int* repeats) {
  const AxiBurst b = fit_burst(h, shape, cut);
  const int latency_min = h.mem->knobs.read_latency_min, latency_max = h.mem->knobs.read_latency_max;
  if (repeats_set(h, b)) {
    (*repeats)++;
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 1200;
  }
  if (write)
    exact_write_random(h, 0, id, 0, b, sparse);
  else
    h.exact_read(0, id, 0, b);
  h.mem->knobs.read_latency_min = latency_min;
  h.mem->knobs.read_latency_max = latency_max;
}

// every burst type, length and size, one transaction at a time, in model order
static void test_bursts(Harness& h) {
  TrafficMix mix;
  mix.lines = lines_in_sets(h, {10, 11, 12, 13}, 0x40, h.build.num_ways + 6);
  mix.long_incr = 0.15;
  mix.narrow = 0.5;
  mix.sparse_strobes = 0.4;
  int lengths[4] = {0, 0, 0, 0};
  int cut = 0, repeats = 0;
  for (int i = 0; i < 400 && !h.hung(); i++) {
    const AxiBurst b = random_burst(h.env, mix);
    if (b.len >= 64) lengths[3]++;
    if (b.len >= 16) lengths[2]++;
    if (b.size < 4) lengths[1]++;
    if (b.addr & ((1u << b.size) - 1)) lengths[0]++;
    const int id = int(env_rand(h.env, 16));
    const bool write = h.env.chance(0.5);
    burst_op(h, write, id, b, write && h.env.chance(0.4), &cut, &repeats);
  }
  // the longest and widest and narrowest cases once each
  burst_op(h, false, 1, burst_at(h.line_in(0, 12, 0x40) << 6 & ~0xFFFull, 255, 4, kIncr), false, &cut, &repeats);
  burst_op(h, true, 2, burst_at((h.line_in(0, 12, 0x41) << 6 & ~0xFFFull) + 1, 255, 0, kIncr), true, &cut, &repeats);
  burst_op(h, false, 3, burst_at((h.line_in(0, 12, 0x41) << 6 & ~0xFFFull), 255, 0, kIncr), false, &cut, &repeats);
  burst_op(h, true, 4, burst_at(h.line_in(0, 13, 0x42) << 6, 15, 4, kWrap), false, &cut, &repeats);
  burst_op(h, false, 5, burst_at((h.line_in(0, 13, 0x42) << 6) + 0x70, 15, 4, kWrap), false, &cut, &repeats);
  printf("bursts: %d unaligned, %d narrow, %d of 17 beats or more, %d of 65 or more\n", lengths[0], lengths[1],
         lengths[2], lengths[3]);
  printf("bursts: %d touched one set twice, %d cut to fit the RRB and the MSHRs\n", repeats, cut);
}
SBK_TEST("top_bursts", test_bursts);

// exclusive pairs, their failures, and a write after the line was evicted
static void test_exclusive(Harness& h) {
  const int bank = h.build.num_banks - 1;
  const uint64_t x = h.line_in(bank, 9, 3), y = h.line_in(bank, 9, 4);
  const AxiBurst ex = burst_at((x << 6) + 8, 0, 3, kIncr);
  const AxiBurst ey = burst_at((y << 6) + 16, 1, 3, kIncr);
  auto ex_read = [&](int port, int id, const AxiBurst& b, int want) {
    ReadResult r;
    h.exact_read(port, id, 0, b, true, &r);
    if (r.beat_resp.empty() || r.beat_resp[0] != want)
      h.env.fail("exclusive sequence: model read response %d, the sequence needs %d", r.beat_resp.empty() ? -1 : r.beat_resp[0], want);
  };
  auto ex_write = [&](int port, int id, const AxiBurst& b, int want, bool lock = true) {
    WriteResult r;
    exact_write_random(h, port, id, 0, b, false, lock, &r);
    if (r.bresp != want) h.env.fail("exclusive sequence: model write response %d, the sequence needs %d", r.bresp, want);
  };

  ex_read(1, 3, ex, kExOkay);
  ex_write(1, 3, ex, kExOkay);
  ex_write(1, 3, ex, kOkay);
  h.exact_read(0, 0, 0, ex);
  ex_write(2, 6, ex, kOkay);

  ex_read(1, 3, ex, kExOkay);
  ex_write(2, 3, ex, kOkay, false);
  ex_write(1, 3, ex, kOkay);

  ex_read(1, 3, ex, kExOkay);
  ex_write(1, 3, ex, kOkay, false);
  ex_write(1, 3, ex, kExOkay);

  ex_read(1, 4, ex, kExOkay);
  ex_read(1, 4, ey, kExOkay);
  ex_write(1, 4, ex, kOkay);
  ex_write(1, 4, ey, kExOkay);

  ex_read(0, 4, ex, kExOkay);
  ex_write(3, 4, ex, kOkay);
  ex_write(0, 4, ex, kExOkay);

  // a write to another line of the same set leaves the reservation
  ex_read(4, 2, ex, kExOkay);
  ex_write(0, 1, burst_at(y << 6, 0, 4, kIncr), kOkay, false);
  ex_write(4, 2, ex, kExOkay);

  // eviction keeps the reservation; the write then allocates as a write miss
  h.write_mask(3, 0x0001);
  h.commit_masks();
  const uint64_t z = h.line_in(bank, 11, 7), w = h.line_in(bank, 11, 8);
  const AxiBurst ez = burst_at(z << 6, 3, 4, kWrap);
  ReadResult rr;
  h.exact_read(2, 5, 3, ez, true, &rr);
  h.exact_line_read(2, 6, 3, w);
  expect(h, h.model->find_way(z) < 0, "exclusive: the line was not evicted");
  WriteResult wr;
  WriteData d = random_data(h, ez, false);
  h.exact_write(2, 5, 3, ez, d.data, d.strobes, true, &wr);
  expect(h, wr.bresp == kExOkay, "exclusive write after eviction: model does not give EXOKAY");
  h.exact_read(1, 1, 0, ez);
  // the same with a dirty line
  ex_write(2, 7, burst_at(w << 6, 3, 4, kIncr), kOkay, false);
  h.exact_read(2, 7, 3, burst_at(w << 6, 3, 4, kIncr), true);
  h.exact_line_read(2, 8, 3, z);
  h.exact_write(2, 7, 3, burst_at(w << 6, 3, 4, kIncr), d.data, d.strobes, true, &wr);
  expect(h, wr.bresp == kExOkay, "exclusive write after dirty eviction: model does not give EXOKAY");
  h.write_mask(3, 0xFFFF);
  h.commit_masks();

  // an exclusive burst over two lines is a normal access
  const AxiBurst two = burst_at((x << 6) + 48, 1, 4, kIncr);
  ex_read(0, 9, two, kOkay);
  ex_write(0, 9, two, kOkay);

  // seventeen pairs: the oldest reservation is replaced
  std::vector<std::pair<int, int>> pairs;
  for (int i = 0; i < 17; i++) pairs.push_back({i % 5, 8 + i / 5});
  for (size_t i = 0; i < pairs.size(); i++) ex_read(pairs[i].first, pairs[i].second, ey, kExOkay);
  ex_write(pairs[0].first, pairs[0].second, ey, kOkay);
  ex_write(pairs[1].first, pairs[1].second, ey, kExOkay);
  ex_write(pairs[2].first, pairs[2].second, ey, kOkay);

  // two ports race on one line: exactly one exclusive write succeeds
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const uint64_t line = h.line_in(round % h.build.num_banks, 50 + round, 1);
    const AxiBurst b = burst_at(line << 6, 0, 4, kIncr);
    h.exact_read(0, 2, 0, b, true);
    h.exact_read(1, 2, 0, b, true);
    TxnPtr w0 = h.make_write(0, 2, 0, b, true);
    TxnPtr w1 = h.make_write(1, 2, 0, b, true);
    w0->not_before = w1->not_before = h.env.cycle + 2 + uint64_t(round % 3);
    w1->not_before += uint64_t(round / 3);
    run_concurrent(h, {w0, w1});
    const int ok = (w0->bresp == kExOkay) + (w1->bresp == kExOkay);
    if (ok != 1)
      h.env.fail("exclusive race round %d: %d of two writes succeeded (BRESP %d and %d)", round, ok, w0->bresp,
                 w1->bresp);
    if (ok == 1) replay(h, {w0->bresp == kExOkay ? w0 : w1});
    h.quiesce();
    h.model->take_down_ops();
    h.exact_read(2, 2, 0, b);
  }
}
SBK_TEST("top_exclusive", test_exclusive);

// partition IDs at or above NUM_PARTITIONS
static void test_part_range(Harness& h) {
  const int np = h.build.num_partitions;
  if (np >= 16) {
    h.env.fail("top_part_range needs a build with NUM_PARTITIONS below 16, this one has %d", np);
    return;
  }
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_PART_ERR_MASK);
  const uint64_t line = h.line_in(0, 33, 5);
  h.exact_line_read(0, 1, 0, line);
  expect(h, !h.dut()->irq_err, "part-range: irq_err before any error");
  ReadResult r;
  h.exact_read(1, 2, np, line_burst(line), false, &r);
  expect(h, r.beat_resp[0] == kSlvErr, "part-range: model gives no SLVERR");
  const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET);
  const uint32_t addr = h.reg_read(SBK_ERR_ADDR_LO_OFFSET);
  const uint32_t irq = h.reg_read(SBK_IRQ_STATUS_OFFSET);
  const uint32_t want_info = SBK_ERR_INFO_VALID_MASK | SBK_ERR_INFO_TYPE_PART |
                             uint32_t(h.model->bank_of(line)) << SBK_ERR_INFO_BANK_SHIFT |
                             uint32_t(h.model->set_of(line)) << SBK_ERR_INFO_SET_SHIFT;
  if (info != want_info) h.env.fail("part-range: ERR_INFO 0x%08x, expected 0x%08x", info, want_info);
  if (h.reg_read(SBK_ERR_UNCORR_CNT_OFFSET) != 0) h.env.fail("part-range: a partition error counted in ERR_UNCORR_CNT");
  if (addr != uint32_t((line << 6) & 0xFFFFFFFFu))
    h.env.fail("part-range: ERR_ADDR_LO 0x%08x, expected 0x%08x", addr, uint32_t(line << 6));
  if (!(irq & SBK_IRQ_STATUS_PART_ERR_MASK)) h.env.fail("part-range: IRQ_STATUS 0x%08x without PART_ERR", irq);
  h.run(2);
  expect(h, h.dut()->irq_err, "part-range: irq_err low with PART_ERR enabled and set");

  WriteResult w;
  exact_write_random(h, 2, 3, 15, line_burst(line), false, false, &w);
  exact_write_random(h, 3, 4, np + 1, burst_at((line << 6) + 3, 0, 0, kIncr), false, false, &w);
  h.exact_read(4, 5, 15, burst_at(line << 6, 0, 3, kIncr), true);
  exact_write_random(h, 4, 5, 15, burst_at(line << 6, 0, 3, kIncr), false, true, &w);
  h.exact_read(0, 1, np - 1, line_burst(line));
  h.exact_line_read(0, 1, 0, line);

  h.reg_write(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_PART_ERR_MASK);
  const uint32_t after = h.reg_read(SBK_IRQ_STATUS_OFFSET);
  if (after & SBK_IRQ_STATUS_PART_ERR_MASK) h.env.fail("part-range: PART_ERR not cleared by writing 1");
  h.run(2);
  expect(h, !h.dut()->irq_err, "part-range: irq_err high after the clear");
  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  if (h.reg_read(SBK_ERR_INFO_OFFSET) & SBK_ERR_INFO_VALID_MASK) h.env.fail("part-range: ERR_INFO valid after ERR_CLEAR");
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0);
}
SBK_TEST("top_part_range", test_part_range);

// register reset values and read/write behaviour of the units built so far
static void test_regs(Harness& h) {
  struct Want {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  const uint32_t ways = (1u << h.build.num_ways) - 1u;
  const uint32_t build0 = uint32_t(h.build.num_ways) | uint32_t(h.build.num_banks) << 8 |
                          uint32_t(h.build.mshrs_per_bank) << 16 | uint32_t(h.build.num_partitions) << 24;
  const uint32_t build1 = uint32_t(h.build.umon_sampled_sets) | 8u << 8 | 16u << 16 | 5u << 24;
  const uint32_t build2 = uint32_t(h.build.sets_per_bank) | uint32_t(h.build.pf_streams) << SBK_BUILD2_PF_STREAMS_SHIFT;
  std::vector<Want> wants = {
      {SBK_ID_OFFSET, 0x53424B01u, "ID"},
      {SBK_BUILD0_OFFSET, build0, "BUILD0"},
      {SBK_BUILD1_OFFSET, build1, "BUILD1"},
      {SBK_BUILD2_OFFSET, build2, "BUILD2"},
      {SBK_STATUS_OFFSET, 1u, "STATUS"},
      {SBK_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS"},
      {SBK_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE"},
      {SBK_WEIGHT_OFFSET, 0x00111111u, "WEIGHT"},
      {SBK_ERR_INFO_OFFSET, 0, "ERR_INFO"},
      {SBK_ERR_ADDR_LO_OFFSET, 0, "ERR_ADDR_LO"},
      {SBK_ERR_ADDR_HI_OFFSET, 0, "ERR_ADDR_HI"},
      {SBK_ERR_UNCORR_CNT_OFFSET, 0, "ERR_UNCORR_CNT"},
      {0x01C, 0, "unused 0x01C"},
      {0x3FC, 0, "unused 0x3FC"},
      {0xFFC, 0, "unused 0xFFC"},
  };
  const int np = h.build.num_partitions;
  for (int p = 0; p < 16; p++) {
    wants.push_back({SBK_MASK_SHADOW_OFFSET(p), p < np ? ways : 0, "MASK_SHADOW"});
    wants.push_back({SBK_MASK_ACTIVE_OFFSET(p), p < np ? ways : 0, "MASK_ACTIVE"});
  }
  wants.push_back({SBK_COMMIT_OFFSET, 0, "COMMIT (write only)"});
  wants.push_back({SBK_ERR_CLEAR_OFFSET, 0, "ERR_CLEAR (write only)"});
  for (const Want& w : wants) {
    const uint32_t v = h.reg_read(w.addr);
    if (v != w.value) h.env.fail("register %s at 0x%03x reads 0x%08x after reset, expected 0x%08x", w.name, w.addr, v, w.value);
  }
  for (int p = 0; p < 16; p++) {
    const uint32_t q = h.reg_read(SBK_PART_CFG_OFFSET(p));
    const uint32_t want = p < np ? uint32_t(h.build.mshrs_per_bank) : 0;
    if ((p < np ? (q & 0x1Fu) : q) != want) h.env.fail("PART_CFG[%d] reads 0x%08x after reset, quota expected %u", p, q, want);
  }

  h.reg_write(SBK_WEIGHT_OFFSET, 0x00A5C3F1u);
  if (h.reg_read(SBK_WEIGHT_OFFSET) != 0x00A5C3F1u) h.env.fail("WEIGHT does not read back");
  // byte strobes
  bool done = false;
  h.apb->push(ApbOp{true, SBK_WEIGHT_OFFSET, 0x00667788u, 0x2, [&](uint32_t, bool, uint64_t) { done = true; }});
  h.run_until([&] { return done; }, 100, "APB write");
  if (h.reg_read(SBK_WEIGHT_OFFSET) != 0x00A577F1u)
    h.env.fail("WEIGHT 0x%08x after a write with PSTRB 0010, expected 0x00A577F1", h.reg_read(SBK_WEIGHT_OFFSET));
  h.reg_write(SBK_WEIGHT_OFFSET, 0x00111111u);
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0xFFu);
  if (h.reg_read(SBK_IRQ_ENABLE_OFFSET) != 0xFFu) h.env.fail("IRQ_ENABLE does not read back");
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0);
  h.reg_write(SBK_PART_CFG_OFFSET(5), 3);
  if ((h.reg_read(SBK_PART_CFG_OFFSET(5)) & 0x1F) != 3) h.env.fail("PART_CFG quota does not read back");
  h.reg_write(SBK_PART_CFG_OFFSET(5), uint32_t(h.build.mshrs_per_bank));
  h.reg_write(0x01C, 0xFFFFFFFFu);
  if (h.reg_read(0x01C) != 0) h.env.fail("unused offset 0x01C keeps a write");
  h.reg_write(SBK_BUILD2_OFFSET, 0);
  if (h.reg_read(SBK_BUILD2_OFFSET) != build2) h.env.fail("BUILD2 changed by a write");
  h.reg_write(SBK_ID_OFFSET, 0);
  if (h.reg_read(SBK_ID_OFFSET) != 0x53424B01u) h.env.fail("ID changed by a write");

  // shadow masks change nothing until COMMIT, which copies all of them at once
  for (int p = 0; p < 16; p++) h.reg_write(SBK_MASK_SHADOW_OFFSET(p), 0xFFFF0000u | (0x1111u << (p % 4)));
  for (int p = 0; p < 16; p++)
    if (h.reg_read(SBK_MASK_ACTIVE_OFFSET(p)) != (p < np ? ways : 0)) h.env.fail("MASK_ACTIVE[%d] changed before COMMIT", p);
  h.reg_write(SBK_COMMIT_OFFSET, 1);
  for (int p = 0; p < 16; p++) {
    const uint32_t want = p < np ? (0x1111u << (p % 4)) & ways : 0;
    const uint32_t got = h.reg_read(SBK_MASK_ACTIVE_OFFSET(p));
    if (got != want) h.env.fail("MASK_ACTIVE[%d] 0x%04x after COMMIT, expected 0x%04x", p, got, want);
  }
  for (int p = 0; p < 16; p++) h.reg_write(SBK_MASK_SHADOW_OFFSET(p), ways);
  h.reg_write(SBK_COMMIT_OFFSET, 1);
  if (h.reg_read(SBK_MASK_ACTIVE_OFFSET(np - 1)) != ways) h.env.fail("MASK_ACTIVE not restored");
  expect(h, !h.dut()->irq_err && !h.dut()->irq_epoch && !h.dut()->irq_done, "an interrupt is high with no cause");
}
SBK_TEST("top_regs", test_regs);
SBK_TEST("top_regs_p8", test_regs);

// downstream errors on fills, write-backs and bypass writes
static void test_errors(Harness& h) {
  auto check_log = [&](const char* what, uint32_t type, uint64_t line, uint32_t count) {
    const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET);
    const uint32_t lo = h.reg_read(SBK_ERR_ADDR_LO_OFFSET);
    const uint32_t hi = h.reg_read(SBK_ERR_ADDR_HI_OFFSET);
    const uint32_t cnt = h.reg_read(SBK_ERR_UNCORR_CNT_OFFSET);
    const uint32_t irq = h.reg_read(SBK_IRQ_STATUS_OFFSET);
    const uint32_t want = SBK_ERR_INFO_VALID_MASK | type |
                          uint32_t(h.model->bank_of(line)) << SBK_ERR_INFO_BANK_SHIFT |
                          uint32_t(h.model->set_of(line)) << SBK_ERR_INFO_SET_SHIFT;
    if (info != want) h.env.fail("%s: ERR_INFO 0x%08x, expected 0x%08x", what, info, want);
    if (lo != uint32_t(line << 6) || hi != uint32_t((line << 6) >> 32))
      h.env.fail("%s: ERR_ADDR 0x%02x%08x, expected 0x%010llx", what, hi, lo, (unsigned long long)(line << 6));
    if (cnt != count) h.env.fail("%s: ERR_UNCORR_CNT %u, expected %u", what, cnt, count);
    if (!(irq & SBK_IRQ_STATUS_DN_ERR_MASK)) h.env.fail("%s: IRQ_STATUS 0x%02x without DN_ERR", what, irq);
    h.run(2);
    if (!h.dut()->irq_err) h.env.fail("%s: irq_err low with DN_ERR enabled", what);
    h.reg_write(SBK_IRQ_STATUS_OFFSET, 0xFF);
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.run(2);
    if (h.dut()->irq_err) h.env.fail("%s: irq_err high after the clear", what);
    if (h.reg_read(SBK_ERR_INFO_OFFSET) & SBK_ERR_INFO_VALID_MASK) h.env.fail("%s: ERR_INFO valid after ERR_CLEAR", what);
  };
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_DN_ERR_MASK);
  const int bank = 0;

  const uint64_t a = h.line_in(bank, 70, 1), b = h.line_in(bank, 71, 1);
  h.errors.set_read_error(a, kSlvErr);
  h.errors.set_read_error(b, kDecErr);
  ReadResult r;
  h.exact_line_read(0, 1, 0, a);
  check_log("fill SLVERR", SBK_ERR_INFO_TYPE_DN_FILL_ERR, a, 1);
  h.exact_line_read(1, 1, 0, b);
  check_log("fill DECERR", SBK_ERR_INFO_TYPE_DN_FILL_ERR, b, 1);
  exact_write_random(h, 2, 1, 0, burst_at((a << 6) + 4, 0, 2, kIncr), false);
  check_log("partial write miss with a fill error", SBK_ERR_INFO_TYPE_DN_FILL_ERR, a, 1);
  exact_write_random(h, 2, 1, 0, line_burst(b), false);
  h.exact_line_read(3, 1, 0, b);
  h.errors.clear();

  // write-back error through a one-way mask
  h.write_mask(4, 0x0001);
  h.commit_masks();
  const uint64_t c = h.line_in(bank, 72, 1), d = h.line_in(bank, 72, 2);
  h.exact_line_write(0, 2, 4, c, 0x00FF'FF00'0000'00FFull);
  h.errors.set_write_error(c, kSlvErr);
  h.exact_line_read(0, 2, 4, d);
  check_log("write-back SLVERR", SBK_ERR_INFO_TYPE_DN_WB_ERR, c, 1);
  h.errors.clear();
  // memory holds whatever its error left, which the memory model keeps as the old data
  h.sb->resync_line(c, h.mem->image);
  h.exact_line_read(0, 2, 4, c);

  // bypass write with an error
  h.write_mask(5, 0x0000);
  h.commit_masks();
  const uint64_t e = h.line_in(bank, 73, 1);
  h.errors.set_write_error(e, kSlvErr);
  WriteResult w;
  exact_write_random(h, 4, 3, 5, burst_at((e << 6) + 8, 1, 2, kIncr), false, false, &w);
  expect(h, w.bresp == kSlvErr, "errors: model gives no SLVERR for the bypass write");
  check_log("bypass write SLVERR", SBK_ERR_INFO_TYPE_DN_WB_ERR, e, 1);
  h.errors.clear();
  h.sb->resync_line(e, h.mem->image);
  h.exact_line_read(4, 3, 5, e);
  h.write_mask(4, 0xFFFF);
  h.write_mask(5, 0xFFFF);
  h.commit_masks();
  h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0);
}
SBK_TEST("top_errors", test_errors);

}  // namespace sbk

namespace sbk {

// whole-line reads and writes of a few lines from every port, so that reads meet writes of their
// own line in flight and each returned line must be one state of it
static void test_line_atomic(Harness& h) {
  std::vector<uint64_t> lines;
  for (int bank = 0; bank < h.build.num_banks; bank++)
    for (int t = 0; t < 3; t++) lines.push_back(h.line_in(bank, 9, 0x40 + uint64_t(t)));
  for (uint64_t line : lines) h.issue(h.make_write(0, 1, 0, line_burst(line)));
  if (!h.quiesce()) return;
  for (auto& p : h.ports) {
    p->knobs.r_ready = 0.8;
    p->knobs.b_ready = 0.8;
  }
  std::vector<TrafficMix> mixes(kNumPorts);
  for (TrafficMix& m : mixes) {
    m.lines = lines;
    m.write_share = 0.45;
    m.incr = 1.0;
    m.wrap = 0.0;
    m.narrow = 0.0;
    m.unaligned = 0.0;
    m.long_incr = 0.0;
    m.short_len = 1;
    m.sparse_strobes = 0.0;
    m.within_line = true;
  }
  TrafficRunner runner(h, mixes);
  // every burst is one whole line
  runner.shape = [](AxiBurst& b) {
    b.addr &= ~uint64_t(63);
    b.len = 3;
    b.size = 4;
  };
  runner.start(1500);
  runner.run(400000);
  printf("line requests checked %" PRIu64 ", with writes in play %" PRIu64 "\n", h.sb->lines_checked,
         h.sb->lines_ambiguous);
  if (h.sb->lines_ambiguous < 500) h.env.fail("only %" PRIu64 " reads met writes in play", h.sb->lines_ambiguous);
}
SBK_TEST("top_line_atomic", test_line_atomic);

}  // namespace sbk
