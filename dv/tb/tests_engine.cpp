#include <algorithm>
#include <cinttypes>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

void expect_outcome(Harness& h, Outcome got, Outcome want, const char* step) {
  if (got != want) h.env.fail("%s: model outcome %s, the sequence needs %s", step, outcome_name(got), outcome_name(want));
}

// the model's view of a line: in a way of the mask, locked and owned as the test needs
void expect_locked(Harness& h, uint64_t line, int owner, uint32_t mask, const char* step) {
  const int way = h.model->find_way(line);
  if (way < 0) {
    h.env.fail("%s: the model does not hold line %llx", step, (unsigned long long)line);
    return;
  }
  const CacheModel::Way& w = h.model->way(h.model->bank_of(line), h.model->set_of(line), way);
  if (!w.locked || w.owner != owner || !((mask >> way) & 1))
    h.env.fail("%s: the model holds line %llx in way %d, locked %d, owner %d", step, (unsigned long long)line, way,
               int(w.locked), w.owner);
}

bool same_data(Harness& h, const AxiTxn& t, const ReadResult& want, const char* step) {
  for (size_t n = 0; n < t.rdata.size(); n++) {
    if (t.rresp[n] != want.beat_resp[n]) {
      h.env.fail("%s beat %zu: RRESP %d, model %d", step, n, t.rresp[n], want.beat_resp[n]);
      return false;
    }
    if (t.rdata[n] != want.beat_data[n]) {
      h.env.fail("%s beat %zu: data differs from the model", step, n);
      return false;
    }
  }
  return true;
}

void wait_txn(Harness& h, const TxnPtr& t, const char* what) {
  h.run_until([&] { return t->done; }, 200000, what);
}

// lock request for a line held in another partition's way, with clean and dirty victims, then
// a read sent around the relocation (DR-3)
void lock_relocate(Harness& h) {
  set_masks(h, {{0, 0x00FF}, {1, 0xFF00}});
  const int banks = h.build.num_banks;
  Outcome o = Outcome::kHit;
  for (int round = 0; round < 8 && !h.hung(); round++) {
    const int bank = round % banks;
    const int set = 20 + round;
    const uint64_t x = h.line_in(bank, set, 0x200);
    h.exact_line_write(1, 1, 1, x, ~0ull, &o);
    expect_outcome(h, o, Outcome::kMiss, "line written by partition 1");
    if (round & 1)
      for (int t = 0; t < 8; t++) h.exact_line_write(0, 2, 0, h.line_in(bank, set, 0x300 + uint64_t(t)), 0x00FF00FF00FF00FFull);
    exact_preload(h, 0, byte_addr(x), line_end(x));
    expect_locked(h, x, 0, 0x00FF, "relocation");
    h.exact_line_read(1, 3, 1, x, &o);
    expect_outcome(h, o, Outcome::kHit, "read after the relocation");
    for (int t = 0; t < 9; t++) h.exact_line_read(0, 4, 0, h.line_in(bank, set, 0x400 + uint64_t(t)));
    h.exact_line_read(2, 5, 1, x, &o);
    expect_outcome(h, o, Outcome::kHit, "locked line after pressure");
    // the relocated line kept its dirty bit, so a clean writes it back
    exact_maint(h, kClean, kRange, 0, 0, 0, 0, byte_addr(x), line_end(x));
  }

  int64_t earliest = 1 << 30, latest = -(1 << 30);
  for (int delay = 0; delay <= 30 && !h.hung(); delay += 2) {
    const int bank = (delay / 2) % banks;
    const int set = 60 + delay / 2;
    const uint64_t x = h.line_in(bank, set, 0x500);
    h.exact_line_write(1, 1, 1, x, ~0ull);
    if (delay & 2)
      for (int t = 0; t < 8; t++) h.exact_line_write(0, 2, 0, h.line_in(bank, set, 0x600 + uint64_t(t)), ~0ull);
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    TxnPtr rd = h.make_read(2, 6, 1, line_burst(x));
    rd->not_before = h.env.cycle + uint64_t(delay);
    h.issue(rd);
    h.start_lock(kPreload, 0, byte_addr(x), line_end(x));
    const uint64_t command = h.env.cycle;
    h.wait_done(SBK_LOCK_STATUS_OFFSET, 100000, "relocation");
    wait_txn(h, rd, "read around the relocation");
    earliest = std::min(earliest, int64_t(rd->t_addr) - int64_t(command));
    latest = std::max(latest, int64_t(rd->t_addr) - int64_t(command));
    // the read returns the same line before or after the move
    h.model->preload(0, byte_addr(x), line_end(x));
    const ReadResult want = h.model->read(2, 6, 1, line_burst(x), false);
    same_data(h, *rd, want, "read around the relocation");
    expect_locked(h, x, 0, 0x00FF, "relocation under a read");
    settle_and_compare(h, mark, "relocation under a read");
    h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, "relocation under a read");
  }
  printf("reads around the relocation: AR from %" PRId64 " to %" PRId64 " cycles after the LOCK_CMD write\n", earliest,
         latest);
  h.check_counters("relocations");
}

// a partition whose ways are all locked: a third preload per set fails, misses bypass, and
// another partition's fills evict only unlocked lines
void lock_all_ways(Harness& h) {
  const int part = 2, other = 3;
  set_masks(h, {{part, 0x0003}, {other, 0xFFFF & ((1u << h.build.num_ways) - 1)}});
  const uint64_t sets = uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
  uint32_t fails = 0;
  // one line per set in each command, so the order of fills within a set is fixed
  for (int pass = 0; pass < 3 && !h.hung(); pass++) {
    const uint64_t first = h.line_in(0, 0, 0x600 + uint64_t(pass));
    exact_preload(h, part, byte_addr(first), byte_addr(first + sets) - 1, &fails);
    const uint32_t want = pass < 2 ? 0u : uint32_t(sets);
    if (fails != want) h.env.fail("pass %d: the model counts %u failures, the sequence needs %u", pass, fails, want);
  }
  Outcome o = Outcome::kHit;
  for (int bank = 0; bank < h.build.num_banks && !h.hung(); bank++) {
    for (int set : {3, 100, 255}) {
      h.exact_line_read(0, 1, part, h.line_in(bank, set, 0x700), &o);
      expect_outcome(h, o, Outcome::kBypass, "read miss with every way locked");
      h.exact_line_write(1, 2, part, h.line_in(bank, set, 0x701), 0x00000000FFFF0000ull, &o);
      expect_outcome(h, o, Outcome::kBypass, "write miss with every way locked");
      h.exact_line_write(1, 3, part, h.line_in(bank, set, 0x702), ~0ull, &o);
      expect_outcome(h, o, Outcome::kBypass, "full write miss with every way locked");
    }
  }
  const int bank = h.build.num_banks - 1;
  for (int t = 0; t < h.build.num_ways + 4 && !h.hung(); t++)
    h.exact_line_read(2, 4, other, h.line_in(bank, 5, 0x800 + uint64_t(t)));
  for (int pass = 0; pass < 2 && !h.hung(); pass++) {
    h.exact_line_read(3, 5, other, h.line_in(bank, 5, 0x600 + uint64_t(pass)), &o);
    expect_outcome(h, o, Outcome::kHit, "locked line after another partition's fills");
  }
  h.check_counters("every way locked");
}

// a release sweep racing with misses of the same partition to the same sets
void lock_release_race(Harness& h) {
  const int part = 4;
  set_masks(h, {{part, 0x0003}});
  const uint64_t sets = uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
  for (int pass = 0; pass < 2 && !h.hung(); pass++) {
    const uint64_t first = h.line_in(0, 0, 0x900 + uint64_t(pass));
    exact_preload(h, part, byte_addr(first), byte_addr(first + sets) - 1);
  }
  std::vector<uint64_t> pool;
  for (int bank = 0; bank < h.build.num_banks; bank++)
    for (int set = 0; set < h.build.sets_per_bank; set += 8)
      for (int t = 0; t < 4; t++) pool.push_back(h.line_in(bank, set, 0x9A0 + uint64_t(t)));
  std::vector<TrafficMix> mixes(kNumPorts);
  for (TrafficMix& m : mixes) {
    m.lines = pool;
    m.partitions = {part};
    m.write_share = 0.4;
  }
  TrafficRunner runner(h, mixes);
  runner.start(600);
  bool sent = false;
  runner.every_cycle = [&] {
    if (!sent && runner.issued > 400) {
      h.reg_write_async(SBK_LOCK_CMD_OFFSET, (uint32_t(kRelease) << SBK_LOCK_CMD_CMD_SHIFT) |
                                                 (uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT));
      sent = true;
    }
  };
  runner.run(2000000);
  h.wait_done(SBK_LOCK_STATUS_OFFSET, 200000, "release under traffic");

  // once released, a miss of the partition installs its line, so a second read sends no fill
  for (int bank = 0; bank < h.build.num_banks && !h.hung(); bank++) {
    for (int set : {1, 77, 200}) {
      const uint64_t line = h.line_in(bank, set, 0x9F0);
      if (!h.quiesce()) return;
      const size_t mark = h.mem->log.size();
      for (int n = 0; n < 2; n++) {
        TxnPtr t = h.make_read(0, 1, part, line_burst(line));
        h.issue(t);
        wait_txn(h, t, "read after the release");
      }
      h.quiesce();
      if (fills_of(h, mark, line) != 1)
        h.env.fail("bank %d set %d: %d fills for two reads after the release, expected one", bank, set,
                   fills_of(h, mark, line));
    }
  }
}

// preload meeting a port miss in flight, and port requests meeting a preload's fill (DR-16)
void lock_preload_vs_miss(Harness& h) {
  set_masks(h, {{0, 0x00FF}, {1, 0xFF00}});
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 200;
  const int banks = h.build.num_banks;
  const int offsets[] = {0, 4, 20, 60, 150};
  int round = 0;
  for (int offset : offsets) {
    if (h.hung()) return;
    // port miss first, preload while its fill is out
    {
      const uint64_t x = h.line_in(round % banks, 30 + round, 0xA00);
      round++;
      if (!h.quiesce()) return;
      h.model->take_down_ops();
      const size_t mark = h.mem->log.size();
      TxnPtr rd = h.make_read(1, 2, 1, line_burst(x));
      h.issue(rd);
      h.run_until([&] { return rd->addr_done; }, 1000, "read address");
      h.run(uint64_t(offset));
      h.lock_command(kPreload, 0, byte_addr(x), line_end(x));
      wait_txn(h, rd, "read ahead of the preload");
      const ReadResult want = h.model->read(1, 2, 1, line_burst(x), false);
      h.model->preload(0, byte_addr(x), line_end(x));
      same_data(h, *rd, want, "read ahead of the preload");
      expect_locked(h, x, 0, 0x00FF, "preload after a port miss");
      settle_and_compare(h, mark, "preload after a port miss");
      if (fills_of(h, mark, x) != 1) h.env.fail("line %llx fetched %d times", (unsigned long long)x, fills_of(h, mark, x));
      h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, "preload after a port miss");
    }
    // preload first, then a port read and a port write of the line while the preload's fill is out
    for (int kind = 0; kind < 2 && !h.hung(); kind++) {
      const uint64_t x = h.line_in(round % banks, 30 + round, 0xA00);
      round++;
      if (!h.quiesce()) return;
      h.model->take_down_ops();
      const size_t mark = h.mem->log.size();
      h.start_lock(kPreload, 0, byte_addr(x), line_end(x));
      h.run(uint64_t(offset));
      TxnPtr t = kind == 0 ? h.make_read(1, 3, 1, line_burst(x)) : h.make_write(1, 3, 1, line_burst(x));
      if (kind == 1) h.fill_write(*t, true);
      h.issue(t);
      h.wait_done(SBK_LOCK_STATUS_OFFSET, 100000, "preload ahead of a port request");
      wait_txn(h, t, "port request behind the preload");
      h.model->preload(0, byte_addr(x), line_end(x));
      if (kind == 0) {
        const ReadResult want = h.model->read(1, 3, 1, line_burst(x), false);
        same_data(h, *t, want, "read behind the preload");
      } else {
        const WriteResult want = h.model->write(1, 3, 1, line_burst(x), false, t->wdata, t->wstrb);
        if (t->bresp != want.bresp) h.env.fail("write behind the preload: BRESP %d, model %d", t->bresp, want.bresp);
      }
      expect_locked(h, x, 0, 0x00FF, "port request behind a preload");
      settle_and_compare(h, mark, "port request behind a preload");
      if (fills_of(h, mark, x) != 1) h.env.fail("line %llx fetched %d times", (unsigned long long)x, fills_of(h, mark, x));
      // a merged write leaves the line dirty
      if (kind == 1) exact_maint(h, kClean, kRange, 0, 0, 0, 0, byte_addr(x), line_end(x));
    }
  }
}

// SUSPEND while idle, in the middle of a preload and in the middle of a release; a PRELOAD
// written while the engine is busy is ignored
void lock_suspend(Harness& h) {
  const int part = 0, probe = 15;
  set_masks(h, {{part, 0x00FF}, {probe, 0x0000}});
  h.lock_command(kSuspend, part);
  h.model->error_log().irq_status |= 1u << CacheModel::kIrqLockDone;
  h.check_error_log("suspend while idle");

  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  const uint64_t sets = uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
  const uint64_t first = h.line_in(0, 0, 0xB00);
  h.start_lock(kPreload, part, byte_addr(first), byte_addr(first + sets) - 1);
  h.run(200);
  h.reg_write(SBK_LOCK_CMD_OFFSET, (uint32_t(kPreload) << SBK_LOCK_CMD_CMD_SHIFT) | (1u << SBK_LOCK_CMD_PARTITION_SHIFT));
  h.run(200);
  h.lock_command(kSuspend, part);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;

  std::vector<uint64_t> lines;
  for (uint64_t i = 0; i < sets; i++) lines.push_back(first + i);
  const std::vector<bool> held = probe_lines(h, probe, lines);
  size_t done = 0;
  while (done < held.size() && held[done]) done++;
  size_t stray = 0;
  for (size_t i = done; i < held.size(); i++) stray += held[i];
  printf("suspend: %zu of %zu lines preloaded before it took effect\n", done, held.size());
  if (done == 0 || done == held.size()) h.env.fail("suspend: %zu of %zu lines preloaded, not in the middle", done, held.size());
  if (stray) h.env.fail("suspend: %zu lines after the first unlocked one are held", stray);
  if (done) h.model->preload(part, byte_addr(first), byte_addr(first + done) - 1);
  for (size_t i = 0; i < lines.size(); i++) model_read(h, int(i % 5), 15, probe, lines[i]);
  h.model->take_down_ops();
  h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, "suspended preload");
  h.check_error_log("suspended preload");
  // the preloaded lines stay locked under pressure
  const size_t banks = size_t(h.build.num_banks);
  for (int set : {0, 1}) {
    if (size_t(set) * banks >= done) continue;
    for (int t = 0; t < 9 && !h.hung(); t++) h.exact_line_read(0, 4, part, h.line_in(0, set, 0xB80 + uint64_t(t)));
    Outcome o = Outcome::kHit;
    h.exact_line_read(1, 4, part, h.line_in(0, set, 0xB00), &o);
    expect_outcome(h, o, Outcome::kHit, "locked line after a suspended preload");
  }

  // suspend a release, then release the rest; the ranks come out as after one release
  h.start_lock(kRelease, part);
  h.run(40);
  h.lock_command(kSuspend, part);
  exact_release(h, part);
  for (int set : {2, 3, 200}) {
    if (size_t(set) * banks >= done) continue;
    for (int t = 0; t < 9 && !h.hung(); t++) h.exact_line_read(0, 4, part, h.line_in(0, set, 0xBC0 + uint64_t(t)));
  }
  h.check_error_log("after the release");
  h.check_counters("suspended commands");
}

// a preload of a line that another partition holds locked fails and leaves it alone
void lock_other_partition(Harness& h) {
  set_masks(h, {{0, 0x00FF}, {1, 0xFF00}});
  Outcome o = Outcome::kHit;
  for (int bank = 0; bank < h.build.num_banks && !h.hung(); bank++) {
    const uint64_t x = h.line_in(bank, 140, 0xC00);
    exact_preload(h, 0, byte_addr(x), line_end(x));
    uint32_t fails = 0;
    exact_preload(h, 1, byte_addr(x), line_end(x), &fails);
    if (fails != 1) h.env.fail("the model counts %u failures for a line locked by another partition", fails);
    expect_locked(h, x, 0, 0x00FF, "line locked by another partition");
    h.exact_line_write(1, 2, 1, x, 0x0F0F0F0F0F0F0F0Full, &o);
    expect_outcome(h, o, Outcome::kHit, "write of a locked line");
    exact_release(h, 1);
    for (int t = 0; t < 9 && !h.hung(); t++) h.exact_line_read(0, 4, 0, h.line_in(bank, 140, 0xC10 + uint64_t(t)));
    h.exact_line_read(2, 3, 1, x, &o);
    expect_outcome(h, o, Outcome::kHit, "locked line after another partition's release");
    exact_release(h, 0);
    for (int t = 0; t < 9 && !h.hung(); t++) h.exact_line_read(0, 4, 0, h.line_in(bank, 140, 0xC20 + uint64_t(t)));
  }
  h.check_error_log("preloads of locked lines");
  h.check_counters("preloads of locked lines");
}

// ranges over every bank, empty and one-line ranges, and a range larger than the cache
void lock_ranges(Harness& h) {
  set_masks(h, {{0, 0x00FF}, {5, 0x8000}});
  const uint64_t a = h.line_in(0, 150, 0xD00);
  exact_preload(h, 0, byte_addr(a) + 40, byte_addr(a + 8) + 3);
  exact_preload(h, 0, byte_addr(a + 20) + 8, byte_addr(a + 20) + 2);
  exact_preload(h, 0, byte_addr(a + 30), byte_addr(a + 29));
  exact_preload(h, 0, byte_addr(a + 40), byte_addr(a + 10));
  h.check_error_log("preload ranges");

  // 17 lines for every set into a one-way mask that no other line uses: one locked, sixteen
  // failures per set
  const uint64_t sets = uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
  const uint64_t first = h.line_in(0, 0, 0xE00);
  const uint64_t count = 17 * sets;
  h.lock_command(kPreload, 5, byte_addr(first), byte_addr(first + count) - 1, 400000);
  h.quiesce();
  h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, uint32_t(16 * sets), "preload larger than the cache");
  h.run(32);
  h.expect_reg(SBK_OCC_OFFSET(5), uint32_t(sets), "preload larger than the cache");
}

// every operation and scope against dirty, clean, locked and absent lines, in model order
void maint_ops(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = 100;
  h.mem->knobs.write_latency_max = 200;
  const int ways = h.build.num_ways;
  set_masks(h, {{1, 0xFF00 & ((1u << ways) - 1)}});
  int combo = 0;
  for (int op : {kClean, kInvalidate, kCleanInvalidate}) {
    for (int scope : {kRange, kSetWay, kPartition}) {
      if (h.hung()) return;
      const int part = 6 + combo % 8;
      set_masks(h, {{part, 0x00FF}});
      // dirty, clean, locked clean, locked dirty and absent, on consecutive lines; each combination
      // takes its own tag, because its last lines reach the set of the next one's first
      const uint64_t base = h.line_in(combo % h.build.num_banks, 160 + combo, 0xE00 + 0x10 * uint64_t(combo));
      const uint64_t dirty = base, clean = base + 1, locked = base + 2, locked_dirty = base + 3, absent = base + 4;
      h.exact_line_write(0, 1, part, dirty, 0x00FFFF00000000FFull);
      h.exact_line_read(0, 2, part, clean);
      exact_preload(h, part, byte_addr(locked), line_end(locked_dirty));
      h.exact_line_write(1, 3, part, locked_dirty, ~0ull);
      // a line of another partition in the same sets, which only SET_WAY may touch
      const uint64_t bystander = base + 4 * uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank);
      h.exact_line_write(2, 4, 1, bystander, ~0ull);

      for (uint64_t line : {dirty, clean, locked, locked_dirty}) {
        const int way = h.model->find_way(line);
        if (way < 0 || h.model->way(h.model->bank_of(line), h.model->set_of(line), way).owner != part)
          h.env.fail("maintenance op %d scope %d: line 0x%llx is not held by partition %d", op, scope,
                     (unsigned long long)line, part);
      }
      if (h.model->find_way(absent) >= 0)
        h.env.fail("maintenance op %d scope %d: line 0x%llx is present", op, scope, (unsigned long long)absent);
      if (scope == kRange) {
        exact_maint(h, op, kRange, 0, 0, 0, 0, byte_addr(dirty), line_end(absent));
      } else if (scope == kPartition) {
        exact_maint(h, op, kPartition, part, 0, 0, 0);
      } else {
        for (uint64_t line : {dirty, clean, locked, locked_dirty, absent}) {
          const int bank = h.model->bank_of(line), set = h.model->set_of(line);
          int way = h.model->find_way(line);
          if (way < 0) {
            // an invalid way of the absent line's set
            for (int w = ways - 1; w >= 0 && way < 0; w--)
              if (!h.model->way(bank, set, w).valid) way = w;
          }
          if (way >= 0) exact_maint(h, op, kSetWay, 0, bank, set, way);
        }
      }
      // what is left hits, what went misses, and locked lines resist pressure
      for (uint64_t line : {dirty, clean, locked, locked_dirty, absent, bystander}) h.exact_line_read(3, 5, part, line);
      for (uint64_t line : {locked, locked_dirty}) {
        if (h.model->find_way(line) < 0) continue;
        const int bank = h.model->bank_of(line), set = h.model->set_of(line);
        for (int t = 0; t < 9 && !h.hung(); t++) h.exact_line_read(4, 6, part, h.line_in(bank, set, 0xF80 + uint64_t(t)));
      }
      combo++;
    }
  }
  h.check_error_log("maintenance operations");
  h.check_counters("maintenance operations");
}

// maintenance under random port reads of the same lines and writes of other lines in the same
// sets; DONE is compared with memory for the lines that no port writes
void maint_traffic(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = 30;
  h.mem->knobs.write_latency_max = 150;
  for (auto& p : h.ports) {
    p->knobs.r_ready = 0.7;
    p->knobs.b_ready = 0.7;
  }
  std::vector<uint64_t> targets, others;
  for (int bank = 0; bank < h.build.num_banks; bank++)
    for (int set = 0; set < 16; set++) {
      targets.push_back(h.line_in(bank, set, 0x1000));
      for (int t = 0; t < 3; t++) others.push_back(h.line_in(bank, set, 0x1100 + uint64_t(t)));
    }
  // targets belong to partition 0 and the other lines to partition 1, so that a partition
  // operation on 0 acts on the targets alone
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const int op = round % 3 == 0 ? kClean : round % 3 == 1 ? kCleanInvalidate : kInvalidate;
    const int scope = round < 3 ? kRange : kPartition;
    // dirty every target first, except before an invalidate, which would drop the data
    if (op != kInvalidate) {
      for (uint64_t line : targets) h.issue(h.make_write(int(line % 5), 1, 0, line_burst(line)));
    } else {
      for (uint64_t line : targets) h.issue(h.make_read(int(line % 5), 1, 0, line_burst(line)));
      h.drain();
      h.maint_command(kClean, kRange, 0, byte_addr(targets.front()), line_end(targets.back()));
    }
    h.drain();
    h.quiesce();
    std::vector<TrafficMix> mixes(kNumPorts);
    for (int p = 0; p < kNumPorts; p++) {
      mixes[size_t(p)].lines = p < 3 ? targets : others;
      mixes[size_t(p)].write_share = p < 3 ? 0.0 : 0.6;
      mixes[size_t(p)].partitions = {p < 3 ? 0 : 1};
    }
    TrafficRunner runner(h, mixes);
    runner.start(300);
    bool started = false;
    runner.every_cycle = [&] {
      if (!started && runner.issued > 100) {
        h.reg_write_async(SBK_MAINT_START_LO_OFFSET, uint32_t(byte_addr(targets.front())));
        h.reg_write_async(SBK_MAINT_START_HI_OFFSET, uint32_t(byte_addr(targets.front()) >> 32));
        h.reg_write_async(SBK_MAINT_END_LO_OFFSET, uint32_t(line_end(targets.back())));
        h.reg_write_async(SBK_MAINT_END_HI_OFFSET, uint32_t(line_end(targets.back()) >> 32));
        h.reg_write_async(SBK_MAINT_CMD_OFFSET, uint32_t(op) | (uint32_t(scope) << SBK_MAINT_CMD_SCOPE_SHIFT));
        started = true;
      }
    };
    runner.run(2000000);
    if (!h.wait_done(SBK_MAINT_STATUS_OFFSET, 200000, "maintenance under traffic")) return;
    // a port write of the targets never happens, so each cleaned target holds its latest write
    if (op != kInvalidate) {
      for (uint64_t line : targets) {
        const LineData image = h.mem->image.line(line);
        for (int b = 0; b < 64; b++) {
          const uint64_t addr = byte_addr(line) + uint64_t(b);
          const std::vector<uint8_t> legal = h.sb->legal_values(addr, h.env.cycle, h.env.cycle + 1);
          if (legal.size() != 1 || legal[0] != image[size_t(b)]) {
            h.env.fail("round %d: line %llx byte %d in memory is %02x when DONE was read, not the line's data", round,
                       (unsigned long long)line, b, image[size_t(b)]);
            break;
          }
        }
      }
    }
    h.drain();
  }
}

// SET_WAY naming a bank or way outside the build acts on nothing
void maint_set_way_outside(Harness& h) {
  const int ways = h.build.num_ways, banks = h.build.num_banks;
  if (ways == 16 && banks == 4) {
    h.env.fail("every BANK and WAY value is inside this build; the test needs the min build");
    return;
  }
  for (int w = 0; w < ways; w++) h.exact_line_write(0, 1, 0, h.line_in(0, 33, 0x1200 + uint64_t(w)), ~0ull);
  for (int bank = banks; bank < 4; bank++)
    for (int w = 0; w < ways; w += 3) exact_maint(h, kCleanInvalidate, kSetWay, 0, bank, 33, w);
  for (int w = ways; w < 16; w++) exact_maint(h, kCleanInvalidate, kSetWay, 0, 0, 33, w);
  exact_maint(h, kClean, kSetWay, 0, 0, 33, 2);
  for (int w = 0; w < ways; w++) h.exact_line_read(1, 2, 0, h.line_in(0, 33, 0x1200 + uint64_t(w)));
  h.check_error_log("set and way outside the build");
}

// partition operations while the partition's mask is committed again and again
void maint_partition_mask(Harness& h) {
  h.mem->knobs.overtake = true;
  const int part = 9, other = 10;
  const uint32_t all = (1u << h.build.num_ways) - 1;
  set_masks(h, {{part, 0x0F00 & all}, {other, 0x00F0 & all}});
  for (int round = 0; round < 3 && !h.hung(); round++) {
    std::vector<TxnPtr> txns;
    for (int bank = 0; bank < h.build.num_banks; bank++)
      for (int set = 0; set < 64; set += 3)
        for (int t = 0; t < 3; t++) {
          const uint64_t line = h.line_in(bank, set, 0x1300 + uint64_t(t) + 8 * uint64_t(round));
          txns.push_back(t == 2 ? h.make_read(t, 1, part, line_burst(line)) : h.make_write(t, 1, part, line_burst(line)));
          txns.push_back(h.make_write(3, 2, other, line_burst(line + 4 * uint64_t(h.build.num_banks) * uint64_t(h.build.sets_per_bank))));
        }
    run_concurrent(h, txns);
    replay(h, txns);
    h.quiesce();
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    const int op = round == 1 ? kClean : kCleanInvalidate;
    h.start_maint(op, kPartition, Harness::maint_target(part, 0, 0, 0));
    // new masks for the partition while the command runs
    const uint32_t masks[] = {0x00F0, 0xF000, 0x000F, 0x0F00};
    for (uint32_t m : masks) {
      h.write_mask(part, m & all);
      h.commit_masks();
      h.run(20);
    }
    h.wait_done(SBK_MAINT_STATUS_OFFSET, 200000, "partition operation under mask commits");
    h.model->maint_partition(CacheModel::MaintOp(op), part);
    settle_and_compare(h, mark, "partition operation under mask commits");
    h.write_mask(part, 0x0F00 & all);
    h.commit_masks();
  }
  h.check_counters("partition operations");
  h.check_error_log("partition operations");
}

// an exclusive write whose line maintenance evicted after the exclusive read still succeeds
void maint_exclusive(Harness& h) {
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const int bank = round % h.build.num_banks;
    const uint64_t x = h.line_in(bank, 90 + round, 0x1400);
    h.exact_line_write(0, 1, 0, x, ~0ull);
    const AxiBurst b = burst_at(byte_addr(x) + 8, 0, 3, kIncr);
    ReadResult r;
    h.exact_read(1, 14, 0, b, true, &r);
    if (r.beat_resp[0] != kExOkay) h.env.fail("exclusive read: model RRESP %d", r.beat_resp[0]);
    const int way = h.model->find_way(x);
    if (round % 3 == 0)
      exact_maint(h, kCleanInvalidate, kRange, 0, 0, 0, 0, byte_addr(x), line_end(x));
    else if (round % 3 == 1)
      exact_maint(h, kInvalidate, kSetWay, 0, bank, h.model->set_of(x), way);
    else
      exact_maint(h, kCleanInvalidate, kPartition, 0, 0, 0, 0);
    WriteResult w;
    exact_write_random(h, 1, 14, 0, b, false, true, &w);
    if (w.bresp != kExOkay) h.env.fail("exclusive write after maintenance: model BRESP %d", w.bresp);
    h.exact_line_read(2, 3, 0, x);
  }
}

// random port traffic with preloads, releases and data-keeping maintenance mixed in
void engine_random(Harness& h) {
  const uint32_t all = (1u << h.build.num_ways) - 1;
  set_masks(h, {{0, 0x00FF & all}, {1, 0x0F00 & all}, {2, 0xF000 & all}, {3, 0x0003}});
  std::vector<uint64_t> pool, readonly;
  std::vector<int> sets;
  for (int s = 0; s < std::min(24, h.build.sets_per_bank); s++) sets.push_back(s * 7 % h.build.sets_per_bank);
  pool = lines_in_sets(h, sets, 0x2000, 6);
  readonly = lines_in_sets(h, sets, 0x2100, 2);
  std::vector<TrafficMix> mixes(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    mixes[size_t(p)].lines = p == 4 ? readonly : pool;
    mixes[size_t(p)].partitions = {0, 1, 2, 3};
    mixes[size_t(p)].write_share = p == 4 ? 0.0 : 0.5;
  }
  for (auto& p : h.ports) {
    p->knobs.r_ready = 0.8;
    p->knobs.b_ready = 0.8;
  }
  h.mem->knobs.read_latency_max = 80;
  h.mem->knobs.write_latency_max = 80;
  TrafficRunner runner(h, mixes);
  runner.start(3000);
  uint64_t next = h.env.cycle + 300;
  int commands = 0;
  bool lock_busy = false, maint_busy = false;
  runner.every_cycle = [&] {
    if (h.env.cycle < next || !h.apb->idle()) return;
    next = h.env.cycle + 400;
    h.reg_read_async(SBK_STATUS_OFFSET, [&](uint32_t v, bool, uint64_t) {
      lock_busy = v & SBK_STATUS_LOCK_BUSY_MASK;
      maint_busy = v & SBK_STATUS_MAINT_BUSY_MASK;
    });
    const uint64_t pick = h.env.rng() % 6;
    const uint64_t line = pool[h.env.rng() % pool.size()];
    const int part = int(h.env.rng() % 4);
    auto range = [&](uint32_t lo, uint32_t hi, uint64_t a, uint64_t b) {
      h.reg_write_async(lo, uint32_t(a));
      h.reg_write_async(lo + 4, uint32_t(a >> 32));
      h.reg_write_async(hi, uint32_t(b));
      h.reg_write_async(hi + 4, uint32_t(b >> 32));
    };
    if (pick < 2 && !lock_busy) {
      range(SBK_LOCK_START_LO_OFFSET, SBK_LOCK_END_LO_OFFSET, byte_addr(line), line_end(line + 16));
      h.reg_write_async(SBK_LOCK_CMD_OFFSET, uint32_t(kPreload) | (uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT));
    } else if (pick == 2 && !lock_busy) {
      h.reg_write_async(SBK_LOCK_CMD_OFFSET, uint32_t(kRelease) | (uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT));
    } else if (pick == 3 && !maint_busy) {
      range(SBK_MAINT_START_LO_OFFSET, SBK_MAINT_END_LO_OFFSET, byte_addr(line), line_end(line + 40));
      h.reg_write_async(SBK_MAINT_CMD_OFFSET, uint32_t(h.env.rng() & 1 ? kClean : kCleanInvalidate));
    } else if (pick == 4 && !maint_busy) {
      h.reg_write_async(SBK_MAINT_CMD_OFFSET, uint32_t(kClean) | (uint32_t(kPartition) << SBK_MAINT_CMD_SCOPE_SHIFT) |
                                                  (uint32_t(part) << SBK_MAINT_CMD_PARTITION_SHIFT));
    } else if (!maint_busy) {
      const uint64_t ro = readonly[h.env.rng() % readonly.size()];
      range(SBK_MAINT_START_LO_OFFSET, SBK_MAINT_END_LO_OFFSET, byte_addr(ro), line_end(ro));
      h.reg_write_async(SBK_MAINT_CMD_OFFSET, uint32_t(kInvalidate));
    } else {
      return;
    }
    commands++;
  };
  runner.run(4000000);
  h.wait_done(SBK_LOCK_STATUS_OFFSET, 200000, "last lock command");
  h.wait_done(SBK_MAINT_STATUS_OFFSET, 200000, "last maintenance command");
  printf("engine commands sent under traffic: %d\n", commands);
  if (commands < 20) h.env.fail("only %d engine commands were sent", commands);
  // every line read back once more after the engines are idle
  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < pool.size(); i++) reads.push_back(h.make_read(int(i % 5), 2, 0, line_burst(pool[i])));
  run_concurrent(h, reads);
}

// reset while the scrubber, the lock engine, the maintenance engine and the ports are busy, then
// reset values, an empty cache and an access in the first cycle after the sweep
void reset_engines(Harness& h) {
  const uint32_t zero_regs[] = {SBK_CTRL_OFFSET,        SBK_IRQ_STATUS_OFFSET,   SBK_LOCK_STATUS_OFFSET,
                                SBK_LOCK_FAIL_CNT_OFFSET, SBK_MAINT_STATUS_OFFSET, SBK_ERR_INFO_OFFSET,
                                SBK_ERR_CORR_CNT_OFFSET, SBK_ERR_UNCORR_CNT_OFFSET};
  std::vector<uint64_t> pool = lines_in_sets(h, {1, 2, 3, 50, 51}, 0x2200, 8);
  for (int round = 0; round < 3 && !h.hung(); round++) {
    h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
    h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 100;
    std::vector<TrafficMix> mixes(kNumPorts);
    for (TrafficMix& m : mixes) m.lines = pool;
    TrafficRunner runner(h, mixes);
    runner.start(100000);
    for (int c = 0; c < 300; c++) {
      runner.step();
      h.tick();
    }
    const uint64_t first = h.line_in(0, 0, 0x2300);
    h.start_lock(kPreload, 0, byte_addr(first), byte_addr(first + 2048) - 1);
    h.start_maint(kClean, kRange, 0, 0, uint64_t(1) << 30);
    const uint64_t extra = h.env.rand_range(0, 200);
    for (uint64_t c = 0; c < extra; c++) {
      runner.step();
      h.tick();
    }
    const uint32_t status = h.reg_read(SBK_STATUS_OFFSET);
    printf("reset round %d: STATUS 0x%x before the reset\n", round, status);
    const uint64_t a = h.line_in(1 % h.build.num_banks, 70 + round, 0x2400);
    TxnPtr early;
    h.set_reset_hook([&] {
      early = h.make_read(0, 3, 0, line_burst(a));
      h.issue(early);
    });
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
    h.reset(4 + round);
    h.set_reset_hook(nullptr);
    wait_txn(h, early, "access in the first cycle after reset");
    if (early->t_addr != h.first_addr_ready_cycle())
      h.env.fail("first access taken at cycle %" PRIu64 ", an address ready first high at %" PRIu64, early->t_addr,
                 h.first_addr_ready_cycle());
    const ReadResult want = h.model->read(0, 3, 0, line_burst(a), false);
    same_data(h, *early, want, "access in the first cycle after reset");
    h.quiesce();
    h.model->take_down_ops();
    for (uint32_t r : zero_regs) h.expect_reg(r, 0, "register after reset");
    h.expect_reg(SBK_STATUS_OFFSET, SBK_STATUS_INIT_DONE_MASK, "STATUS after reset");
    h.check_counters("counters after reset");
    for (uint64_t line : {pool[0], pool[9], first, first + 1}) h.exact_line_read(2, 4, 0, line);
  }
}

}  // namespace

SBK_TEST("top_lock_relocate", lock_relocate);
SBK_TEST("top_lock_all_ways", lock_all_ways);
SBK_TEST("top_lock_release_race", lock_release_race);
SBK_TEST("top_lock_preload_vs_miss", lock_preload_vs_miss);
SBK_TEST("top_lock_suspend", lock_suspend);
SBK_TEST("top_lock_other_partition", lock_other_partition);
SBK_TEST("top_lock_ranges", lock_ranges);
SBK_TEST("top_maint_ops", maint_ops);
SBK_TEST("top_maint_traffic", maint_traffic);
SBK_TEST("top_maint_set_way_outside", maint_set_way_outside);
SBK_TEST("top_maint_partition_mask", maint_partition_mask);
SBK_TEST("top_maint_exclusive", maint_exclusive);
SBK_TEST("top_engine_random", engine_random);
SBK_TEST("top_reset_engines", reset_engines);

}  // namespace sbk
