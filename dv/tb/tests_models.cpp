#include <algorithm>
#include <cinttypes>

#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {
namespace {

void fill_latency(Harness& h, int cycles) {
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = cycles;
}

void write_response_latency(Harness& h, int cycles) {
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = cycles;
}

void mshr_quota(Harness& h, int partition, int quota) {
  h.reg_write(SBK_PART_CFG_OFFSET(partition), uint32_t(quota));
  h.model->write_part_cfg(partition, uint32_t(quota));
}

// true when a whole-line read returned every byte the write carried
bool read_has(const AxiTxn& read, const AxiTxn& write) {
  const std::vector<AxiBeat> beats = write.burst.expand();
  for (size_t n = 0; n < beats.size(); n++) {
    for (int lane = beats[n].lane_lo; lane <= beats[n].lane_hi; lane++) {
      if (!((write.wstrb[n] >> lane) & 1)) continue;
      const uint64_t offset = beats[n].byte_addr(lane) & 63;
      if (read.rdata[offset / 16][offset % 16] != write.wdata[n][size_t(lane)]) return false;
    }
  }
  return true;
}

bool read_equals(const AxiTxn& read, const LineData& line) {
  for (int i = 0; i < 64; i++)
    if (read.rdata[size_t(i / 16)][size_t(i % 16)] != line[size_t(i)]) return false;
  return true;
}

LineData with_write(LineData line, const AxiTxn& write) {
  const std::vector<AxiBeat> beats = write.burst.expand();
  for (size_t n = 0; n < beats.size(); n++)
    for (int lane = beats[n].lane_lo; lane <= beats[n].lane_hi; lane++)
      if ((write.wstrb[n] >> lane) & 1) line[beats[n].byte_addr(lane) & 63] = write.wdata[n][size_t(lane)];
  return line;
}

bool memory_matches_model(Harness& h, const std::vector<uint64_t>& lines, const char* what) {
  bool ok = true;
  for (uint64_t line : lines) {
    if (h.mem->image.line(line) == h.model->memory().line(line)) continue;
    h.env.fail("%s: memory holds other data for line 0x%llx than the model", what, (unsigned long long)line);
    ok = false;
  }
  return ok;
}

// ways of the line's set that hold it, read from the tag array
int ways_holding(Harness& h, uint64_t line) {
  const int tag_bits = h.tag_data_bits() - 7;
  const int bank = h.model->bank_of(line), set = h.model->set_of(line);
  const uint64_t tag = h.model->tag_of(line);
  int n = 0;
  for (int w = 0; w < h.build.num_ways; w++) {
    const uint64_t entry = h.tag_entry(bank, set, w);
    n += ((entry >> tag_bits) & 1) && (entry & ((1ull << tag_bits) - 1)) == tag;
  }
  return n;
}

void expect_one_way(Harness& h, uint64_t line, const char* what) {
  const int n = ways_holding(h, line);
  if (n != 1) h.env.fail("%s: line 0x%llx sits in %d ways of the tag array", what, (unsigned long long)line, n);
}

// last R beat of every fill downstream, so that a fill found in the log can be
// given the cycle its data came back
struct DownTimes {
  std::vector<std::pair<int, uint64_t>> last_r;
  Harness* owner = nullptr;
  ~DownTimes() {
    if (owner) owner->on_cycle = nullptr;
  }
  void watch(Harness& h) {
    owner = &h;
    h.on_cycle = [this, &h] {
      Vsbk_llc* d = h.dut();
      if (d->m_rvalid && d->m_rready && d->m_rlast) last_r.push_back({int(d->m_rid), h.env.cycle});
    };
  }
  static uint64_t first_after(const std::vector<std::pair<int, uint64_t>>& events, int id, uint64_t cycle) {
    for (const auto& e : events)
      if (e.first == id && e.second > cycle) return e.second;
    return 0;
  }
  uint64_t fill_end(const Harness& h, size_t mark, uint64_t line) const {
    for (size_t i = mark; i < h.mem->log.size(); i++) {
      const DownEvent& e = h.mem->log[i];
      if (e.kind == DownEvent::kRead && e.line == line) return first_after(last_r, e.id, e.cycle);
    }
    return 0;
  }
};

// a sweep covers its critical alignment when it holds runs on both sides of it
void expect_both_sides(Harness& h, int before, int after, const char* what) {
  printf("%s: %d runs before and %d after the alignment\n", what, before, after);
  if (!before || !after) h.env.fail("%s: the sweep did not reach both sides of the alignment", what);
}

void send_preload(Harness& h, int partition, uint64_t line) {
  const uint64_t addr = line << 6;
  h.reg_write(SBK_LOCK_START_LO_OFFSET, uint32_t(addr));
  h.reg_write(SBK_LOCK_START_HI_OFFSET, uint32_t(addr >> 32) & 0xFFu);
  h.reg_write(SBK_LOCK_END_LO_OFFSET, uint32_t(addr + 63));
  h.reg_write(SBK_LOCK_END_HI_OFFSET, uint32_t((addr + 63) >> 32) & 0xFFu);
  h.reg_write(SBK_LOCK_CMD_OFFSET, SBK_LOCK_CMD_CMD_PRELOAD | uint32_t(partition) << SBK_LOCK_CMD_PARTITION_SHIFT);
}

bool lock_done_within(Harness& h, uint64_t limit) {
  const uint64_t start = h.env.cycle;
  while (!h.hung()) {
    const uint32_t v = h.reg_read(SBK_LOCK_STATUS_OFFSET);
    if ((v & SBK_LOCK_STATUS_DONE_MASK) && !(v & SBK_LOCK_STATUS_BUSY_MASK)) return true;
    if (h.env.cycle - start > limit) {
      h.env.fail("preload: LOCK_STATUS 0x%x, DONE not seen after %" PRIu64 " cycles", v, limit);
      return false;
    }
  }
  return false;
}

}  // namespace

// rule 9: two passes with dirty victims in one bank within a few cycles, a read
// miss whose fill evicts and a full-line write miss that needs no fill; with
// all_banks every bank does the same, so the victim registers wait for the
// one buffer write per cycle
static void victim_pairs(Harness& h, bool all_banks) {
  const int latency = 40;
  fill_latency(h, latency);
  write_response_latency(h, 30);
  h.write_mask(3, 0x0001);
  h.commit_masks();
  DownTimes times;
  times.watch(h);
  const int banks = all_banks ? h.build.num_banks : 1;
  int before = 0, after = 0;
  // the write's pass moves from well before the read's pass to well after it
  for (int delta = -12; delta <= 24 && !h.hung(); delta++) {
    const int set = 10 + 2 * (delta + 12);
    std::vector<uint64_t> dirty, fetched, stored;
    std::vector<TxnPtr> setup;
    for (int b = 0; b < banks; b++) {
      const int bank = all_banks ? b : 1 % h.build.num_banks;
      dirty.push_back(h.line_in(bank, set, 1));
      dirty.push_back(h.line_in(bank, set + 1, 1));
      fetched.push_back(h.line_in(bank, set, 2));
      stored.push_back(h.line_in(bank, set + 1, 2));
    }
    size_t mark = h.mem->log.size();
    for (size_t i = 0; i < dirty.size(); i++) setup.push_back(h.make_write(int(i % 4), 1, 3, line_burst(dirty[i])));
    run_concurrent(h, setup);
    h.quiesce(32);
    replay(h, setup);
    h.compare_downstream(mark, "rule 9: dirty lines");

    mark = h.mem->log.size();
    const uint64_t t0 = h.env.cycle + 4;
    std::vector<TxnPtr> reads, writes;
    for (int b = 0; b < banks; b++) {
      TxnPtr r = h.make_read(4, b, 3, line_burst(fetched[size_t(b)]));
      r->not_before = t0;
      TxnPtr w = h.make_write(b, 2, 3, line_burst(stored[size_t(b)]));
      w->not_before = t0 + uint64_t(latency + delta);
      reads.push_back(r);
      writes.push_back(w);
    }
    std::vector<TxnPtr> all = reads;
    all.insert(all.end(), writes.begin(), writes.end());
    run_concurrent(h, all);
    h.quiesce(32);
    for (int b = 0; b < banks; b++) {
      const uint64_t end = times.fill_end(h, mark, fetched[size_t(b)]);
      h.env.note("rule 9 delta %d bank %d: read AR %" PRIu64 " fill end %" PRIu64 " first R %" PRIu64
                 ", write AW %" PRIu64 " B %" PRIu64, delta, b, reads[size_t(b)]->t_addr - t0, end - t0,
                 reads[size_t(b)]->t_first - t0, writes[size_t(b)]->t_addr - t0, writes[size_t(b)]->t_done - t0);
      before += writes[size_t(b)]->t_done < end;
      after += writes[size_t(b)]->t_addr > reads[size_t(b)]->t_first;
    }
    replay(h, all);
    h.compare_downstream(mark, "rule 9: two dirty evictions");
    memory_matches_model(h, dirty, "rule 9");
  }
  expect_both_sides(h, before, after, "rule 9");
  const uint64_t first = h.line_in(1 % h.build.num_banks, 10, 1);
  h.exact_line_read(0, 5, 0, first);
  h.exact_line_read(0, 5, 0, h.line_in(1 % h.build.num_banks, 11, 1));
}

static void test_cex_1(Harness& h) { victim_pairs(h, false); }
SBK_TEST("top_model_cex_1", test_cex_1);

static void test_cex_7(Harness& h) { victim_pairs(h, true); }
SBK_TEST("top_model_cex_7", test_cex_7);

// rule 10 and the held entry: every bank evicts a dirty line, and reads of the
// victims from a partition with an empty mask reach D around the write-back
// B while four forwards compete for the buffer's one read per cycle; with
// pressure, dirty evictions in every bank ask for entries at the same time;
// a forward or a fill shows whether a read came before or after its entry was freed
static void held_entry(Harness& h, bool pressure) {
  const int latency = 30, write_latency = 40;
  fill_latency(h, latency);
  write_response_latency(h, write_latency);
  h.mem->knobs.overtake = true;
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  const int banks = h.build.num_banks;
  int before = 0, after = 0;
  // the reads reach D from before the first B to after the last
  const int last = pressure ? 60 : 36;
  for (int delta = -4; delta <= last && !h.hung(); delta++) {
    const int set = 20 + 3 * (delta + 4);
    std::vector<uint64_t> victims, fetched, extra, extra_new;
    for (int b = 0; b < banks; b++) {
      victims.push_back(h.line_in(b, set, 1));
      fetched.push_back(h.line_in(b, set, 2));
      if (pressure) {
        extra.push_back(h.line_in(b, set + 1, 1));
        extra.push_back(h.line_in(b, set + 2, 1));
        extra_new.push_back(h.line_in(b, set + 1, 2));
        extra_new.push_back(h.line_in(b, set + 2, 2));
      }
    }
    std::vector<uint64_t> dirty = victims;
    dirty.insert(dirty.end(), extra.begin(), extra.end());
    size_t mark = h.mem->log.size();
    std::vector<TxnPtr> setup;
    for (size_t i = 0; i < dirty.size(); i++) setup.push_back(h.make_write(int(i % 5), 1, 3, line_burst(dirty[i])));
    run_concurrent(h, setup);
    h.quiesce(32);
    replay(h, setup);
    h.compare_downstream(mark, "held entry: dirty lines");

    mark = h.mem->log.size();
    const uint64_t t0 = h.env.cycle + 4;
    std::vector<TxnPtr> evicts, reads, others;
    for (int b = 0; b < banks; b++) {
      TxnPtr e = h.make_read(4, b, 3, line_burst(fetched[size_t(b)]));
      e->not_before = t0;
      evicts.push_back(e);
    }
    const uint64_t t_read = t0 + uint64_t(latency + write_latency + delta);
    for (int b = 0; b < banks; b++) {
      TxnPtr r = h.make_read(b, 3, 5, line_burst(victims[size_t(b)]));
      r->not_before = t_read;
      reads.push_back(r);
    }
    for (size_t i = 0; i < extra_new.size(); i++) {
      TxnPtr w = h.make_write(int(i % 4), 4 + int(i / 4), 3, line_burst(extra_new[i]));
      w->not_before = t_read;
      others.push_back(w);
    }
    std::vector<TxnPtr> all = evicts;
    all.insert(all.end(), reads.begin(), reads.end());
    all.insert(all.end(), others.begin(), others.end());
    run_concurrent(h, all);
    h.quiesce(32);

    for (int b = 0; b < banks; b++) {
      const uint64_t x = victims[size_t(b)];
      before += fills_of(h, mark, x) == 0;
      after += fills_of(h, mark, x) == 1;
      if (writes_of(h, mark, x) != 1) h.env.fail("held entry: %d write-backs of line 0x%llx", writes_of(h, mark, x), (unsigned long long)x);
      if (fills_of(h, mark, x) > 1) h.env.fail("held entry: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
    }
    replay(h, evicts);
    replay(h, others);
    for (int b = 0; b < banks; b++) {
      const LineData want = h.model->memory().line(victims[size_t(b)]);
      if (!read_equals(*reads[size_t(b)], want))
        h.env.fail("held entry: read of evicted line 0x%llx returned other data than its write-back",
                   (unsigned long long)victims[size_t(b)]);
    }
    replay(h, reads);
    h.model->take_down_ops();
    std::vector<uint64_t> touched = dirty;
    touched.insert(touched.end(), fetched.begin(), fetched.end());
    memory_matches_model(h, touched, "held entry");
  }
  expect_both_sides(h, before, after, "held entry");
  for (int b = 0; b < banks; b++) h.exact_line_read(0, 6, 0, h.line_in(b, 20, 1));
}

static void test_cex_2(Harness& h) { held_entry(h, false); }
SBK_TEST("top_model_cex_2", test_cex_2);

static void test_cex_9(Harness& h) { held_entry(h, true); }
SBK_TEST("top_model_cex_9", test_cex_9);

// rule 6: a write miss holds an MSHR, and a write of other bytes from a
// partition with an empty mask merges into it instead of going downstream
static void test_cex_3(Harness& h) {
  fill_latency(h, 150);
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  // the second write moves from the cycle of the first to long before the fill returns
  const int gaps[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 40, 100};
  int round = 0;
  for (int gap : gaps) {
    if (h.hung()) break;
    const int bank = round % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 30 + round, 1), y = h.line_in(bank, 30 + round, 2);
    round++;
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr core = h.make_write(0, 1, 3, burst_at(x << 6, 0, 3, kIncr));
    TxnPtr bypass = h.make_write(1, 2, 5, burst_at((x << 6) + 8, 0, 3, kIncr));
    core->not_before = h.env.cycle + 3;
    bypass->not_before = core->not_before + uint64_t(gap);
    run_concurrent(h, {core, bypass});
    h.quiesce(32);
    // the empty-mask write goes downstream only when it reached D first
    const bool bypass_first = writes_of(h, mark, x) > 0;
    if (gap >= 10 && bypass_first)
      h.env.fail("rule 6: write %d cycles behind the miss of line 0x%llx went downstream", gap, (unsigned long long)x);
    if (fills_of(h, mark, x) != 1) h.env.fail("rule 6: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
    replay(h, bypass_first ? std::vector<TxnPtr>{bypass, core} : std::vector<TxnPtr>{core, bypass});
    h.compare_downstream(mark, "rule 6: two writes of one missing line");
    h.exact_line_read(2, 3, 0, x);
    h.exact_line_read(2, 3, 3, y);
    memory_matches_model(h, {x}, "rule 6: write-back");
  }
}
SBK_TEST("top_model_cex_3", test_cex_3);

// DR-2 with a direct write: a read reaches D right behind a bypass write whose
// buffer entry is reserved but empty, and memory lets a read overtake a write
static void test_cex_4(Harness& h) {
  fill_latency(h, 20);
  write_response_latency(h, 120);
  h.mem->knobs.overtake = true;
  h.write_mask(5, 0x0000);
  h.commit_masks();
  int write_first = 0, read_first = 0;
  // the read moves from ahead of the write to well behind it
  for (int gap = -3; gap <= 12 && !h.hung(); gap++) {
    const int bank = (gap + 3) % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 60 + gap, 1);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr w = h.make_write(1, 2, 5, burst_at((x << 6) + 4 * uint64_t(gap + 3), 0, 2, kIncr));
    TxnPtr r = h.make_read(0, 1, 0, line_burst(x));
    w->not_before = h.env.cycle + 6;
    r->not_before = w->not_before + uint64_t(gap + 3) - 3;
    run_concurrent(h, {w, r});
    h.quiesce(32);
    const bool bypassed = writes_of(h, mark, x) > 0;
    if (bypassed) {
      write_first++;
      if (!read_has(*r, *w))
        h.env.fail("DR-2 direct write: read %d cycles behind the bypass write of line 0x%llx missed its bytes", gap,
                   (unsigned long long)x);
    } else {
      read_first++;
    }
    replay(h, bypassed ? std::vector<TxnPtr>{w, r} : std::vector<TxnPtr>{r, w});
    h.compare_downstream(mark, "DR-2 direct write");
    memory_matches_model(h, {x}, "DR-2 direct write");
    h.exact_line_read(3, 4, 0, x);
  }
  expect_both_sides(h, read_first, write_first, "DR-2 direct write");
}
SBK_TEST("top_model_cex_4", test_cex_4);

// DR-2 with a victim: a read of the victim line reaches D around the pass that
// evicts it, and memory answers the fill read before the write-back; HIT and
// MISS of the reading partition tell whether the read came before the pass
static void test_cex_5(Harness& h) {
  const int latency = 40;
  fill_latency(h, latency);
  write_response_latency(h, 150);
  h.mem->knobs.overtake = true;
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  int before = 0, after = 0;
  // the read moves from before the evicting pass to after it
  for (int delta = -4; delta <= 24 && !h.hung(); delta++) {
    const int bank = (delta + 4) % h.build.num_banks;
    const int set = 100 + delta;
    const int reader = delta % 2 ? 5 : 0;
    const uint64_t x = h.line_in(bank, set, 1), y = h.line_in(bank, set, 2);
    h.exact_line_write(0, 1, 3, x, ~0ull);
    const LineData dirty = h.model->way(bank, set, 0).data;
    h.quiesce(32);
    const uint32_t hit0 = h.reg_read(SBK_HIT_OFFSET(reader)), miss0 = h.reg_read(SBK_MISS_OFFSET(reader));
    const size_t mark = h.mem->log.size();
    TxnPtr evict = h.make_read(1, 2, 3, line_burst(y));
    TxnPtr r = h.make_read(2, 3, reader, line_burst(x));
    evict->not_before = h.env.cycle + 3;
    r->not_before = evict->not_before + uint64_t(latency + delta);
    run_concurrent(h, {evict, r});
    h.quiesce(32);
    h.run(32);
    const uint32_t hit = h.reg_read(SBK_HIT_OFFSET(reader)) - hit0, miss = h.reg_read(SBK_MISS_OFFSET(reader)) - miss0;
    if (hit + miss != 1) {
      h.env.fail("DR-2 victim: HIT[%d] rose by %u and MISS[%d] by %u for one read", reader, hit, reader, miss);
      continue;
    }
    before += hit;
    after += miss;
    if (!read_equals(*r, dirty))
      h.env.fail("DR-2 victim: read of line 0x%llx %d cycles after the evicting miss returned other data than the dirty line",
                 (unsigned long long)x, latency + delta);
    if (writes_of(h, mark, x) != 1) h.env.fail("DR-2 victim: %d write-backs of line 0x%llx", writes_of(h, mark, x), (unsigned long long)x);
    if (fills_of(h, mark, x) != 0)
      h.env.fail("DR-2 victim: line 0x%llx read from memory while its full entry waited for B", (unsigned long long)x);
    replay(h, hit ? std::vector<TxnPtr>{r, evict} : std::vector<TxnPtr>{evict, r});
    h.model->take_down_ops();
    memory_matches_model(h, {x, y}, "DR-2 victim");
    h.exact_line_read(0, 4, reader, x);
  }
  expect_both_sides(h, before, after, "DR-2 victim");
}
SBK_TEST("top_model_cex_5", test_cex_5);

// DR-4: more requests for one missing line than an entry has targets, from two ports
static void test_cex_6(Harness& h) {
  fill_latency(h, 200);
  struct Mix {
    int stores, reads;
  };
  const Mix mixes[] = {{12, 0}, {0, 12}, {6, 6}, {9, 9}};
  int round = 0;
  for (const Mix& m : mixes) {
    if (h.hung()) break;
    const uint64_t x = h.line_in(round % h.build.num_banks, 70 + round, 3);
    round++;
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    const uint64_t before = h.responses();
    std::vector<TxnPtr> txns;
    const uint64_t t0 = h.env.cycle + 3;
    uint64_t expected = 0;
    for (int i = 0; i < m.stores + m.reads; i++) {
      const int port = i % 2;
      TxnPtr t;
      if (i < m.stores)
        t = h.make_write(port, i / 2, 0, burst_at((x << 6) + uint64_t(5 * i % 64), 0, 0, kIncr));
      else
        t = h.make_read(port, i / 2, 0, burst_at((x << 6) + uint64_t(16 * (i % 4)), 0, 4, kIncr));
      t->not_before = t0 + uint64_t(i / 2);
      txns.push_back(t);
      expected++;
    }
    run_concurrent(h, txns);
    h.quiesce(32);
    if (h.responses() - before != expected)
      h.env.fail("DR-4 round %d: %" PRIu64 " responses for %" PRIu64 " requests", round, h.responses() - before, expected);
    if (fills_of(h, mark, x) != 1) h.env.fail("DR-4 round %d: %d fills of one line", round, fills_of(h, mark, x));
    replay(h, txns);
    h.compare_downstream(mark, "DR-4 two ports");
    h.exact_line_read(2, 1, 0, x);
  }
}
SBK_TEST("top_model_cex_6", test_cex_6);

// newest entry: a dirty line leaves as a full entry with a slow B, an
// empty-mask write of the line makes a partial entry, and a read follows
static void test_cex_8(Harness& h) {
  fill_latency(h, 20);
  write_response_latency(h, 150);
  h.mem->knobs.overtake = true;
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  int write_first = 0, read_first = 0;
  // the read moves from ahead of the bypass write to behind it
  for (int gap = -2; gap <= 10 && !h.hung(); gap++) {
    const int bank = (gap + 2) % h.build.num_banks;
    const int set = 150 + gap;
    const uint64_t x = h.line_in(bank, set, 1), y = h.line_in(bank, set, 2);
    h.exact_line_write(0, 1, 3, x, ~0ull);
    const LineData dirty = h.model->way(bank, set, 0).data;
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr evict = h.make_read(0, 2, 3, line_burst(y));
    run_concurrent(h, {evict});
    replay(h, {evict});
    h.run_until([&] { return writes_of(h, mark, x) == 1; }, 2000, "victim write-back");
    TxnPtr w = h.make_write(1, 3, 5, burst_at((x << 6) + 20, 1, 2, kIncr));
    TxnPtr r = h.make_read(2, 4, 0, line_burst(x));
    w->not_before = h.env.cycle + 3;
    r->not_before = w->not_before + uint64_t(gap + 2);
    run_concurrent(h, {w, r});
    h.quiesce(32);
    const bool bypassed = writes_of(h, mark, x) == 2;
    if (bypassed) {
      write_first++;
      if (!read_equals(*r, with_write(dirty, *w)))
        h.env.fail("newest entry: read of line 0x%llx behind a bypass write returned neither both writes",
                   (unsigned long long)x);
      if (fills_of(h, mark, x) != 1) h.env.fail("newest entry: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
      replay(h, {w, r});
    } else {
      read_first++;
      if (!read_equals(*r, dirty))
        h.env.fail("newest entry: read of line 0x%llx ahead of the bypass write returned other data than the victim",
                   (unsigned long long)x);
      if (fills_of(h, mark, x) != 0)
        h.env.fail("newest entry: line 0x%llx read from memory while its full entry waited for B", (unsigned long long)x);
      replay(h, {r, w});
    }
    h.model->take_down_ops();
    memory_matches_model(h, {x, y}, "newest entry");
    h.exact_line_read(3, 5, 0, x);
  }
  expect_both_sides(h, read_first, write_first, "newest entry");
}
SBK_TEST("top_model_cex_8", test_cex_8);

// preload of a line that another partition's miss is fetching
static void test_cex_10(Harness& h) {
  fill_latency(h, 300);
  h.write_mask(0, 0x00FF);
  h.write_mask(2, 0xFF00);
  h.commit_masks();
  // a preload with nothing in flight first, so that a missing lock engine is told apart
  const uint64_t alone = h.line_in(3 % h.build.num_banks, 220, 1);
  send_preload(h, 2, alone);
  if (!lock_done_within(h, 5000)) {
    h.env.fail("preload: a preload of one idle line did not complete");
    return;
  }
  h.quiesce(32);
  h.model->preload_line(2, alone);
  h.model->take_down_ops();
  expect_one_way(h, alone, "preload alone");
  for (int variant = 0; variant < 2 && !h.hung(); variant++) {
    const int bank = variant % h.build.num_banks;
    const int set = 200 + variant;
    const uint64_t x = h.line_in(bank, set, 1);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr miss = variant == 0 ? h.make_read(0, 1, 0, line_burst(x)) : h.make_write(0, 1, 0, burst_at((x << 6) + 8, 0, 3, kIncr));
    h.issue(miss);
    h.run_until([&] { return fills_of(h, mark, x) == 1; }, 2000, "fill request");
    send_preload(h, 2, x);
    if (miss->done) h.env.fail("preload: the fill finished before the preload started");
    if (!lock_done_within(h, 20000)) return;
    h.run_until([&] { return miss->done; }, 2000, "miss");
    h.quiesce(32);
    replay(h, {miss});
    h.model->preload_line(2, x);
    h.compare_downstream(mark, "preload behind a miss");
    if (fills_of(h, mark, x) != 1) h.env.fail("preload: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
    const uint32_t failed = h.reg_read(SBK_LOCK_FAIL_CNT_OFFSET);
    if (failed != 0) h.env.fail("preload: LOCK_FAIL_CNT %u, expected 0", failed);
    const int way = h.model->find_way(x);
    expect_one_way(h, x, "preload");
    const int tag_bits = h.tag_data_bits() - 7;
    const uint64_t entry = h.tag_entry(bank, set, way);
    const bool valid = (entry >> tag_bits) & 1, dirty = (entry >> (tag_bits + 1)) & 1;
    const bool locked = (entry >> (tag_bits + 2)) & 1;
    const int owner = int(entry >> (tag_bits + 3)) & 15;
    if (!valid || (entry & ((1ull << tag_bits) - 1)) != h.model->tag_of(x) || !locked || owner != 2 ||
        dirty != (variant == 1))
      h.env.fail("preload: way %d of bank %d set %d holds entry 0x%llx, expected line 0x%llx %s, locked and owned by 2",
                 way, bank, set, (unsigned long long)entry, (unsigned long long)x, variant ? "dirty" : "clean");
    for (int p : {0, 2}) {
      const uint32_t occ = h.reg_read(SBK_OCC_OFFSET(p));
      if (occ != h.model->counters(p).occ) h.env.fail("preload: OCC[%d] reads %u, the model has %u", p, occ, h.model->counters(p).occ);
    }
    // partition 2 fills every way of its mask; the locked line stays
    for (int t = 0; t < 10 && !h.hung(); t++) h.exact_line_read(1, 2, 2, h.line_in(bank, set, 0x10 + uint64_t(t)));
    Outcome o = Outcome::kMiss;
    h.exact_line_read(2, 3, 0, x, &o);
    if (o != Outcome::kHit) h.env.fail("preload: the model lost the locked line");
  }
}
SBK_TEST("top_model_cex_10", test_cex_10);

// write after read: a write of a missing line whose entry holds a read waits
// for the fill pass, and the read sees the line from before the write
static void test_cex_11(Harness& h) {
  fill_latency(h, 150);
  // the write moves from one cycle behind the read to well after its D
  for (int gap = 1; gap <= 16 && !h.hung(); gap++) {
    const int bank = gap % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 80 + gap, 5);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr r = h.make_read(0, 1, 0, line_burst(x));
    TxnPtr w = h.make_write(1, 2, 1, burst_at((x << 6) + 8 * uint64_t(gap % 8), 0, 3, kIncr));
    r->not_before = h.env.cycle + 3;
    w->not_before = r->not_before + uint64_t(gap);
    run_concurrent(h, {r, w});
    h.quiesce(32);
    const bool saw = read_has(*r, *w);
    // an uncontended bank takes a request to D within the 8 cycles of a hit, so a
    // write sent 10 or more cycles after the read is performed after it
    if (gap >= 10 && saw)
      h.env.fail("write after read: the read of line 0x%llx returned a write sent %d cycles later", (unsigned long long)x, gap);
    if (fills_of(h, mark, x) != 1) h.env.fail("write after read: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
    replay(h, saw ? std::vector<TxnPtr>{w, r} : std::vector<TxnPtr>{r, w});
    h.compare_downstream(mark, "write after read");
    h.exact_line_read(2, 3, 0, x);
  }
}
SBK_TEST("top_model_cex_11", test_cex_11);

// partial entry: a read miss of a line whose bypass write is downstream waits
// for that write's B, with memory that would let the read overtake it
static void test_cex_12(Harness& h) {
  fill_latency(h, 20);
  write_response_latency(h, 150);
  h.mem->knobs.overtake = true;
  h.write_mask(5, 0x0000);
  h.commit_masks();
  // the read follows the downstream write by 0 to 12 cycles, inside its B latency
  for (int k = 0; k <= 12 && !h.hung(); k++) {
    const int bank = k % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 170 + k, 1);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr w = h.make_write(1, 2, 5, burst_at((x << 6) + 2 * uint64_t(k), 0, 1, kIncr));
    h.issue(w);
    h.run_until([&] { return writes_of(h, mark, x) == 1; }, 2000, "bypass write downstream");
    TxnPtr r = h.make_read(0, 1, 0, line_burst(x));
    r->not_before = h.env.cycle + uint64_t(k);
    run_concurrent(h, {r});
    h.run_until([&] { return w->done; }, 2000, "bypass write");
    h.quiesce(32);
    if (!read_has(*r, *w))
      h.env.fail("partial entry: read of line 0x%llx issued %d cycles after its bypass write went downstream missed its bytes",
                 (unsigned long long)x, k);
    replay(h, {w, r});
    h.compare_downstream(mark, "partial entry");
    h.exact_line_read(3, 3, 0, x);
  }
}
SBK_TEST("top_model_cex_12", test_cex_12);

// two partial writes of one line from an empty-mask port, with a memory that
// completes writes in any order
static void test_cex_13(Harness& h) {
  h.mem->knobs.write_latency_min = 5;
  h.mem->knobs.write_latency_max = 120;
  h.mem->knobs.overtake = true;
  h.mem->knobs.aw_ready = 0.7;
  h.mem->knobs.w_ready = 0.7;
  h.write_mask(5, 0x0000);
  h.commit_masks();
  for (int round = 0; round < 12 && !h.hung(); round++) {
    const int bank = round % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 190 + round, 1);
    const uint64_t addr = (x << 6) + 8 * uint64_t(round % 8);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr first = h.make_write(1, 2, 5, burst_at(addr, 0, 3, kIncr));
    TxnPtr second = h.make_write(1, round % 2 ? 3 : 2, 5, burst_at(addr + (round % 3 == 2 ? 2 : 0), 0, round % 3 == 2 ? 1 : 3, kIncr));
    first->not_before = h.env.cycle + 3;
    second->not_before = first->not_before + uint64_t(round % 3);
    run_concurrent(h, {first, second});
    h.quiesce(32);
    if (writes_of(h, mark, x) != 2) h.env.fail("one line downstream: %d writes of line 0x%llx", writes_of(h, mark, x), (unsigned long long)x);
    const LineData want = with_write(with_write(h.model->memory().line(x), *first), *second);
    if (h.mem->image.line(x) != want)
      h.env.fail("one line downstream: memory of line 0x%llx does not end with the later write", (unsigned long long)x);
    replay(h, {first, second});
    h.compare_downstream(mark, "one line downstream");
    h.exact_line_read(0, 1, 0, x);
  }
}
SBK_TEST("top_model_cex_13", test_cex_13);

// kill and rewind: port 2 writes line x (a miss rejected for quota or for a
// full MSHR table), then hits line y, then writes the same bytes of x again,
// all to one bank queue; a reader that sees the write of y must see x written,
// and x must end with the later write
struct OrderRun {
  bool mshr_full;
  int issue;    // cycles from the blocking misses to the first write
  int spacing;  // cycles between the writes
};

static void queue_order(Harness& h, const std::vector<OrderRun>& runs) {
  const int latency = 120;
  fill_latency(h, latency);
  mshr_quota(h, 6, 1);
  int round = 0;
  int younger_seen = 0;
  for (const OrderRun& run : runs) {
    if (h.hung()) break;
    const int bank = round % h.build.num_banks;
    const int set = 10 + 4 * round;
    const uint64_t x = h.line_in(bank, set, 1), y = h.line_in(bank, set + 1, 1);
    round++;
    h.exact_line_read(0, 1, 0, y);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    std::vector<TxnPtr> blockers;
    const int count = run.mshr_full ? h.build.mshrs_per_bank : 1;
    for (int i = 0; i < count; i++)
      blockers.push_back(
          h.make_read(3, i % 16, run.mshr_full ? 1 : 6, line_burst(h.line_in(bank, set + 2 + i % 2, 0x40 + uint64_t(i)))));
    const uint64_t t0 = h.env.cycle + 3;
    for (const TxnPtr& t : blockers) {
      t->not_before = t0;
      h.issue(t);
    }
    TxnPtr older = h.make_write(2, 1, 6, burst_at(x << 6, 0, 3, kIncr));
    TxnPtr hitter = h.make_write(2, 2, 6, burst_at(y << 6, 0, 3, kIncr));
    TxnPtr later = h.make_write(2, 3, 6, burst_at(x << 6, 0, 3, kIncr));
    older->not_before = t0 + uint64_t(run.issue);
    hitter->not_before = older->not_before + uint64_t(run.spacing);
    later->not_before = hitter->not_before + uint64_t(run.spacing);
    std::vector<std::pair<TxnPtr, TxnPtr>> pairs;
    for (int i = 0; i < 16; i++) {
      TxnPtr ry = h.make_read(4, 7, 0, line_burst(y));
      TxnPtr rx = h.make_read(4, 7, 0, line_burst(x));
      ry->not_before = rx->not_before = older->not_before + uint64_t(10 * i);
      pairs.push_back({ry, rx});
    }
    std::vector<TxnPtr> all = {older, hitter, later};
    for (auto& p : pairs) {
      all.push_back(p.first);
      all.push_back(p.second);
    }
    run_concurrent(h, all);
    h.run_until([&] { return all_done(blockers); }, 5000, "blocking misses");
    h.quiesce(32);
    for (auto& p : pairs) {
      if (!read_has(*p.first, *hitter)) continue;
      younger_seen++;
      if (!read_has(*p.second, *older) && !read_has(*p.second, *later))
        h.env.fail("kill and rewind: a reader saw port 2's write of line 0x%llx but not its older write of line 0x%llx",
                   (unsigned long long)y, (unsigned long long)x);
    }
    replay(h, blockers);
    replay(h, {older, hitter, later});
    for (auto& p : pairs) replay(h, {p.first, p.second});
    h.compare_downstream(mark, "kill and rewind");
    h.exact_line_read(1, 3, 0, x);
    h.exact_line_read(1, 3, 0, y);
  }
  printf("kill and rewind: %d reader pairs saw the write of y\n", younger_seen);
  expect(h, younger_seen > 0, "kill and rewind: no reader saw the write of y, so the order check never applied");
}

// the first write reaches the bank from before the first blocking entry is
// released to well after it
static void test_cex_14(Harness& h) {
  std::vector<OrderRun> runs;
  for (int issue = 124; issue <= 156; issue += 4) runs.push_back({false, issue, 1});
  for (int issue = 128; issue <= 168; issue += 8) runs.push_back({true, issue, 1});
  queue_order(h, runs);
}
SBK_TEST("top_model_cex_14", test_cex_14);

// the writes enter the queue 0 to 8 cycles apart, so one run has the next
// request entering A in the cycle of the first one's reject
static void test_cex_21(Harness& h) {
  std::vector<OrderRun> runs;
  for (int spacing = 0; spacing <= 8; spacing++) runs.push_back({false, 20, spacing});
  queue_order(h, runs);
}
SBK_TEST("top_model_cex_21", test_cex_21);

// DR-1: two misses of one line 0 to 6 cycles apart; one fill, one copy
static void test_cex_15(Harness& h) {
  fill_latency(h, 40);
  for (int variant = 0; variant < 3 && !h.hung(); variant++) {
    // the second miss follows the first by 0 to 6 cycles, across its C-stage lookup
    for (int gap = 0; gap <= 6 && !h.hung(); gap++) {
      const int bank = (gap + variant) % h.build.num_banks;
      const uint64_t x = h.line_in(bank, 40 + gap + 8 * variant, 0x55);
      h.quiesce(32);
      const size_t mark = h.mem->log.size();
      TxnPtr a, b;
      if (variant == 0) {
        a = h.make_read(0, 1, 0, line_burst(x));
        b = h.make_read(1, 2, 1, line_burst(x));
      } else if (variant == 1) {
        a = h.make_read(2, 3, 2, line_burst(x));
        b = h.make_read(2, 4, 2, burst_at((x << 6) + 32, 1, 4, kIncr));
      } else {
        a = h.make_write(3, 5, 3, burst_at(x << 6, 0, 3, kIncr));
        b = h.make_write(4, 6, 4, burst_at((x << 6) + 40, 0, 3, kIncr));
      }
      a->not_before = h.env.cycle + 4;
      b->not_before = a->not_before + uint64_t(gap);
      run_concurrent(h, {a, b});
      h.quiesce(32);
      if (fills_of(h, mark, x) != 1)
        h.env.fail("DR-1 variant %d gap %d: %d fills of line 0x%llx", variant, gap, fills_of(h, mark, x), (unsigned long long)x);
      expect_one_way(h, x, "DR-1");
      replay(h, {a, b});
      h.compare_downstream(mark, "DR-1");
      h.exact_line_read(gap % kNumPorts, 7, 0, x);
    }
  }
}
SBK_TEST("top_model_cex_15", test_cex_15);

// DR-3: a byte store hit, then a full-word store, a read and a fill pass into
// the stored way, all from an empty-mask partition except the fill
static void test_cex_16(Harness& h) {
  const int latency = 40;
  fill_latency(h, latency);
  write_response_latency(h, 20);
  h.write_mask(3, 0x0001);
  h.write_mask(5, 0x0000);
  h.commit_masks();
  DownTimes times;
  times.watch(h);
  int all_before = 0, some_after = 0;
  // the stores move from well before the fill pass to after it
  for (int delta = -2; delta <= 22 && !h.hung(); delta++) {
    const int bank = (delta + 2) % h.build.num_banks;
    const int set = 210 + delta;
    const uint64_t x = h.line_in(bank, set, 1), y = h.line_in(bank, set, 2);
    h.exact_line_write(0, 1, 3, x, ~0ull);
    const LineData dirty = h.model->way(bank, set, 0).data;
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr fill = h.make_read(4, 1, 3, line_burst(y));
    TxnPtr byte = h.make_write(0, 2, 5, burst_at((x << 6) + 3 + 8 * uint64_t((delta + 2) % 8), 0, 0, kIncr));
    TxnPtr word = h.make_write(1, 3, 5, burst_at((x << 6) + 8 * uint64_t((delta + 3) % 8), 0, 3, kIncr));
    TxnPtr read = h.make_read(2, 4, 5, line_burst(x));
    fill->not_before = h.env.cycle + 3;
    byte->not_before = fill->not_before + uint64_t(latency + delta);
    word->not_before = byte->not_before + 1;
    read->not_before = byte->not_before + 2;
    run_concurrent(h, {fill, byte, word, read});
    h.quiesce(32);
    const LineData want = with_write(with_write(dirty, *byte), *word);
    if (h.mem->image.line(x) != want)
      h.env.fail("DR-3: memory of line 0x%llx does not hold the byte and the word stored %d cycles after the miss",
                 (unsigned long long)x, latency + delta);
    if (writes_of(h, mark, x) == 1)
      all_before++;
    else
      some_after++;
    replay(h, {byte, word, read, fill});
    h.model->take_down_ops();
    memory_matches_model(h, {x, y}, "DR-3");
    h.exact_line_read(3, 5, 0, y);
  }
  expect_both_sides(h, all_before, some_after, "DR-3");
}
SBK_TEST("top_model_cex_16", test_cex_16);

// DR-5: quota 1, and the partition's next miss reaches D around the cycle its
// only MSHR sends its last response
static void test_cex_17(Harness& h) {
  const int latency = 60;
  fill_latency(h, latency);
  mshr_quota(h, 7, 1);
  h.watchdog = 3000;
  DownTimes times;
  times.watch(h);
  int before = 0, after = 0;
  // the second miss moves from before the first one's response to after it
  for (int delta = -12; delta <= 12 && !h.hung(); delta++) {
    const int bank = (delta + 12) % h.build.num_banks;
    const uint64_t a = h.line_in(bank, 90 + delta + 12, 1), b = h.line_in(bank, 90 + delta + 12, 2);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr first = h.make_read(0, 1, 7, line_burst(a));
    TxnPtr second = h.make_read(1, 2, 7, line_burst(b));
    first->not_before = h.env.cycle + 3;
    second->not_before = first->not_before + uint64_t(latency + 14 + delta);
    run_concurrent(h, {first, second}, 5000);
    if (h.hung()) break;
    before += second->t_addr + 4 < times.fill_end(h, mark, a);
    after += second->t_addr > first->t_done;
    if (second->t_done > first->t_done + uint64_t(latency) + 60)
      h.env.fail("DR-5: the second miss answered %" PRIu64 " cycles after the first, more than a fill", second->t_done - first->t_done);
    h.quiesce(32);
    replay(h, {first, second});
    h.compare_downstream(mark, "DR-5");
  }
  expect_both_sides(h, before, after, "DR-5");
}
SBK_TEST("top_model_cex_17", test_cex_17);

// tag-write bubble and tag row forwarding: requests for a line right behind
// the fill pass that installs it; HIT and MISS of the reading partition tell
// whether its read came before the install (a write behind a read target
// always waits for the install)
static void behind_install(Harness& h, int variant) {
  const int latency = 40;
  fill_latency(h, latency);
  DownTimes times;
  times.watch(h);
  int before = 0, after = 0;
  // the second request moves from before the install to well after it
  for (int delta = -2; delta <= 22 && !h.hung(); delta++) {
    const int bank = (delta + 2) % h.build.num_banks;
    const int set = 110 + delta + 30 * variant;
    const uint64_t x = h.line_in(bank, set, 1), z = h.line_in(bank, set, 2);
    h.quiesce(32);
    const int reader = variant ? 2 : 1;
    const uint32_t hit0 = h.reg_read(SBK_HIT_OFFSET(reader)), miss0 = h.reg_read(SBK_MISS_OFFSET(reader));
    const size_t mark = h.mem->log.size();
    TxnPtr miss = h.make_read(0, 1, 0, line_burst(x));
    miss->not_before = h.env.cycle + 3;
    const uint64_t t = miss->not_before + uint64_t(latency + delta);
    std::vector<TxnPtr> txns = {miss};
    TxnPtr probe;
    if (variant == 0) {
      probe = h.make_read(1, 2, 1, line_burst(x));
      probe->not_before = t;
      txns.push_back(probe);
    } else {
      probe = h.make_write(1, 2, 1, burst_at((x << 6) + 16, 0, 3, kIncr));
      probe->not_before = t;
      TxnPtr read = h.make_read(2, 3, 2, line_burst(x));
      read->not_before = t + 1;
      TxnPtr other = h.make_read(3, 4, 3, line_burst(z));
      other->not_before = t + 1;
      txns.push_back(probe);
      txns.push_back(read);
      txns.push_back(other);
    }
    run_concurrent(h, txns);
    h.quiesce(32);
    h.env.note("install delta %d: miss AR %" PRIu64 " fill end %" PRIu64 " first R %" PRIu64 ", probe at %" PRIu64 " done %" PRIu64,
               delta, miss->t_addr, times.fill_end(h, mark, x), miss->t_first, probe->t_addr, probe->t_done);
    h.run(32);
    const uint32_t hit = h.reg_read(SBK_HIT_OFFSET(reader)) - hit0, missed = h.reg_read(SBK_MISS_OFFSET(reader)) - miss0;
    if (hit + missed != 1)
      h.env.fail("install: HIT[%d] rose by %u and MISS[%d] by %u for one request", reader, hit, reader, missed);
    before += missed;
    after += hit;
    if (fills_of(h, mark, x) != 1) h.env.fail("install: %d fills of line 0x%llx", fills_of(h, mark, x), (unsigned long long)x);
    expect_one_way(h, x, "install");
    replay(h, txns);
    h.compare_downstream(mark, "install");
    h.exact_line_read(4, 5, 0, x);
  }
  expect_both_sides(h, before, after, variant ? "tag row forwarding" : "tag-write bubble");
}

static void test_cex_18(Harness& h) { behind_install(h, 0); }
SBK_TEST("top_model_cex_18", test_cex_18);

static void test_cex_19(Harness& h) { behind_install(h, 1); }
SBK_TEST("top_model_cex_19", test_cex_19);

// rank forwarding: two dirty ways, and a read hit of the older one reaches D
// around the fill pass that chooses between them; HIT and MISS of the empty-mask
// reader tell whether the read came before the pass
static void test_cex_20(Harness& h) {
  const int latency = 40;
  fill_latency(h, latency);
  write_response_latency(h, 60);
  h.write_mask(4, 0x0003);
  h.write_mask(8, 0x0000);
  h.commit_masks();
  int hits = 0, misses = 0;
  // the hit moves from well before the fill pass to after it
  for (int delta = -2; delta <= 22 && !h.hung(); delta++) {
    const int bank = (delta + 2) % h.build.num_banks;
    const int set = 230 + delta;
    const uint64_t p = h.line_in(bank, set, 1), q = h.line_in(bank, set, 2), z = h.line_in(bank, set, 3);
    h.exact_line_write(0, 1, 4, p, ~0ull);
    h.exact_line_write(0, 1, 4, q, ~0ull);
    h.quiesce(32);
    const uint32_t hit0 = h.reg_read(SBK_HIT_OFFSET(8)), miss0 = h.reg_read(SBK_MISS_OFFSET(8));
    const size_t mark = h.mem->log.size();
    TxnPtr fill = h.make_read(1, 2, 4, line_burst(z));
    TxnPtr touch = h.make_read(2, 3, 8, line_burst(p));
    fill->not_before = h.env.cycle + 3;
    touch->not_before = fill->not_before + uint64_t(latency + delta);
    run_concurrent(h, {fill, touch});
    h.quiesce(32);
    h.run(32);
    const uint32_t hit = h.reg_read(SBK_HIT_OFFSET(8)) - hit0, miss = h.reg_read(SBK_MISS_OFFSET(8)) - miss0;
    if (hit + miss != 1) {
      h.env.fail("rank forwarding: HIT[8] rose by %u and MISS[8] by %u for one read", hit, miss);
      continue;
    }
    const uint64_t victim = hit ? q : p;
    if (writes_of(h, mark, victim) != 1 || writes_of(h, mark, hit ? p : q) != 0)
      h.env.fail("rank forwarding: the read %s line 0x%llx, but the fill wrote back line 0x%llx %d times and line 0x%llx %d times",
                 hit ? "hit" : "missed", (unsigned long long)p, (unsigned long long)victim, writes_of(h, mark, victim),
                 (unsigned long long)(hit ? p : q), writes_of(h, mark, hit ? p : q));
    hits += hit;
    misses += miss;
    replay(h, hit ? std::vector<TxnPtr>{touch, fill} : std::vector<TxnPtr>{fill, touch});
    h.model->take_down_ops();
    memory_matches_model(h, {p, q}, "rank forwarding");
    h.exact_line_read(3, 4, 4, hit ? p : q);
  }
  expect_both_sides(h, hits, misses, "rank forwarding");
}
SBK_TEST("top_model_cex_20", test_cex_20);

// data RAM booking: a hit one cycle behind a fill pass with a dirty victim, and
// hits one to six cycles behind a byte store and a full-word store
static void test_cex_22(Harness& h) {
  const int latency = 40;
  fill_latency(h, latency);
  h.write_mask(3, 0x0001);
  h.commit_masks();
  const int bank = 2 % h.build.num_banks;
  const uint64_t resident = h.line_in(bank, 250, 1);
  h.exact_line_write(0, 1, 0, resident, ~0ull);
  DownTimes times;
  times.watch(h);
  int before = 0, after = 0;
  // the hit moves from before the dirty fill pass to after it
  for (int delta = -2; delta <= 22 && !h.hung(); delta++) {
    const int set = 10 + delta + 2;
    const uint64_t x = h.line_in(bank, set, 1), y = h.line_in(bank, set, 2);
    h.exact_line_write(0, 1, 3, x, ~0ull);
    h.quiesce(32);
    const size_t mark = h.mem->log.size();
    TxnPtr fill = h.make_read(1, 2, 3, line_burst(y));
    TxnPtr hit = h.make_read(2, 3, 0, line_burst(resident));
    fill->not_before = h.env.cycle + 3;
    hit->not_before = fill->not_before + uint64_t(latency + delta);
    run_concurrent(h, {fill, hit});
    h.quiesce(32);
    before += hit->t_addr + 4 < times.fill_end(h, mark, y);
    after += hit->t_addr > fill->t_first;
    replay(h, {fill, hit});
    h.compare_downstream(mark, "booking behind a dirty fill");
    memory_matches_model(h, {x}, "booking behind a dirty fill");
  }
  expect_both_sides(h, before, after, "booking behind a dirty fill");
  // the hits follow the store by 0 to 6 cycles, across its merge write
  for (int gap = 0; gap <= 6 && !h.hung(); gap++) {
    for (int full = 0; full < 2 && !h.hung(); full++) {
      const uint64_t s = h.line_in(bank, 40 + gap, 1);
      h.exact_line_read(0, 1, 0, s);
      h.quiesce(32);
      const size_t mark = h.mem->log.size();
      TxnPtr store = h.make_write(0, 2, 0, burst_at((s << 6) + 8 * uint64_t(gap) + (full ? 0 : 5), 0, full ? 3 : 0, kIncr));
      TxnPtr same = h.make_read(1, 3, 0, line_burst(s));
      TxnPtr other = h.make_read(2, 4, 0, line_burst(resident));
      store->not_before = h.env.cycle + 3;
      same->not_before = store->not_before + uint64_t(gap);
      other->not_before = store->not_before + uint64_t(gap) + 1;
      run_concurrent(h, {store, same, other});
      h.quiesce(32);
      replay(h, {store, same, other});
      h.compare_downstream(mark, "booking behind a store");
      h.exact_line_read(3, 5, 0, s);
    }
  }
  h.exact_line_read(3, 5, 0, resident);
}
SBK_TEST("top_model_cex_22", test_cex_22);

}  // namespace sbk
