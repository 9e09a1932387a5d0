#include <algorithm>
#include <cinttypes>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

uint32_t low_ways(const Harness& h) { return (1u << (h.build.num_ways / 2)) - 1u; }
uint32_t high_ways(const Harness& h) { return ((1u << h.build.num_ways) - 1u) & ~low_ways(h); }

bool wait_for(Harness& h, const TxnPtr& t, const char* what) {
  return h.run_until([&] { return t->done; }, 200000, what);
}

// issues the rest of a sequence whose first transaction is already issued, and waits for all
bool run_behind(Harness& h, const TxnPtr& first, const std::vector<TxnPtr>& rest) {
  for (const TxnPtr& t : rest) h.issue(t);
  return h.run_until([&] { return first->done && all_done(rest); }, 200000, "sequence behind a miss");
}

bool same_beats(const AxiTxn& t, const ReadResult& want) {
  if (t.rdata.size() != want.beat_data.size()) return false;
  for (size_t n = 0; n < t.rdata.size(); n++)
    if (t.rresp[n] != want.beat_resp[n] || t.rdata[n] != want.beat_data[n]) return false;
  return true;
}

void perform(CacheModel& m, const TxnPtr& t) {
  if (t->write)
    m.write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
  else
    m.read(t->port, t->id, t->user, t->burst, t->lock);
}

// ERR_INFO of a single captured event, as the error log table of the specification gives it
uint32_t err_info(int type, const Harness& h, uint64_t line, int way) {
  ErrorLog e;
  e.valid = true;
  e.type = type;
  e.line = line;
  e.bank = h.model->bank_of(line);
  e.set = h.model->set_of(line);
  e.way = way;
  return e.info();
}

// An exclusive pair of port 1 against a normal write of port 2 to the same bytes, sent 0 to 3
// cycles apart in either order, on a resident and on an absent line. The exclusive read's data
// tells which request was performed first, and the model then predicts the exclusive write:
// EXOKAY when the normal write came before the read, OKAY and no change when it came between.
// Then the exclusive write itself races a normal write that covers half of its bytes, and its
// BRESP tells the order, which the line read back must follow.
void exclusive_race(Harness& h) {
  const int banks = h.build.num_banks;
  int read_first = 0, write_first = 0, excl_first = 0, plain_first = 0;
  int round = 0;
  for (int resident = 1; resident >= 0; resident--) {
    for (int delta = -3; delta <= 3 && !h.hung(); delta++, round++) {
      const int bank = round % banks;
      const uint64_t x = h.line_in(bank, 40 + round % 32, 0x100 + uint64_t(round));
      if (resident) h.exact_line_write(0, 1, 0, x, ~0ull);
      const AxiBurst ex = burst_at(byte_addr(x) + 16, 0, 4, kIncr);

      // the exclusive read against a write of its bytes
      if (!h.quiesce()) return;
      h.model->take_down_ops();
      size_t mark = h.mem->log.size();
      TxnPtr rd = h.make_read(1, 3, 0, ex, true);
      TxnPtr wr = h.make_write(2, 5, 0, ex, false);
      const uint64_t base = h.env.cycle + 4;
      rd->not_before = base + uint64_t(std::max(0, -delta));
      wr->not_before = base + uint64_t(std::max(0, delta));
      if (!run_concurrent(h, {rd, wr})) return;
      CacheModel read_then_write = *h.model, write_then_read = *h.model;
      const ReadResult rw = read_then_write.read(1, 3, 0, ex, true);
      write_then_read.write(2, 5, 0, ex, false, wr->wdata, wr->wstrb);
      const ReadResult wrr = write_then_read.read(1, 3, 0, ex, true);
      const bool after = same_beats(*rd, wrr);
      if (!after && !same_beats(*rd, rw)) {
        h.env.fail("round %d: exclusive read returned neither the line before the write nor after it (RRESP %d)",
                   round, rd->rresp[0]);
        continue;
      }
      if (wr->bresp != kOkay) h.env.fail("round %d: normal write BRESP %d, expected OKAY", round, wr->bresp);
      // on an absent line the second request merges into the first one's miss, or a write waits
      // behind a read for the install
      h.model->hold_installs();
      if (after) {
        write_first++;
        perform(*h.model, wr);
        perform(*h.model, rd);
      } else {
        read_first++;
        perform(*h.model, rd);
        perform(*h.model, wr);
      }
      h.model->release_installs();
      char what[96];
      snprintf(what, sizeof what, "round %d: exclusive read and a write %d cycles apart", round, delta);
      settle_and_compare(h, mark, what);
      WriteResult w;
      exact_write_random(h, 1, 3, 0, ex, false, true, &w);
      if (w.bresp != (after ? kExOkay : kOkay))
        h.env.fail("round %d: model BRESP %d for the exclusive write, the order needs %d", round, w.bresp,
                   after ? kExOkay : kOkay);

      // the exclusive write against a normal write of half its bytes and the next 8
      ReadResult er;
      h.exact_read(1, 3, 0, ex, true, &er);
      if (er.beat_resp.empty() || er.beat_resp[0] != kExOkay)
        h.env.fail("round %d: model gives no EXOKAY for the second exclusive read", round);
      if (!h.quiesce()) return;
      h.model->take_down_ops();
      mark = h.mem->log.size();
      TxnPtr ew = h.make_write(1, 3, 0, ex, true);
      TxnPtr pw = h.make_write(2, 5, 0, burst_at(byte_addr(x) + 16, 1, 4, kIncr), false);
      pw->wstrb[0] = 0xFF00;
      pw->wstrb[1] = 0x00FF;
      const uint64_t start = h.env.cycle + 4;
      ew->not_before = start + uint64_t(std::max(0, -delta));
      pw->not_before = start + uint64_t(std::max(0, delta));
      if (!run_concurrent(h, {ew, pw})) return;
      if (pw->bresp != kOkay) h.env.fail("round %d: normal write BRESP %d, expected OKAY", round, pw->bresp);
      if (ew->bresp == kExOkay) {
        excl_first++;
        perform(*h.model, ew);
        perform(*h.model, pw);
      } else if (ew->bresp == kOkay) {
        plain_first++;
        perform(*h.model, pw);
        perform(*h.model, ew);
      } else {
        h.env.fail("round %d: exclusive write BRESP %d", round, ew->bresp);
        continue;
      }
      snprintf(what, sizeof what, "round %d: exclusive write and a write %d cycles apart", round, delta);
      settle_and_compare(h, mark, what);
      h.exact_line_read(3, 6, 0, x);
    }
  }
  printf("exclusive reads: %d before the write, %d after; exclusive writes: %d before the write, %d after\n",
         read_first, write_first, excl_first, plain_first);
  h.check_counters("exclusive races");
}

// A maintenance request by range that meets a miss entry in flight for its line waits until the
// line is installed and acts on the installed line. The command is written 0 or 200 cycles after
// the fill of a read miss or a partial write miss left, with fills answered in 300 cycles, so
// DONE must come after the fill's data, the write-backs and the line's presence afterwards
// follow the model, and a clean's data is in memory when DONE is read.
void maint_miss(Harness& h) {
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  h.mem->knobs.overtake = true;
  const int banks = h.build.num_banks;
  const int ops[] = {kClean, kInvalidate, kCleanInvalidate};
  const int offsets[] = {0, 200};
  int round = 0;
  for (int op : ops) {
    for (int kind = 0; kind < 2; kind++) {
      for (int offset : offsets) {
        if (h.hung()) return;
        const uint64_t x = h.line_in(round % banks, 60 + round % 24, 0x200 + uint64_t(round));
        round++;
        if (!h.quiesce()) return;
        h.model->take_down_ops();
        const size_t mark = h.mem->log.size();
        TxnPtr t = kind == 0 ? h.make_read(1, 2, 0, line_burst(x)) : h.make_write(1, 2, 0, line_burst(x));
        if (kind == 1) h.fill_write(*t, true);
        h.issue(t);
        if (!h.run_until([&] { return fills_of(h, mark, x) == 1; }, 2000, "fill of the miss")) return;
        const uint64_t fill_sent = h.env.cycle;
        h.run(uint64_t(offset));
        h.start_maint(op, kRange, 0, byte_addr(x), line_end(x));
        if (!h.wait_done(SBK_MAINT_STATUS_OFFSET, 20000, "maintenance meeting a miss")) return;
        const uint64_t done_seen = h.env.cycle;
        const LineData at_done = h.mem->image.line(x);
        if (!wait_for(h, t, "request ahead of the maintenance")) return;
        char what[128];
        snprintf(what, sizeof what, "round %d: op %d %d cycles into the fill of a %s miss", round, op, offset,
                 kind == 0 ? "read" : "write");
        if (done_seen < fill_sent + 300)
          h.env.fail("%s: DONE read %" PRIu64 " cycles after the fill left, before its data (300 cycles)", what,
                     done_seen - fill_sent);
        if (kind == 0) {
          const ReadResult want = h.model->read(1, 2, 0, line_burst(x), false);
          if (!same_beats(*t, want)) h.env.fail("%s: read data or response differs from the model", what);
        } else {
          const WriteResult want = h.model->write(1, 2, 0, line_burst(x), false, t->wdata, t->wstrb);
          if (t->bresp != want.bresp) h.env.fail("%s: BRESP %d, model %d", what, t->bresp, want.bresp);
        }
        const int way = h.model->find_way(x);
        if (way < 0) {
          h.env.fail("%s: the model did not install the line", what);
          continue;
        }
        const bool dirty = h.model->way(h.model->bank_of(x), h.model->set_of(x), way).dirty;
        h.model->maint_range(CacheModel::MaintOp(op), byte_addr(x), line_end(x));
        const std::vector<DownOp> want_ops = h.model->take_down_ops();
        for (const DownOp& d : want_ops) {
          if (d.kind != DownOp::kWriteBack || d.line != x) continue;
          for (int b = 0; b < 64; b++)
            if (((d.strobe >> b) & 1) && at_done[size_t(b)] != d.data[size_t(b)]) {
              h.env.fail("%s: cleaned line not in memory when DONE was read", what);
              break;
            }
        }
        if (!h.quiesce()) return;
        h.compare_ops(mark, want_ops, what);
        // dropped dirty data: memory holds the line again
        if (op == kInvalidate && dirty) h.sb->resync_line(x, h.mem->image);
        Outcome o = Outcome::kHit;
        h.exact_line_read(3, 4, 0, x, &o);
        const Outcome need = op == kClean ? Outcome::kHit : Outcome::kMiss;
        if (o != need)
          h.env.fail("%s: model outcome %s for the read afterwards, the sequence needs %s", what, outcome_name(o),
                     outcome_name(need));
      }
    }
  }
  h.check_counters("maintenance meeting misses");
}

// Port writes sent 10 cycles before to 14 cycles after the PRELOAD that relocates their line from another
// partition's way. Either order ends in the same state: the line locked in the preloading
// partition's way with the written bytes, dirty, and no fill. The write-back of a dirty victim,
// the line read back and the write-back of a clean afterwards are compared with the model.
void relocate_write(Harness& h) {
  const uint32_t lo = low_ways(h), hi = high_ways(h);
  set_masks(h, {{0, lo}, {1, hi}});
  const int banks = h.build.num_banks;
  int64_t earliest = 1 << 30, latest = -(1 << 30);
  for (int delay = 0; delay <= 24 && !h.hung(); delay += 2) {
    const int bank = delay % banks;
    const int set = 100 + delay;
    const uint64_t x = h.line_in(bank, set, 0x300 + uint64_t(delay));
    h.exact_line_write(1, 1, 1, x, (delay & 2) ? ~0ull : 0xFFFF0000FFFF0000ull);
    // fill partition 0's ways, dirty in every other round, so that the move has a victim
    if (delay % 8 >= 4)
      for (int t = 0; t < h.build.num_ways / 2; t++)
        h.exact_line_write(0, 2, 0, h.line_in(bank, set, 0x400 + uint64_t(t) + 16 * uint64_t(delay)), ~0ull);
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    TxnPtr wr = h.make_write(2, 6, delay % 3 == 0 ? 0 : 1, line_burst(x));
    h.fill_write(*wr, true);
    wr->not_before = h.env.cycle + 4 + uint64_t(delay);
    h.issue(wr);
    h.start_lock(kPreload, 0, byte_addr(x), line_end(x));
    const uint64_t command = h.env.cycle;
    if (!h.wait_done(SBK_LOCK_STATUS_OFFSET, 100000, "relocation under a write")) return;
    if (!wait_for(h, wr, "write around the relocation")) return;
    earliest = std::min(earliest, int64_t(wr->t_addr) - int64_t(command));
    latest = std::max(latest, int64_t(wr->t_addr) - int64_t(command));
    char what[96];
    snprintf(what, sizeof what, "write %d cycles after the relocating preload", delay);
    h.model->preload(0, byte_addr(x), line_end(x));
    const WriteResult want = h.model->write(2, 6, wr->user, line_burst(x), false, wr->wdata, wr->wstrb);
    if (wr->bresp != want.bresp) h.env.fail("%s: BRESP %d, model %d", what, wr->bresp, want.bresp);
    if (want.lines.empty() || want.lines[0].outcome != Outcome::kHit)
      h.env.fail("%s: the model does not give a hit", what);
    const int way = h.model->find_way(x);
    const CacheModel::Way& v = h.model->way(bank, h.model->set_of(x), way < 0 ? 0 : way);
    if (way < 0 || !((lo >> way) & 1) || !v.locked || v.owner != 0 || !v.dirty)
      h.env.fail("%s: the model does not hold the line locked and dirty in partition 0's ways", what);
    settle_and_compare(h, mark, what);
    h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, 0, what);
    h.exact_line_read(3, 7, 1, x);
    exact_maint(h, kClean, kRange, 0, 0, 0, 0, byte_addr(x), line_end(x));
    // a build with few sets would otherwise run out of unlocked ways
    if (h.build.num_banks * h.build.sets_per_bank < 64) exact_release(h, 0);
  }
  printf("writes around the relocation: AW from %" PRId64 " to %" PRId64 " cycles after the LOCK_CMD write\n",
         earliest, latest);
  h.check_counters("writes around relocations");
}

// A single data error found by a read or by the scrubber, and a port write to the line's other
// words in the cycles of the correction pass. The pass must not undo the write: the stored row
// must be the codeword of the model's line, a read and a clean afterwards must return the model's
// data, and each error is counted once.
void correction_write(Harness& h) {
  const int banks = h.build.num_banks;
  int read_first = 0, write_first = 0;
  // found by a read, with the write sent 0 to 8 cycles after the read
  for (int delay = 0; delay <= 8 && !h.hung(); delay++) {
    const int bank = delay % banks;
    const uint64_t x = h.line_in(bank, 150 + delay, 0x500 + uint64_t(delay));
    if (delay & 1)
      h.exact_line_write(0, 1, 0, x, ~0ull);
    else
      h.exact_line_read(0, 1, 0, x);
    const int set = h.model->set_of(x), way = h.model->find_way(x);
    const int word = int(h.env.rand_range(0, 7));
    const int other = (word + 1 + int(h.env.rand_range(0, 6))) % 8;
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.flip_data_bit(bank, set, way, word, int(h.env.rand_range(0, 71)));
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    TxnPtr rd = h.make_read(1, 2, 0, line_burst(x));
    TxnPtr wr = line_write(h, 2, 3, 0, x, word_strobe(other));
    rd->not_before = h.env.cycle + 2;
    wr->not_before = rd->not_before + uint64_t(delay);
    if (!run_concurrent(h, {rd, wr})) return;
    char what[96];
    snprintf(what, sizeof what, "write %d cycles behind a read that corrects word %d", delay, word);
    CacheModel read_then_write = *h.model;
    const ReadResult before = read_then_write.read(1, 2, 0, line_burst(x), false);
    if (same_beats(*rd, before)) {
      read_first++;
      perform(*h.model, rd);
      perform(*h.model, wr);
    } else {
      write_first++;
      perform(*h.model, wr);
      const ReadResult after = h.model->read(1, 2, 0, line_burst(x), false);
      if (!same_beats(*rd, after)) h.env.fail("%s: the read returned neither state of the line", what);
    }
    if (wr->bresp != kOkay) h.env.fail("%s: BRESP %d, expected OKAY", what, wr->bresp);
    settle_and_compare(h, mark, what);
    const std::string row = h.check_data_row(bank, set, way, h.model->way(bank, set, way).data);
    if (!row.empty()) h.env.fail("%s: stored row %s", what, row.c_str());
    h.exact_line_read(3, 4, 0, x);
    if (delay & 1) exact_maint(h, kClean, kRange, 0, 0, 0, 0, byte_addr(x), line_end(x));
    const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET), count = h.reg_read(SBK_ERR_CORR_CNT_OFFSET);
    const uint32_t info_want = err_info(CacheModel::kErrCorrData, h, x, way);
    if (info != info_want || count != 1)
      h.env.fail("%s: ERR_INFO 0x%08x and ERR_CORR_CNT %u, expected 0x%08x and 1", what, info, count, info_want);
  }
  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  h.model->clear_errors();
  printf("reads that corrected: %d before the write, %d after it\n", read_first, write_first);

  // found by the scrubber: the first sets of every bank full, one single error in every line, and a
  // write to one line of each patrol step sent 12 cycles before to 12 cycles after the step
  const int ways = h.build.num_ways;
  const int sets = h.build.sets_per_bank < 64 ? 2 : 1;
  const int used = std::min(ways, 8);
  struct Target {
    uint64_t line;
    int bank, set, way, word;
  };
  std::vector<Target> targets;
  for (int set = 0; set < sets; set++)
    for (int t = 0; t < used; t++)
      for (int bank = 0; bank < banks; bank++) {
        const uint64_t x = h.line_in(bank, set, 0x600 + uint64_t(t));
        h.exact_line_write(t % 5, 1, 0, x, (t & 1) ? ~0ull : 0x0F0F0F0F0F0F0F0Full);
      }
  for (int set = 0; set < sets; set++)
    for (int w = 0; w < used; w++)
      for (int bank = 0; bank < banks; bank++) {
        const CacheModel::Way& v = h.model->way(bank, set, w);
        if (!v.valid) {
          h.env.fail("scrub: bank %d set %d way %d is not filled", bank, set, w);
          return;
        }
        const int word = int(h.env.rand_range(0, 7));
        h.flip_data_bit(bank, set, w, word, int(h.env.rand_range(0, 71)));
        targets.push_back({h.model->line_at(bank, set, v.tag), bank, set, w, word});
      }
  if (!h.quiesce()) return;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  const uint64_t interval = 64;
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, uint32_t(interval));
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  const uint64_t enabled = h.env.cycle;
  std::vector<TxnPtr> writes;
  // the patrol takes the ways of a set in order, all of them, so a step's number counts every way
  for (size_t k = 0; k < size_t(sets * used); k++) {
    const size_t step = k / size_t(used) * size_t(ways) + k % size_t(used);
    const Target& g = targets[k * size_t(banks) + step % size_t(banks)];
    const int other = (g.word + 1 + int(k % 7)) % 8;
    TxnPtr wr = line_write(h, int(k % 5), 8, 0, g.line, word_strobe(other));
    const int64_t shift = int64_t(k * 7 % 25) - 12;
    wr->not_before = uint64_t(int64_t(enabled + (step + 1) * interval) + shift);
    writes.push_back(wr);
  }
  if (!run_concurrent(h, writes)) return;
  h.run_until([&] { return h.env.cycle > enabled + uint64_t(sets * ways + 2) * interval; }, 100000, "patrol steps");
  h.reg_write(SBK_CTRL_OFFSET, 0);
  h.run_until([&] { return !(h.reg_read(SBK_STATUS_OFFSET) & SBK_STATUS_SCRUB_BUSY_MASK); }, 100000,
              "scrubber stopping");
  replay(h, writes);
  for (const TxnPtr& w : writes)
    if (w->bresp != kOkay)
      h.env.fail("scrub: write to line %llx BRESP %d", (unsigned long long)line_of(w->burst.addr), w->bresp);
  for (const Target& g : targets) h.model->log_event(CacheModel::kErrCorrData, g.line, g.bank, g.set, g.way);
  settle_and_compare(h, mark, "writes during the patrol");
  h.check_error_log("writes during the patrol");
  for (const Target& g : targets) {
    const std::string row = h.check_data_row(g.bank, g.set, g.way, h.model->way(g.bank, g.set, g.way).data);
    if (!row.empty())
      h.env.fail("scrub: bank %d set %d way %d after the patrol: %s", g.bank, g.set, g.way, row.c_str());
  }
  for (const TxnPtr& w : writes) h.exact_line_read(w->port, 9, 0, line_of(w->burst.addr));
  h.check_error_log("reads after the patrol");
  h.check_counters("correction passes under writes");
}

// Requests merged into a miss whose fill fails, and a write that waits behind a read miss whose
// fill fails. Every merged request is answered SLVERR and nothing is installed, the merged writes
// are dropped, and the fill error is logged once. The waiting write was not merged, so it is
// performed afterwards as a miss of its own, whose fill the memory answers without an error. A
// maintenance request that meets a failing fill completes and leaves the line absent, and a
// preload that meets one completes.
void fill_error_merge(Harness& h) {
  int preload_fetched = 0, preload_failed = 0;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 200;
  h.mem->knobs.overtake = true;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const int bank = round % banks;
    const uint64_t x = h.line_in(bank, 200 + round, 0x700 + uint64_t(round));
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.model->clear_errors();
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const LineData memory_before = h.mem->image.line(x);
    size_t mark = h.mem->log.size();
    char what[96];

    // a partial write miss, then a write and a read of other ports merged into it
    snprintf(what, sizeof what, "round %d: requests merged into a failing fill", round);
    h.errors.set_read_error(x, round & 1 ? kDecErr : kSlvErr);
    TxnPtr first = h.make_write(0, 1, 0, line_burst(x));
    h.fill_write(*first, true);
    h.issue(first);
    if (!h.run_until([&] { return fills_of(h, mark, x) == 1; }, 2000, "fill of the write miss")) return;
    TxnPtr merged_write = h.make_write(1, 2, 0, line_burst(x));
    h.fill_write(*merged_write, true);
    TxnPtr merged_read = h.make_read(2, 3, 0, line_burst(x));
    // the read comes well behind the write, since a write behind a read would wait for the install
    merged_write->not_before = h.env.cycle + uint64_t(round * 5);
    merged_read->not_before = merged_write->not_before + 40 + uint64_t(round * 7);
    if (!run_behind(h, first, {merged_write, merged_read})) return;
    if (first->bresp != kSlvErr || merged_write->bresp != kSlvErr)
      h.env.fail("%s: BRESP %d and %d, expected SLVERR for both", what, first->bresp, merged_write->bresp);
    for (size_t n = 0; n < merged_read->rresp.size(); n++)
      if (merged_read->rresp[n] != kSlvErr) {
        h.env.fail("%s: merged read beat %zu RRESP %d, expected SLVERR", what, n, merged_read->rresp[n]);
        break;
      }
    if (!h.quiesce()) return;
    if (fills_of(h, mark, x) != 1 || writes_of(h, mark, x) != 0)
      h.env.fail("%s: %d fills and %d writes of the line, expected one fill and no write", what, fills_of(h, mark, x),
                 writes_of(h, mark, x));
    // the model sees the first write alone, which fails the same way and logs the one event
    h.model->write(0, 1, 0, line_burst(x), false, first->wdata, first->wstrb);
    h.errors.clear();
    h.model->take_down_ops();
    h.check_error_log(what);
    // nothing was installed and the writes were dropped: the line comes from memory as it was
    mark = h.mem->log.size();
    Outcome o = Outcome::kHit;
    h.exact_line_read(3, 4, 0, x, &o);
    if (o != Outcome::kMiss) h.env.fail("%s: model outcome %s for the read afterwards", what, outcome_name(o));
    if (h.mem->image.line(x) != memory_before) h.env.fail("%s: memory changed", what);

    // a read miss whose fill fails, and a write of another port waiting behind it
    const uint64_t y = h.line_in(bank, 210 + round, 0x780 + uint64_t(round));
    snprintf(what, sizeof what, "round %d: write behind a read whose fill fails", round);
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.model->clear_errors();
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    mark = h.mem->log.size();
    h.errors.set_read_error(y, kSlvErr);
    TxnPtr rd = h.make_read(0, 5, 0, line_burst(y));
    h.issue(rd);
    if (!h.run_until([&] { return fills_of(h, mark, y) == 1; }, 2000, "fill of the read miss")) return;
    // the memory answers the failing fill from its AR, so later fills of the line succeed; the
    // harness's response rule would then refuse the read's SLVERR, which is checked here instead
    h.errors.clear();
    h.check_responses = false;
    TxnPtr wr = h.make_write(1, 6, 0, line_burst(y));
    h.fill_write(*wr, true);
    wr->not_before = h.env.cycle + uint64_t(round * 11);
    if (!run_behind(h, rd, {wr})) return;
    h.check_responses = true;
    for (size_t n = 0; n < rd->rresp.size(); n++)
      if (rd->rresp[n] != kSlvErr) {
        h.env.fail("%s: read beat %zu RRESP %d, expected SLVERR", what, n, rd->rresp[n]);
        break;
      }
    if (wr->bresp != kOkay) h.env.fail("%s: BRESP %d, expected OKAY", what, wr->bresp);
    if (!h.quiesce()) return;
    h.errors.set_read_error(y, kSlvErr);
    h.model->read(0, 5, 0, line_burst(y), false);
    h.errors.clear();
    h.model->write(1, 6, 0, line_burst(y), false, wr->wdata, wr->wstrb);
    h.compare_downstream(mark, what);
    h.check_error_log(what);
    h.exact_line_read(3, 7, 0, y, &o);
    if (o != Outcome::kHit) h.env.fail("%s: model outcome %s for the read afterwards", what, outcome_name(o));

    // a maintenance request or a preload of a line whose read miss is out and fails
    const uint64_t z = h.line_in(bank, 220 + round, 0x7C0 + uint64_t(round));
    const bool preload = round & 1;
    snprintf(what, sizeof what, "round %d: %s meeting a failing fill", round, preload ? "preload" : "maintenance");
    h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h.model->clear_errors();
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    mark = h.mem->log.size();
    h.errors.set_read_error(z, kSlvErr);
    TxnPtr zr = h.make_read(2, 8, 0, line_burst(z));
    h.issue(zr);
    if (!h.run_until([&] { return fills_of(h, mark, z) == 1; }, 2000, "fill of the read miss")) return;
    h.errors.clear();
    h.check_responses = false;
    if (preload)
      h.start_lock(kPreload, 0, byte_addr(z), line_end(z));
    else
      h.start_maint(kCleanInvalidate, kRange, 0, byte_addr(z), line_end(z));
    if (!h.wait_done(preload ? SBK_LOCK_STATUS_OFFSET : SBK_MAINT_STATUS_OFFSET, 20000, what)) return;
    if (!wait_for(h, zr, what)) return;
    h.check_responses = true;
    if (zr->rresp[0] != kSlvErr) h.env.fail("%s: read RRESP %d, expected SLVERR", what, zr->rresp[0]);
    if (!h.quiesce()) return;
    h.errors.set_read_error(z, kSlvErr);
    h.model->read(2, 8, 0, line_burst(z), false);
    h.errors.clear();
    if (preload) {
      // the specification leaves open whether the waiting preload then fetches the line itself or
      // fails, so either is taken, and the fills and the count must agree with it
      const uint32_t fails = h.reg_read(SBK_LOCK_FAIL_CNT_OFFSET);
      const int fills = fills_of(h, mark, z);
      if (fails == 0 && fills == 2) {
        preload_fetched++;
        h.model->preload(0, byte_addr(z), line_end(z));
      } else if (fails == 1 && fills == 1) {
        preload_failed++;
        h.model->error_log().irq_status |= 1u << CacheModel::kIrqLockDone;
      } else {
        h.env.fail("%s: LOCK_FAIL_CNT %u with %d fills of the line", what, fails, fills);
      }
    } else {
      h.model->maint_range(CacheModel::kCleanInvalidate, byte_addr(z), line_end(z));
    }
    h.compare_downstream(mark, what);
    h.check_error_log(what);
    // a read afterwards misses unless the preload fetched the line, which the read's fills show
    h.exact_line_read(3, 9, 0, z);
  }
  printf("preloads behind a failing fill: %d fetched the line, %d failed\n", preload_fetched, preload_failed);
}

// whether the downstream traffic since mark is exactly the given operations, without a failure; a
// fill of forwarded may be missing, because a miss behind a full write-back of its line can take
// the line from the eviction buffer
bool traffic_is(const Harness& h, size_t mark, const std::vector<DownOp>& ops, uint64_t forwarded = ~0ull) {
  std::vector<uint64_t> fills_want, fills_seen;
  std::vector<std::pair<uint64_t, uint64_t>> writes_want, writes_seen;
  std::vector<LineData> data_want, data_seen;
  for (const DownOp& d : ops) {
    if (d.kind == DownOp::kFill) {
      fills_want.push_back(d.line);
    } else {
      writes_want.push_back({d.line, d.strobe});
      data_want.push_back(d.data);
    }
  }
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind == DownEvent::kRead) {
      fills_seen.push_back(e.line);
    } else {
      writes_seen.push_back({e.line, e.strobe});
      data_seen.push_back(e.data);
    }
  }
  const bool seen_forward = std::find(fills_seen.begin(), fills_seen.end(), forwarded) == fills_seen.end();
  const auto wanted = std::find(fills_want.begin(), fills_want.end(), forwarded);
  if (seen_forward && wanted != fills_want.end()) fills_want.erase(wanted);
  std::sort(fills_want.begin(), fills_want.end());
  std::sort(fills_seen.begin(), fills_seen.end());
  if (fills_want != fills_seen || writes_want != writes_seen) return false;
  for (size_t i = 0; i < data_want.size(); i++)
    for (int b = 0; b < 64; b++)
      if (((writes_want[i].second >> b) & 1) && data_want[i][size_t(b)] != data_seen[i][size_t(b)]) return false;
  return true;
}

// INVALIDATE and CLEAN_INVALIDATE of a dirty line, by range or by set and way, while a port writes
// part of the line 0 to 15 cycles after the command starts to be written. The write is performed
// before the invalidation (its bytes dropped, or written back with the line) or after it (a miss of
// its own), and the downstream traffic must be exactly that of one of the two orders in the model.
// The line read back afterwards and a clean's data in memory at DONE must then follow that order.
void invalidate_write(Harness& h) {
  h.mem->knobs.overtake = true;
  // dropped bytes are checked against the model in model order
  h.check_data = false;
  const int banks = h.build.num_banks;
  int write_first = 0, write_after = 0;
  for (int round = 0; round < 16 && !h.hung(); round++) {
    const int bank = round % banks;
    const uint64_t x = h.line_in(bank, 230 + round, 0x900 + uint64_t(round));
    h.exact_line_write(0, 1, 0, x, ~0ull);
    const int op = round & 1 ? kInvalidate : kCleanInvalidate;
    const bool by_set_way = round % 4 >= 2;
    const int set = h.model->set_of(x), way = h.model->find_way(x);
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    TxnPtr wr = line_write(h, 2, 3, 0, x, 0x0000FFFF00FF0000ull << (round % 8));
    wr->not_before = h.env.cycle + 2 + uint64_t(round);
    h.issue(wr);
    if (by_set_way)
      h.start_maint(op, kSetWay, Harness::maint_target(0, bank, set, way));
    else
      h.start_maint(op, kRange, 0, byte_addr(x), line_end(x));
    if (!h.wait_done(SBK_MAINT_STATUS_OFFSET, 20000, "invalidation under a write")) return;
    const LineData at_done = h.mem->image.line(x);
    if (!wait_for(h, wr, "write around the invalidation")) return;
    if (!h.quiesce()) return;
    char what[128];
    snprintf(what, sizeof what, "round %d: op %d by %s with a write %d cycles behind the command", round, op,
             by_set_way ? "set and way" : "range", round);
    if (wr->bresp != kOkay) h.env.fail("%s: BRESP %d, expected OKAY", what, wr->bresp);
    const auto maint = [&](CacheModel& m) {
      if (by_set_way)
        m.maint_set_way(CacheModel::MaintOp(op), bank, set, way);
      else
        m.maint_range(CacheModel::MaintOp(op), byte_addr(x), line_end(x));
    };
    CacheModel first = *h.model, after = *h.model;
    perform(first, wr);
    maint(first);
    maint(after);
    perform(after, wr);
    const std::vector<DownOp> ops_first = first.take_down_ops(), ops_after = after.take_down_ops();
    const bool is_first = traffic_is(h, mark, ops_first);
    const bool is_after = traffic_is(h, mark, ops_after, op == kCleanInvalidate ? x : ~0ull);
    if (!is_first && !is_after) {
      h.env.fail("%s: downstream traffic of neither order (%d fills, %d writes)", what, fills_of(h, mark, x),
                 writes_of(h, mark, x));
      h.compare_ops(mark, ops_first, what);
      return;
    }
    *h.model = is_first ? first : after;
    (is_first ? write_first : write_after)++;
    for (const DownOp& d : is_first ? ops_first : ops_after)
      if (d.kind == DownOp::kWriteBack && d.line == x)
        for (int b = 0; b < 64; b++)
          if (((d.strobe >> b) & 1) && at_done[size_t(b)] != d.data[size_t(b)]) {
            h.env.fail("%s: cleaned line not in memory when DONE was read", what);
            break;
          }
    h.exact_line_read(3, 4, 0, x);
  }
  printf("writes around the invalidation: %d performed before it, %d after it\n", write_first, write_after);
  h.check_counters("invalidations under writes");
}

}  // namespace

SBK_TEST("top_collide_exclusive", exclusive_race);
SBK_TEST("top_collide_maint_miss", maint_miss);
SBK_TEST("top_collide_relocate_write", relocate_write);
SBK_TEST("top_collide_correction_write", correction_write);
SBK_TEST("top_collide_fill_error_merge", fill_error_merge);
SBK_TEST("top_collide_invalidate_write", invalidate_write);

}  // namespace sbk
