#include <algorithm>
#include <cinttypes>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

// fill latency that keeps a fill out across the steps of a case
constexpr int kHeld = 300;
constexpr int kWriteLatency = 60;
// cycles a port may take to answer once the memory has answered
constexpr uint64_t kAnswer = 3000;

uint32_t all_ways(const Harness& h) { return (1u << h.build.num_ways) - 1u; }

TxnPtr zero_write(Harness& h, int port, int id, int part, const AxiBurst& b) {
  TxnPtr t = h.make_write(port, id, part, b);
  std::fill(t->wstrb.begin(), t->wstrb.end(), uint16_t(0));
  return t;
}

void model_write(Harness& h, const TxnPtr& t, WriteResult* out = nullptr) {
  const WriteResult w = h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
  if (out) *out = w;
}

ReadResult model_read(Harness& h, const TxnPtr& t) {
  return h.model->read(t->port, t->id, t->user, t->burst, t->lock);
}

bool fill_sent(const Harness& h, size_t mark, uint64_t line) { return fills_of(h, mark, line) > 0; }

// cycle of the last beat of the line's first fill after mark, 0 while it is out
uint64_t fill_returned(const Harness& h, size_t done_mark, uint64_t line) {
  for (size_t i = done_mark; i < h.mem->fills_done.size(); i++)
    if (h.mem->fills_done[i].line == line) return h.mem->fills_done[i].cycle;
  return 0;
}

// cycle of the B of the line's first downstream write after mark, 0 while there is none
uint64_t write_answered(const Harness& h, size_t done_mark, uint64_t line) {
  for (size_t i = done_mark; i < h.mem->writes_done.size(); i++)
    if (h.mem->writes_done[i].line == line) return h.mem->writes_done[i].cycle;
  return 0;
}

// the downstream writes of the line since mark, as "strobes at cycle" for a message
std::string writes_seen(const Harness& h, size_t mark, uint64_t line) {
  std::string s;
  char buf[64];
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind != DownEvent::kWrite || e.line != line) continue;
    snprintf(buf, sizeof buf, "%s%016llx at %" PRIu64, s.empty() ? "" : ", ", (unsigned long long)e.strobe, e.cycle);
    s += buf;
  }
  return s.empty() ? "none" : s;
}

// a request that merged into a miss: its address before the fill returned, and its answer after
void expect_merged(Harness& h, const TxnPtr& t, uint64_t fill_back, const char* what) {
  if (!fill_back || t->t_done <= fill_back)
    h.env.fail("%s: answered at cycle %" PRIu64 ", the fill returned at %" PRIu64, what, t->t_done, fill_back);
  else if (t->t_addr >= fill_back)
    h.env.fail("%s: address at cycle %" PRIu64 ", after the fill returned, so it did not merge", what, t->t_addr);
}

// WB after the counters have settled
uint32_t wb_count(Harness& h, int part) {
  h.run(32);
  return h.reg_read(SBK_WB_OFFSET(part));
}

// A bypass at the fill pass of a zero-strobe write: exactly one downstream write of the line with
// the strobes of the merged writes, sent after the fill returned, the port's B after that write's
// B, and the next write of the same port and ID answered behind it.
void check_fill_bypass(Harness& h, const TxnPtr& first, const TxnPtr& next, uint64_t x, size_t mark,
                       size_t fill_mark, size_t done_mark, const char* what, uint64_t strobe = 0) {
  const uint64_t fill_back = fill_returned(h, fill_mark, x);
  const uint64_t answered = write_answered(h, done_mark, x);
  int sent = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind != DownEvent::kWrite || e.line != x) continue;
    sent++;
    if (e.strobe != strobe)
      h.env.fail("%s: downstream write of the line with strobes %016llx, expected %016llx", what,
                 (unsigned long long)e.strobe, (unsigned long long)strobe);
    if (e.cycle < fill_back) h.env.fail("%s: downstream write of the line before its fill returned", what);
  }
  if (sent != 1) h.env.fail("%s: %d downstream writes of the line, expected one", what, sent);
  if (first->bresp != kOkay) h.env.fail("%s: BRESP %d, expected OKAY", what, first->bresp);
  if (!answered || first->t_done <= answered)
    h.env.fail("%s: port B at cycle %" PRIu64 ", downstream B of the line at %" PRIu64, what, first->t_done,
               answered);
  if (next->bresp != kOkay || next->t_done <= first->t_done)
    h.env.fail("%s: the next write of the port and ID answered %d at cycle %" PRIu64 ", the first at %" PRIu64, what,
               next->bresp, next->t_done, first->t_done);
}

// waits for the transactions of a case, and reports what the memory saw of the line if they hang
bool wait_case(Harness& h, const std::vector<TxnPtr>& txns, uint64_t x, size_t mark, size_t done_mark,
               const char* what) {
  const uint64_t start = h.env.cycle;
  const bool ok = h.run_until(
      [&] {
        const uint64_t back = fill_returned(h, done_mark, x);
        return all_done(txns) || (back && h.env.cycle > std::max(back, start) + kAnswer);
      },
      uint64_t(kHeld) * 20 + kAnswer, what);
  if (ok && all_done(txns)) return true;
  std::string open;
  for (const TxnPtr& t : txns) {
    if (t->done) continue;
    char buf[96];
    snprintf(buf, sizeof buf, "%s%s of port %d ID %d at 0x%llx", open.empty() ? "" : ", ", t->write ? "write" : "read",
             t->port, t->id, (unsigned long long)t->burst.addr);
    open += buf;
  }
  h.env.fail("%s: not answered %" PRIu64 " cycles after the fill of line %llx returned (fill back at cycle %" PRIu64
             "): %s; downstream writes of the line: %s",
             what, kAnswer, (unsigned long long)x, fill_returned(h, done_mark, x), open.c_str(),
             writes_seen(h, mark, x).c_str());
  return false;
}

// A zero-strobe write of a port partition whose mask is committed empty while the fill of its line
// is out: one line request of one beat, then one of a whole line. A whole-line write of the same
// port and ID to another line follows each. The line read back afterwards holds memory's data.
void bypass_commit(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
  const int part = 2;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 30 + round, 0x500 + uint64_t(round));
    const uint64_t y = h.line_in((round + 1) % banks, 32 + round, 0x540 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe %s write, mask emptied during its fill", round,
             round == 0 ? "one-beat" : "whole-line");
    set_masks(h, {{part, all_ways(h)}});
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const LineData memory_before = h.mem->image.line(x);
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    const size_t fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 3, part, round == 0 ? burst_at(byte_addr(x) + 16, 0, 4, kIncr) : line_burst(x));
    TxnPtr next = line_write(h, 1, 3, 0, y, ~0ull);
    h.issue(first);
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the zero-strobe write")) return;
    h.run(30);
    h.reg_write(SBK_MASK_SHADOW_OFFSET(part), 0);
    h.reg_write(SBK_COMMIT_OFFSET, 1);
    const uint64_t committed = h.env.cycle;
    h.issue(next);
    if (!wait_case(h, {first, next}, x, mark, fill_mark, what)) return;
    if (fill_returned(h, fill_mark, x) <= committed)
      h.env.fail("%s: the fill returned before the commit, so the case was not made", what);

    h.model->hold_installs();
    WriteResult want;
    model_write(h, first, &want);
    h.model->write_shadow_mask(part, 0);
    h.model->commit_masks();
    h.model->release_installs();
    model_write(h, next);
    check_fill_bypass(h, first, next, x, mark, fill_mark, done_mark, what);
    if (first->bresp != want.bresp) h.env.fail("%s: BRESP %d, model %d", what, first->bresp, want.bresp);
    settle_and_compare(h, mark, what);
    if (h.mem->image.line(x) != memory_before) h.env.fail("%s: memory of the line changed", what);
    Outcome o = Outcome::kHit;
    h.exact_line_read(3, 4, 0, x, &o);
    if (o != Outcome::kMiss) h.env.fail("%s: model outcome %s for the read afterwards", what, outcome_name(o));
    h.check_counters(what);
  }
}

// Control: a write with some strobes set, of another port, merged behind the zero-strobe write
// before the mask is committed empty. The fill pass sends one write with that write's strobes, and
// both ports' B come after its B.
void bypass_merged_write(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
  const int part = 2;
  const int banks = h.build.num_banks;
  const uint64_t strobes[2] = {0x0000'00FF'0000'F00Full, 0xFFFF'0000'0000'0000ull};
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 34 + round, 0x580 + uint64_t(round));
    const uint64_t y = h.line_in((round + 1) % banks, 36 + round, 0x5C0 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: write merged behind a zero-strobe write, mask emptied", round);
    set_masks(h, {{part, all_ways(h)}});
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    const size_t fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 3, part, round == 0 ? burst_at(byte_addr(x) + 16, 0, 4, kIncr) : line_burst(x));
    TxnPtr merged = line_write(h, 3, 4, part, x, strobes[round]);
    TxnPtr next = line_write(h, 1, 3, 0, y, ~0ull);
    h.issue(first);
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the zero-strobe write")) return;
    h.issue(merged);
    if (!h.run_until([&] { return merged->addr_done; }, 2000, "address of the merged write")) return;
    h.run(30);
    h.reg_write(SBK_MASK_SHADOW_OFFSET(part), 0);
    h.reg_write(SBK_COMMIT_OFFSET, 1);
    const uint64_t committed = h.env.cycle;
    h.issue(next);
    if (!wait_case(h, {first, merged, next}, x, mark, fill_mark, what)) return;
    if (fill_returned(h, fill_mark, x) <= committed)
      h.env.fail("%s: the fill returned before the commit, so the case was not made", what);

    h.model->hold_installs();
    model_write(h, first);
    WriteResult want;
    model_write(h, merged, &want);
    h.model->write_shadow_mask(part, 0);
    h.model->commit_masks();
    h.model->release_installs();
    model_write(h, next);
    check_fill_bypass(h, first, next, x, mark, fill_mark, done_mark, what, strobes[round]);
    if (merged->bresp != want.bresp || merged->t_done <= write_answered(h, done_mark, x))
      h.env.fail("%s: merged write BRESP %d (model %d) at cycle %" PRIu64 ", downstream B at %" PRIu64, what,
                 merged->bresp, want.bresp, merged->t_done, write_answered(h, done_mark, x));
    settle_and_compare(h, mark, what);
    h.exact_line_read(3, 4, 0, x);
    h.check_counters(what);
  }
}

// Every way of the set held by lines that partition 1 locked with one PRELOAD each, before the
// zero-strobe write of partition 0 or while its fill is out. The fill pass finds no way and
// bypasses. A RELEASE of partition 1 ends each round.
void bypass_locked(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
  const int ways = h.build.num_ways;
  const int banks = h.build.num_banks;
  const int locker = 1;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const bool during = round == 1;
    const int bank = round % banks;
    const int set = 40 + round;
    const uint64_t x = h.line_in(bank, set, 0x600);
    const uint64_t y = h.line_in((round + 1) % banks, 44 + round, 0x640);
    std::vector<uint64_t> locked;
    for (int k = 0; k < ways; k++) locked.push_back(h.line_in(bank, set, 0x610 + uint64_t(k)));
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe write, ways locked %s its fill", round,
             during ? "during" : "before");

    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
    if (!during)
      for (uint64_t l : locked)
        if (!exact_preload(h, locker, byte_addr(l), line_end(l))) return;
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    const size_t fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 5, 0, burst_at(byte_addr(x) + 16, 0, 4, kIncr));
    TxnPtr next = line_write(h, 1, 5, 0, y, ~0ull);
    if (during) h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld + 100 * ways;
    h.issue(first);
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the zero-strobe write")) return;
    const uint64_t fill_left = h.env.cycle;
    std::vector<uint32_t> fails;
    if (during) {
      h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
      for (uint64_t l : locked) {
        if (!h.lock_command(kPreload, locker, byte_addr(l), line_end(l), 5000)) return;
        fails.push_back(h.reg_read(SBK_LOCK_FAIL_CNT_OFFSET));
      }
      if (fill_returned(h, fill_mark, x))
        h.env.fail("%s: the fill returned before the last preload, so the case was not made", what);
      printf("%s: last preload done %" PRIu64 " cycles after the fill left\n", what, h.env.cycle - fill_left);
    }
    h.issue(next);
    if (!wait_case(h, {first, next}, x, mark, fill_mark, what)) return;

    WriteResult want;
    if (during) {
      h.model->hold_installs();
      model_write(h, first, &want);
      for (size_t k = 0; k < locked.size(); k++) {
        const uint32_t model_fails = h.model->preload(locker, byte_addr(locked[k]), line_end(locked[k]));
        if (fails[k] != model_fails)
          h.env.fail("%s: LOCK_FAIL_CNT %u after preload %zu, model %u", what, fails[k], k, model_fails);
      }
      h.model->release_installs();
    } else {
      model_write(h, first, &want);
    }
    model_write(h, next);
    check_fill_bypass(h, first, next, x, mark, fill_mark, done_mark, what);
    if (first->bresp != want.bresp) h.env.fail("%s: BRESP %d, model %d", what, first->bresp, want.bresp);
    // a held write is answered as a miss, and its pass bypasses at the release
    if (!during && (want.lines.empty() || want.lines[0].outcome != Outcome::kBypass))
      h.env.fail("%s: the model does not bypass the fill", what);
    settle_and_compare(h, mark, what);
    h.check_counters(what);
    exact_release(h, locker);
  }
}

// A read of another port and partition merged behind the zero-strobe write while its fill is out,
// and the write's partition mask then committed empty. The read is answered from the fill.
void bypass_read(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
  const int part = 2;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 50 + round, 0x700 + uint64_t(round));
    const uint64_t y = h.line_in((round + 1) % banks, 52 + round, 0x740 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: read merged behind a zero-strobe %s write, mask emptied", round,
             round == 0 ? "one-beat" : "whole-line");
    set_masks(h, {{part, all_ways(h)}});
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    const size_t fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 3, part, round == 0 ? burst_at(byte_addr(x) + 16, 0, 4, kIncr) : line_burst(x));
    TxnPtr read = h.make_read(2, 6, 0, line_burst(x));
    TxnPtr next = line_write(h, 1, 3, 0, y, ~0ull);
    h.issue(first);
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the zero-strobe write")) return;
    h.issue(read);
    if (!h.run_until([&] { return read->addr_done; }, 2000, "address of the merged read")) return;
    h.run(30);
    h.reg_write(SBK_MASK_SHADOW_OFFSET(part), 0);
    h.reg_write(SBK_COMMIT_OFFSET, 1);
    const uint64_t committed = h.env.cycle;
    h.issue(next);
    if (!wait_case(h, {first, read, next}, x, mark, fill_mark, what)) return;
    if (fill_returned(h, fill_mark, x) <= committed)
      h.env.fail("%s: the fill returned before the commit, so the case was not made", what);
    expect_merged(h, read, fill_returned(h, fill_mark, x), what);

    h.model->hold_installs();
    model_write(h, first);
    const ReadResult want = model_read(h, read);
    h.model->write_shadow_mask(part, 0);
    h.model->commit_masks();
    h.model->release_installs();
    model_write(h, next);
    for (size_t n = 0; n < want.beat_data.size(); n++)
      if (read->rresp[n] != want.beat_resp[n] || read->rdata[n] != want.beat_data[n]) {
        h.env.fail("%s: read beat %zu (RRESP %d) differs from the model", what, n, read->rresp[n]);
        break;
      }
    check_fill_bypass(h, first, next, x, mark, fill_mark, done_mark, what);
    settle_and_compare(h, mark, what);
    h.check_counters(what);
  }
}

// Control: a zero-strobe write of a partition whose mask is already empty at the lookup is a
// bypass write, sent downstream with no strobe and no fill, and answered after its B.
void direct_bypass(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
  const int part = 2;
  const int banks = h.build.num_banks;
  set_masks(h, {{part, 0}});
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 56 + round, 0x780 + uint64_t(round));
    const uint64_t y = h.line_in((round + 1) % banks, 58 + round, 0x7C0 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe %s write, mask empty at the lookup", round,
             round == 0 ? "one-beat" : "whole-line");
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    const size_t fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 3, part, round == 0 ? burst_at(byte_addr(x) + 16, 0, 4, kIncr) : line_burst(x));
    TxnPtr next = line_write(h, 1, 3, 0, y, ~0ull);
    if (!run_concurrent(h, {first, next}, 5000)) return;
    WriteResult want;
    model_write(h, first, &want);
    model_write(h, next);
    if (want.lines.empty() || want.lines[0].outcome != Outcome::kBypass)
      h.env.fail("%s: the model does not give a bypass write", what);
    if (fills_of(h, mark, x) != 0) h.env.fail("%s: %d fills of the line", what, fills_of(h, mark, x));
    check_fill_bypass(h, first, next, x, mark, fill_mark, done_mark, what);
    settle_and_compare(h, mark, what);
    h.check_counters(what);
  }
}

// CLEAN by range of a line that a zero-strobe write made dirty: one write-back of the line with
// the model's data and strobes, its B before MAINT_STATUS.DONE is read, and WB of the owner one
// higher.
void clean_written_line(Harness& h, uint64_t x, const char* what) {
  const int way = h.model->find_way(x);
  if (way < 0) {
    h.env.fail("%s: the model does not hold the line", what);
    return;
  }
  const CacheModel::Way& v = h.model->way(h.model->bank_of(x), h.model->set_of(x), way);
  if (!v.dirty) h.env.fail("%s: the model holds the line clean", what);
  const int owner = v.owner;
  if (!h.quiesce()) return;
  const uint32_t wb_before = wb_count(h, owner);
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
  if (!h.maint_command(kClean, kRange, 0, byte_addr(x), line_end(x), 5000)) return;
  const uint64_t done_seen = h.env.cycle;
  h.model->maint_range(CacheModel::kClean, byte_addr(x), line_end(x));
  const std::vector<DownOp> want = h.model->take_down_ops();
  const uint64_t answered = write_answered(h, done_mark, x);
  char clean_what[160];
  snprintf(clean_what, sizeof clean_what, "%s, CLEAN of the line", what);
  if (!answered || answered >= done_seen)
    h.env.fail("%s: DONE read at cycle %" PRIu64 ", downstream B of the line at %" PRIu64 " (writes: %s)", clean_what,
               done_seen, answered, writes_seen(h, mark, x).c_str());
  if (!h.quiesce()) return;
  h.compare_ops(mark, want, clean_what);
  const uint32_t wb_after = wb_count(h, owner);
  if (wb_after != wb_before + 1)
    h.env.fail("%s: WB[%d] went from %u to %u, expected one more", clean_what, owner, wb_before, wb_after);
  h.check_counters(clean_what);
}

// the write of a miss-path round: the whole line in round 0, one beat at byte 16 after it
AxiBurst round_burst(uint64_t line, int round) {
  return round == 0 ? line_burst(line) : burst_at(byte_addr(line) + 16, 0, 4, kIncr);
}

WriteData zero_data(Harness& h, const AxiBurst& b) {
  WriteData w = random_data(h, b, false);
  std::fill(w.strobes.begin(), w.strobes.end(), uint16_t(0));
  return w;
}

// A zero-strobe write miss alone, in model order: a 4-beat INCR write of a whole line, then a
// 16-byte write at byte 16. Each is answered OKAY after one fill and leaves the line dirty.
void miss_alone(Harness& h) {
  h.mem->knobs.overtake = true;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 60 + round, 0x800 + uint64_t(round));
    const AxiBurst b = round_burst(x, round);
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe %s write miss", round, round == 0 ? "whole-line" : "one-beat");
    const WriteData w = zero_data(h, b);
    WriteResult want;
    if (!h.exact_write(1, 2, 0, b, w.data, w.strobes, false, &want)) return;
    if (want.lines.empty() || want.lines[0].outcome != Outcome::kMiss)
      h.env.fail("%s: the model does not give a miss", what);
    clean_written_line(h, x, what);
  }
}

// A zero-strobe write miss with a whole-line read of another port merged behind it while the fill
// is out. The read is answered from the fill and the line is installed dirty.
void miss_read(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 70 + round, 0x900 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: read merged behind a zero-strobe write miss", round);
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), fill_mark = h.mem->fills_done.size();
    TxnPtr first = zero_write(h, 1, 2, 0, round_burst(x, round));
    TxnPtr read = h.make_read(2, 4, round, line_burst(x));
    h.issue(first);
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the zero-strobe write")) return;
    h.issue(read);
    if (!wait_case(h, {first, read}, x, mark, fill_mark, what)) return;
    expect_merged(h, read, fill_returned(h, fill_mark, x), what);

    h.model->hold_installs();
    WriteResult w;
    model_write(h, first, &w);
    const ReadResult want = model_read(h, read);
    h.model->release_installs();
    if (first->bresp != w.bresp) h.env.fail("%s: BRESP %d, model %d", what, first->bresp, w.bresp);
    for (size_t n = 0; n < want.beat_data.size(); n++)
      if (read->rresp[n] != want.beat_resp[n] || read->rdata[n] != want.beat_data[n]) {
        h.env.fail("%s: read beat %zu (RRESP %d) differs from the model", what, n, read->rresp[n]);
        break;
      }
    settle_and_compare(h, mark, what);
    clean_written_line(h, x, what);
  }
}

// A zero-strobe write of partition 0 merged into the miss entry of a PRELOAD of partition 0 while
// its fill is out. The line is installed locked, owned by partition 0 and dirty. In the model the
// write is performed first and the preload then locks the installed line, which gives the same
// fill, way, ranks and counts, the write counting as a miss in either order.
void miss_preload(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = kHeld;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 80 + round, 0xA00 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe write merged into a preload's miss", round);
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), fill_mark = h.mem->fills_done.size();
    h.start_lock(kPreload, 0, byte_addr(x), line_end(x));
    if (!h.run_until([&] { return fill_sent(h, mark, x); }, 2000, "fill of the preload")) return;
    TxnPtr t = zero_write(h, 1, 2, 0, round_burst(x, round));
    h.issue(t);
    if (!wait_case(h, {t}, x, mark, fill_mark, what)) return;
    if (!h.wait_done(SBK_LOCK_STATUS_OFFSET, 5000, what)) return;
    expect_merged(h, t, fill_returned(h, fill_mark, x), what);

    WriteResult w;
    model_write(h, t, &w);
    const uint32_t fails = h.model->preload(0, byte_addr(x), line_end(x));
    if (t->bresp != w.bresp) h.env.fail("%s: BRESP %d, model %d", what, t->bresp, w.bresp);
    h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, fails, what);
    const int way = h.model->find_way(x);
    if (way < 0 || !h.model->way(h.model->bank_of(x), h.model->set_of(x), way).locked)
      h.env.fail("%s: the model does not hold the line locked", what);
    settle_and_compare(h, mark, what);
    clean_written_line(h, x, what);
    exact_release(h, 0);
  }
}

// A dirty line is evicted through a one-way partition while the memory holds the B of its
// write-back, and a zero-strobe write of the line comes before that B. The full eviction buffer
// entry is forwarded into the write's miss, so no fill is sent, and the line is installed dirty.
void miss_forward(Harness& h) {
  h.mem->knobs.overtake = true;
  const int target = 0, one_way = 3;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const int bank = round % banks;
    const uint64_t x = h.line_in(bank, 90 + round, 0xB00);
    const uint64_t evictor = h.line_in(bank, 90 + round, 0xB01);
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe write forwarded from a full buffer entry", round);
    h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
    if (!h.exact_line_write(0, 1, target, x, ~0ull)) return;
    const int way = h.model->find_way(x);
    if (way < 0) {
      h.env.fail("%s: the model does not hold the line", what);
      return;
    }
    const LineData written = h.model->way(bank, h.model->set_of(x), way).data;
    set_masks(h, {{one_way, 1u << way}});

    h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = 400;
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size(), done_mark = h.mem->writes_done.size();
    TxnPtr evict = h.make_read(2, 1, one_way, line_burst(evictor));
    h.issue(evict);
    if (!h.run_until([&] { return evict->done; }, 5000, what)) return;
    TxnPtr t = zero_write(h, 1, 3, target, round_burst(x, round));
    h.issue(t);
    if (!h.run_until([&] { return t->done; }, 5000, what)) return;
    const uint64_t b_of_victim = write_answered(h, done_mark, x);
    if (b_of_victim && b_of_victim < t->t_addr)
      h.env.fail("%s: the write-back's B came before the write, so the case was not made", what);

    const ReadResult evict_want = model_read(h, evict);
    h.model->forward_next_miss(x, written);
    WriteResult w;
    model_write(h, t, &w);
    if (t->bresp != w.bresp) h.env.fail("%s: BRESP %d, model %d", what, t->bresp, w.bresp);
    for (size_t n = 0; n < evict_want.beat_data.size(); n++)
      if (evict->rresp[n] != evict_want.beat_resp[n] || evict->rdata[n] != evict_want.beat_data[n]) {
        h.env.fail("%s: the evicting read's beat %zu differs from the model", what, n);
        break;
      }
    if (!h.quiesce(64, 20000)) return;
    h.compare_ops(mark, h.model->take_down_ops(), what);
    h.mem->knobs.write_latency_min = h.mem->knobs.write_latency_max = kWriteLatency;
    clean_written_line(h, x, what);
    h.exact_line_read(3, 5, target, x);
  }
}

// Control: a zero-strobe write that hits a clean line marks it dirty and clears another pair's
// reservation on the line, whose exclusive write then fails with OKAY.
void hit_clean(Harness& h) {
  h.mem->knobs.overtake = true;
  const int banks = h.build.num_banks;
  for (int round = 0; round < 2 && !h.hung(); round++) {
    const uint64_t x = h.line_in(round % banks, 100 + round, 0xC00 + uint64_t(round));
    char what[96];
    snprintf(what, sizeof what, "round %d: zero-strobe write hit on a clean line", round);
    if (!h.exact_line_read(0, 1, 0, x)) return;
    const AxiBurst ex = burst_at(byte_addr(x) + 32, 0, 4, kIncr);
    ReadResult r;
    if (!h.exact_read(3, 7, 0, ex, true, &r)) return;
    if (r.beat_resp.empty() || r.beat_resp[0] != kExOkay) h.env.fail("%s: model gives no EXOKAY", what);
    const AxiBurst b = round_burst(x, round);
    const WriteData w = zero_data(h, b);
    WriteResult want;
    if (!h.exact_write(1, 2, 0, b, w.data, w.strobes, false, &want)) return;
    if (want.lines.empty() || want.lines[0].outcome != Outcome::kHit)
      h.env.fail("%s: the model does not give a hit", what);
    WriteResult excl;
    exact_write_random(h, 3, 7, 0, ex, false, true, &excl);
    if (excl.bresp != kOkay) h.env.fail("%s: model BRESP %d for the exclusive write after it", what, excl.bresp);
    clean_written_line(h, x, what);
  }
}

// Random traffic of five ports over a few crowded sets with some writes sent with every strobe
// clear, while partition 2's mask is committed empty and full in turn, so that some of its fills
// bypass. Checked by the scoreboard and the watchdog, then every line is read back.
void random_zero_strobe(Harness& h) {
  const uint32_t all = all_ways(h);
  set_masks(h, {{1, all & 0x5555u}, {2, all}});
  std::vector<uint64_t> pool = lines_in_sets(h, {3, 7}, 0xD00, h.build.num_ways + 4);
  std::vector<TrafficMix> mixes(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    TrafficMix& m = mixes[size_t(p)];
    m.lines = pool;
    m.partitions = {0, 1, 2, 2};
    m.zero_strobes = 0.08;
    busy_port_knobs(*h.ports[size_t(p)]);
  }
  busy_memory_knobs(h.mem->knobs, 120);
  const size_t mark = h.mem->log.size();

  bool empty = false;
  uint64_t commits = 0;
  TrafficRunner run(h, mixes);
  run.every_cycle = [&] {
    if (h.env.cycle % 100 != 0 || !h.apb->idle()) return;
    empty = !empty;
    h.reg_write_async(SBK_MASK_SHADOW_OFFSET(2), empty ? 0u : all);
    h.reg_write_async(SBK_COMMIT_OFFSET, 1);
    commits++;
  };
  run.start(250);
  if (!run.run(400000)) return;
  set_masks(h, {{2, all}});
  if (!h.quiesce()) return;

  int zero_writes = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    zero_writes += h.mem->log[i].kind == DownEvent::kWrite && h.mem->log[i].strobe == 0;
  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < pool.size(); i++) reads.push_back(h.make_read(int(i % kNumPorts), 2, 0, line_burst(pool[i])));
  if (!run_concurrent(h, reads, 100000)) return;
  printf("zero strobes: %" PRIu64 " transactions, %" PRIu64 " of them zero-strobe writes, %" PRIu64
         " mask commits, %d downstream writes with no strobe\n",
         run.issued, run.zero_strobe_writes, commits, zero_writes);
  if (run.zero_strobe_writes == 0) h.env.fail("random: no zero-strobe write was sent");
  if (zero_writes == 0) h.env.fail("random: no downstream write with no strobe, so no zero-strobe write bypassed");
}

}  // namespace

SBK_TEST("top_zero_strobe_bypass_commit", bypass_commit);
SBK_TEST("top_zero_strobe_bypass_locked", bypass_locked);
SBK_TEST("top_zero_strobe_bypass_read", bypass_read);
SBK_TEST("top_zero_strobe_bypass_merged_write", bypass_merged_write);
SBK_TEST("top_zero_strobe_miss", miss_alone);
SBK_TEST("top_zero_strobe_miss_read", miss_read);
SBK_TEST("top_zero_strobe_miss_preload", miss_preload);
SBK_TEST("top_zero_strobe_miss_forward", miss_forward);
SBK_TEST("top_zero_strobe_hit", hit_clean);
SBK_TEST("top_zero_strobe_direct_bypass", direct_bypass);
SBK_TEST("top_zero_strobe_random", random_zero_strobe);

}  // namespace sbk
