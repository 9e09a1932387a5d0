#include <algorithm>
#include <cinttypes>
#include <set>
#include <string>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

// a write of one beat carrying the given bytes of one line, not yet issued
TxnPtr bytes_write(Harness& h, int port, int id, int part, uint64_t line, int lo, int hi) {
  const uint64_t addr = (line << 6) + uint64_t(lo & ~15);
  TxnPtr t = h.make_write(port, id, part, burst_at(addr, 0, 4, kIncr));
  uint16_t strobe = 0;
  for (int b = lo; b <= hi; b++) strobe |= uint16_t(1u << (b & 15));
  t->wstrb[0] = strobe;
  return t;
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

}  // namespace

// Every bank evicts dirty lines from fill passes that follow each other within a cycle or two,
// while the other banks compete for the buffer's one line write per cycle. Full-line write
// misses need no fill, so the passes of several ports land together. Each round writes distinct
// sets, so its end state does not depend on the order the model replays it in.
static void victim_register_rush(Harness& h) {
  h.write_mask(3, 0x0001);
  h.commit_masks();
  h.mem->knobs.write_latency_min = 4;
  h.mem->knobs.write_latency_max = 12;
  const int banks = h.build.num_banks;
  const int sets = std::min(h.build.sets_per_bank, 64);
  const int per_round = std::min(4 * banks, banks * sets);
  uint64_t tag = 1;

  // one dirty line in way 0 of every set used
  std::vector<TxnPtr> setup;
  for (int b = 0; b < banks; b++)
    for (int s = 0; s < sets; s++) setup.push_back(h.make_write(int(setup.size() % kNumPorts), 1, 3, line_burst(h.line_in(b, s, tag))));
  for (size_t i = 0; i < setup.size(); i += 40) {
    std::vector<TxnPtr> part(setup.begin() + long(i), setup.begin() + long(std::min(setup.size(), i + 40)));
    run_concurrent(h, part);
  }
  h.quiesce(32);
  replay(h, setup);
  h.model->take_down_ops();

  int rounds_done = 0;
  for (int round = 0; round < 48 && !h.hung(); round++) {
    tag++;
    const size_t mark = h.mem->log.size();
    // rounds rotate between two ports per bank, every port of a slot in one bank, and random banks
    std::set<std::pair<int, int>> used;
    std::vector<TxnPtr> writes;
    std::vector<uint64_t> lines;
    for (int n = 0; n < per_round; n++) {
      const int port = n % kNumPorts;
      const int slot = n / kNumPorts;
      int bank = 0;
      if (round % 3 == 0)
        bank = (slot + port / 2) % banks;
      else if (round % 3 == 1)
        bank = slot % banks;
      else
        bank = int(h.env.rng() % uint64_t(banks));
      int set = int(h.env.rng() % uint64_t(sets));
      while (used.count({bank, set})) set = (set + 1) % sets;
      used.insert({bank, set});
      const uint64_t line = h.line_in(bank, set, tag);
      TxnPtr t = h.make_write(port, 2 + slot % 4, 3, line_burst(line));
      t->not_before = h.env.cycle + 4;
      writes.push_back(t);
      lines.push_back(h.line_in(bank, set, tag - 1));
    }
    if (!run_concurrent(h, writes)) break;
    if (!h.quiesce(32)) break;
    replay(h, writes);
    char what[64];
    snprintf(what, sizeof what, "victim register round %d", round);
    h.compare_downstream(mark, what);
    memory_matches_model(h, lines, what);
    rounds_done++;
  }
  printf("victim register: %d rounds of %d dirty evictions\n", rounds_done, per_round);
  if (rounds_done != 48) h.env.fail("victim register: %d of 48 rounds finished", rounds_done);
  for (int b = 0; b < banks; b++) h.exact_line_read(b % kNumPorts, 5, 3, h.line_in(b, 0, tag));
}
SBK_TEST("top_victim_register_rush", victim_register_rush);

// DR-3: two byte stores hit one line from two ports 0 to 6 cycles apart, in one word or in two
// words, then a byte store and a full-word store. The bytes never overlap, so the line must end
// with both stores in it, whatever order the bank takes them in.
static void partial_write_pairs(Harness& h) {
  struct Pair {
    int first_lo, first_hi, second_lo, second_hi;
    const char* name;
  };
  const std::vector<Pair> pairs = {
      {3, 3, 5, 5, "one word"},
      {17, 17, 40, 40, "two words"},
      {9, 9, 16, 23, "byte and full word"},
      {0, 6, 7, 7, "seven bytes and the eighth"},
  };
  int index = 0;
  for (const Pair& pair : pairs) {
    for (int gap = 0; gap <= 6 && !h.hung(); gap++) {
      for (int ports = 0; ports < 2 && !h.hung(); ports++, index++) {
        const int bank = index % h.build.num_banks;
        const uint64_t x = h.line_in(bank, 100 + index % 120, 1 + uint64_t(index / 120));
        if (!h.exact_line_write(0, 1, 0, x, ~0ull)) return;
        h.quiesce(32);
        const size_t mark = h.mem->log.size();
        const int first_port = ports ? 4 : 1, second_port = ports ? 2 : 3;
        TxnPtr first = bytes_write(h, first_port, 2, 0, x, pair.first_lo, pair.first_hi);
        TxnPtr second = bytes_write(h, second_port, 3, 0, x, pair.second_lo, pair.second_hi);
        first->not_before = h.env.cycle + 3;
        second->not_before = first->not_before + uint64_t(gap);
        run_concurrent(h, {first, second});
        h.quiesce(32);
        replay(h, {first, second});
        char what[96];
        snprintf(what, sizeof what, "DR-3 %s, gap %d, ports %d and %d", pair.name, gap, first_port, second_port);
        h.compare_downstream(mark, what);
        if (!h.exact_line_read(0, 4, 0, x)) h.env.fail("%s: the line lost a store", what);
      }
    }
  }

  // a third store behind the pair, and a clean, so memory shows the merged line too
  const uint64_t x = h.line_in(0, 7, 9);
  h.exact_line_write(0, 1, 0, x, ~0ull);
  h.quiesce(32);
  std::vector<TxnPtr> stores = {bytes_write(h, 1, 2, 0, x, 1, 1), bytes_write(h, 2, 3, 0, x, 2, 2),
                                bytes_write(h, 3, 4, 0, x, 4, 4)};
  for (size_t i = 0; i < stores.size(); i++) stores[i]->not_before = h.env.cycle + 3 + i;
  run_concurrent(h, stores);
  h.quiesce(32);
  replay(h, stores);
  h.exact_line_read(0, 5, 0, x);
  exact_maint(h, SBK_MAINT_CMD_OP_CLEAN, SBK_MAINT_CMD_SCOPE_RANGE, 0, 0, 0, 0, x << 6, (x << 6) + 63);
  memory_matches_model(h, {x}, "DR-3: clean of three stores");
}
SBK_TEST("top_partial_write_pairs", partial_write_pairs);

namespace {

bool compare_read(Harness& h, const TxnPtr& t, const ReadResult& want, const char* what) {
  for (size_t n = 0; n < want.beat_data.size(); n++) {
    if (t->rresp[n] != want.beat_resp[n]) {
      h.env.fail("%s beat %zu: RRESP %d, model %d", what, n, t->rresp[n], want.beat_resp[n]);
      return false;
    }
    if (t->rdata[n] != want.beat_data[n]) {
      h.env.fail("%s beat %zu: data differs from the model", what, n);
      return false;
    }
  }
  return true;
}

bool compare_write(Harness& h, const TxnPtr& t, const WriteResult& want, const char* what) {
  if (t->bresp == want.bresp) return true;
  h.env.fail("%s: BRESP %d, model %d", what, t->bresp, want.bresp);
  return false;
}

uint64_t fill_cycle(const Harness& h, size_t mark, uint64_t line) {
  for (size_t i = mark; i < h.mem->log.size(); i++)
    if (h.mem->log[i].kind == DownEvent::kRead && h.mem->log[i].line == line) return h.mem->log[i].cycle;
  return 0;
}

}  // namespace

// Bursts that meet a fill of their own set, in model order. The set is full of dirty lines.
// A partial write misses on X, and while its fill is out one port sends, with one ID, a burst whose
// first line Y misses in the same set, a hit on the oldest line of the set and a read of X, which
// merges into X's miss, while another port hits a third line. The hits come before X's fill pass
// and move its victim. Then, where a burst of at most 256 beats can cover two lines of one set
// (at most 32 sets in the block), a write burst from L to the next line of L's set holds its W
// beats before that line until L's fill has installed L and evicted that very line, so the later
// line request misses on the line its own burst evicted.
static void fill_same_set(Harness& h) {
  const int banks = h.build.num_banks, ways = h.build.num_ways, sets = h.build.sets_per_bank;
  const int bank = banks - 1, set = 5 % sets;
  const uint64_t partial = byte_strobe(0, 15) | byte_strobe(40, 47);
  for (int t = 0; t < ways; t++) h.exact_line_write(0, 1, 0, h.line_in(bank, set, 0x20 + uint64_t(t)), partial);

  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  h.quiesce();
  h.model->take_down_ops();
  size_t mark = h.mem->log.size();
  const uint64_t x = h.line_in(bank, set, 0x40), y = h.line_in(bank, set, 0x41);
  const uint64_t oldest = h.line_in(bank, set, 0x20), third = h.line_in(bank, set, 0x22);
  TxnPtr a = line_write(h, 1, 1, 0, x, byte_strobe(8, 23));
  h.issue(a);
  if (!h.run_until([&] { return fills_of(h, mark, x) > 0; }, 2000, "fill of X")) return;
  TxnPtr b = h.make_read(2, 2, 0, burst_at(y << 6, 7, 4, kIncr));
  TxnPtr c = h.make_read(2, 2, 0, line_burst(oldest));
  TxnPtr d = h.make_read(2, 2, 0, line_burst(x));
  TxnPtr e = h.make_read(3, 5, 0, line_burst(third));
  for (const TxnPtr& t : {b, c, d, e}) t->not_before = h.env.cycle + 2;
  if (!run_concurrent(h, {b, c, d, e}) || !h.run_until([&] { return a->done; }, 2000, "write of X")) return;
  const uint64_t x_fill = fill_cycle(h, mark, x), y_fill = fill_cycle(h, mark, y);
  // every lookup must have come well before X's data returned
  uint64_t last_lookup = 0;
  for (const TxnPtr& t : {b, c, d, e}) last_lookup = std::max(last_lookup, t->t_addr);
  if (!y_fill || last_lookup + 100 > x_fill + 300)
    h.env.fail("same set: the bursts were not looked up during the fill of X (fill at %" PRIu64
               ", last handshake %" PRIu64 ", fill of Y at %" PRIu64 ")",
               x_fill, last_lookup, y_fill);
  h.quiesce();
  h.model->hold_installs();
  const WriteResult wa = h.model->write(a->port, a->id, a->user, a->burst, false, a->wdata, a->wstrb);
  const ReadResult rb = h.model->read(b->port, b->id, b->user, b->burst, false);
  const ReadResult rc = h.model->read(c->port, c->id, c->user, c->burst, false);
  // the other ID's hit is looked up during the fill too, so it goes ahead of the read of X, whose
  // merge the model gives as a hit after the installs
  const ReadResult re = h.model->read(e->port, e->id, e->user, e->burst, false);
  const ReadResult rd = h.model->read(d->port, d->id, d->user, d->burst, false);
  h.model->release_installs();
  compare_write(h, a, wa, "partial write miss of X");
  compare_read(h, b, rb, "burst missing on Y during the fill of X");
  compare_read(h, c, rc, "hit on the oldest line during the fill of X");
  compare_read(h, d, rd, "read of X merged into its miss");
  compare_read(h, e, re, "hit of another ID during the fill of X");
  settle_and_compare(h, mark, "bursts during a fill of their set");
  printf("same set: X filled at cycle %" PRIu64 ", Y at %" PRIu64 ", the last burst accepted at %" PRIu64 "\n", x_fill,
         y_fill, last_lookup);
  for (int t = 0; t < ways; t++) h.exact_line_read(4, 6, 0, h.line_in(bank, set, 0x20 + uint64_t(t)));
  h.exact_line_read(4, 6, 0, x);
  h.exact_line_read(4, 6, 0, y);

  const int global_sets = banks * sets;
  if (global_sets > 32) {
    printf("same set: one burst over two lines of a set needs at most 32 sets, this build has %d\n", global_sets);
    return;
  }
  // L and L + global_sets share a set and one 4 KiB page
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 40;
  const int own_set = 1 % sets;
  const uint64_t tag = 0x200;
  const uint64_t first = h.model->line_at(0, own_set, tag), later = h.model->line_at(0, own_set, tag + 1);
  h.exact_line_write(0, 1, 0, later, partial);
  for (int t = 2; t <= ways; t++) h.exact_line_write(0, 1, 0, h.model->line_at(0, own_set, tag + uint64_t(t)), partial);
  h.quiesce();
  h.model->take_down_ops();
  mark = h.mem->log.size();
  const int lines = global_sets + 1;
  TxnPtr w = h.make_write(1, 3, 0, burst_at(first << 6, 4 * lines - 1, 4, kIncr));
  for (int n = 0; n < 4 * lines; n++) w->wstrb[size_t(n)] = n % 4 == 1 ? 0x0FF0 : 0;
  w->w_hold_at = 4 * global_sets;
  h.issue(w);
  auto fills_back = [&] {
    for (int i = 0; i < global_sets; i++)
      if (!fills_of(h, mark, first + uint64_t(i))) return false;
    return true;
  };
  if (!h.run_until(fills_back, 5000, "fills of the burst's first lines")) return;
  // the fill passes, the write-back of the evicted line and its B, with room to spare
  h.run(600);
  const bool evicted_first = writes_of(h, mark, later) == 1;
  w->w_hold_at = -1;
  if (!h.run_until([&] { return w->done; }, 20000, "burst over two lines of one set")) return;
  h.quiesce();
  if (!evicted_first) h.env.fail("same set: the fill of line 0x%llx did not evict line 0x%llx while the burst waited",
                                 (unsigned long long)first, (unsigned long long)later);
  if (fills_of(h, mark, later) != 1)
    h.env.fail("same set: %d fills of line 0x%llx after its own burst evicted it", fills_of(h, mark, later),
               (unsigned long long)later);
  h.model->fill_before_request(size_t(global_sets));
  const WriteResult ww = h.model->write(w->port, w->id, w->user, w->burst, false, w->wdata, w->wstrb);
  compare_write(h, w, ww, "burst over two lines of one set");
  settle_and_compare(h, mark, "burst over two lines of one set");
  for (int i = 0; i < lines; i++) h.exact_line_read(4, 6, 0, first + uint64_t(i));
  for (int t = 2; t <= ways; t++) h.exact_line_read(4, 6, 0, h.model->line_at(0, own_set, tag + uint64_t(t)));
  printf("same set: burst of %d lines held before line 0x%llx until its first line was installed\n", lines,
         (unsigned long long)later);
}
SBK_TEST("top_fill_same_set", fill_same_set);

}  // namespace sbk
