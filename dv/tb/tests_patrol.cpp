#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

constexpr uint64_t kNever = ~uint64_t(0);

struct CycleHook {
  CycleHook(Harness& h, std::function<void()> fn) : h_(h) { h_.on_cycle = std::move(fn); }
  ~CycleHook() { h_.on_cycle = nullptr; }
  Harness& h_;
};

// a single-bit error planted in a data word, and the first cycle in which its cell holds the good
// value again
struct Planted {
  uint64_t line;
  int bank, set, way, word, bit;
  int good;
  uint64_t corrected;
};

class Corrections {
 public:
  explicit Corrections(Harness& h) : h_(h) {}

  bool plant(uint64_t line, int word, int bit) {
    Planted p{line, h_.model->bank_of(line), h_.model->set_of(line), h_.model->find_way(line), word, bit, 0, 0};
    if (p.way < 0) {
      h_.env.fail("line %llx is not in the model", (unsigned long long)line);
      return false;
    }
    p.good = h_.data_bit(p.bank, p.set, p.way, word, bit);
    if (p.good < 0 || !h_.flip_data_bit(p.bank, p.set, p.way, word, bit)) return false;
    planted.push_back(p);
    return true;
  }

  void sample() {
    for (Planted& p : planted)
      if (!p.corrected && h_.data_bit(p.bank, p.set, p.way, p.word, p.bit) == p.good) p.corrected = h_.env.cycle;
  }

  int left() const {
    return int(std::count_if(planted.begin(), planted.end(), [](const Planted& p) { return p.corrected == 0; }));
  }

  // The patrol visits a bank's ways in order, way index fastest, and corrects each error at its
  // visit, so its corrections of one bank taken in that order fall back in time once at most,
  // where the patrol started. A second fall is an error the patrol passed and corrected a patrol
  // later.
  bool in_patrol_order(const char* what) {
    bool ok = true;
    std::map<int, std::vector<const Planted*>> banks;
    for (const Planted& p : planted) banks[p.bank].push_back(&p);
    for (auto& kv : banks) {
      std::vector<const Planted*>& order = kv.second;
      std::sort(order.begin(), order.end(), [](const Planted* a, const Planted* b) {
        return a->set != b->set ? a->set < b->set : a->way < b->way;
      });
      std::vector<size_t> falls;
      for (size_t i = 0; i < order.size() && order.size() > 1; i++)
        if (order[(i + 1) % order.size()]->corrected < order[i]->corrected) falls.push_back(i);
      if (falls.size() <= 1) continue;
      ok = false;
      for (size_t i : falls) {
        const Planted* a = order[i];
        const Planted* b = order[(i + 1) % order.size()];
        h_.env.fail("%s: bank %d set %d way %d corrected at cycle %" PRIu64 ", after set %d way %d at cycle %" PRIu64
                    " (%zu falls in patrol order, of which one may be the patrol's start)",
                    what, a->bank, a->set, a->way, a->corrected, b->set, b->way, b->corrected, falls.size());
      }
    }
    return ok;
  }

  bool rows_match(const char* what) {
    bool ok = true;
    for (const Planted& p : planted) {
      const std::string row = h_.check_data_row(p.bank, p.set, p.way, h_.model->way(p.bank, p.set, p.way).data);
      if (row.empty()) continue;
      h_.env.fail("%s: %s", what, row.c_str());
      ok = false;
    }
    return ok;
  }

  uint64_t first() const {
    uint64_t c = kNever;
    for (const Planted& p : planted) c = std::min(c, p.corrected ? p.corrected : kNever);
    return c;
  }
  uint64_t last() const {
    uint64_t c = 0;
    for (const Planted& p : planted) c = std::max(c, p.corrected);
    return c;
  }

  // the first corrections in time order as bank:set:way@cycle, cycles counted from base
  void print_times(const char* what, uint64_t base, size_t most) const {
    std::vector<const Planted*> order;
    for (const Planted& p : planted)
      if (p.corrected) order.push_back(&p);
    std::sort(order.begin(), order.end(), [](const Planted* a, const Planted* b) { return a->corrected < b->corrected; });
    printf("%s: %zu corrections, in time order:", what, order.size());
    for (size_t i = 0; i < order.size() && i < most; i++)
      printf(" %d:%d:%d@%" PRIu64, order[i]->bank, order[i]->set, order[i]->way, order[i]->corrected - base);
    printf("%s\n", order.size() > most ? " ..." : "");
  }

  std::vector<Planted> planted;

 private:
  Harness& h_;
};

// whole-line reads kept open on the given ports, each answer checked against the model
class ReadLoop {
 public:
  ReadLoop(Harness& h, std::vector<int> ports, std::vector<uint64_t> lines, int partition, int open)
      : h_(h), ports_(std::move(ports)), lines_(std::move(lines)), partition_(partition), open_max_(open),
        open_(ports_.size(), 0) {}

  void step() {
    if (stopped_ || h_.hung()) return;
    for (size_t k = 0; k < ports_.size(); k++) {
      while (open_[k] < open_max_) {
        const uint64_t line = lines_[next_ % lines_.size()];
        TxnPtr t = h_.make_read(ports_[k], int(next_ % 8), partition_, line_burst(line));
        next_++;
        open_[k]++;
        t->on_done = [this, k](AxiTxn& done) {
          open_[k]--;
          check(done);
        };
        h_.issue(t);
      }
    }
  }

  void stop() { stopped_ = true; }
  bool drain() {
    stop();
    return h_.run_until([&] { return std::all_of(open_.begin(), open_.end(), [](int n) { return n == 0; }); }, 100000,
                        "reads of the loop");
  }

  uint64_t reads = 0;

 private:
  void check(AxiTxn& t) {
    reads++;
    const ReadResult want = h_.model->read(t.port, t.id, t.user, t.burst, false);
    for (size_t n = 0; n < want.beat_data.size(); n++) {
      if (t.rresp[n] == want.beat_resp[n] && t.rdata[n] == want.beat_data[n]) continue;
      h_.env.fail("port %d id %d read of line %llx beat %zu: RRESP %d and data %s, the model has RRESP %d", t.port,
                  t.id, (unsigned long long)(t.burst.addr >> 6), n, t.rresp[n],
                  t.rdata[n] == want.beat_data[n] ? "as the model's" : "not the model's", want.beat_resp[n]);
      return;
    }
  }

  Harness& h_;
  std::vector<int> ports_;
  std::vector<uint64_t> lines_;
  int partition_;
  int open_max_;
  std::vector<int> open_;
  uint64_t next_ = 0;
  bool stopped_ = false;
};

// Whole-line writes or reads of lines in distinct sets, issued together. Their order does not
// change the ways they take, so the model takes them in list order, and the downstream traffic
// and the read data are compared with it.
bool load_lines(Harness& h, const std::vector<uint64_t>& lines, bool write, int partition, const char* what) {
  std::set<std::pair<int, int>> places;
  for (uint64_t line : lines)
    if (!places.insert({h.model->bank_of(line), h.model->set_of(line)}).second) {
      h.env.fail("%s: two lines in bank %d set %d", what, h.model->bank_of(line), h.model->set_of(line));
      return false;
    }
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  std::vector<TxnPtr> txns;
  for (size_t i = 0; i < lines.size(); i++) {
    const int port = int(i % kNumPorts);
    txns.push_back(write ? h.make_write(port, 1, partition, line_burst(lines[i]))
                         : h.make_read(port, 1, partition, line_burst(lines[i])));
  }
  if (!run_concurrent(h, txns, 400000)) return false;
  bool ok = true;
  for (const TxnPtr& t : txns) {
    if (t->write) {
      const WriteResult want = h.model->write(t->port, t->id, t->user, t->burst, false, t->wdata, t->wstrb);
      if (t->bresp != want.bresp) {
        h.env.fail("%s: BRESP %d for line %llx, the model has %d", what, t->bresp,
                   (unsigned long long)(t->burst.addr >> 6), want.bresp);
        ok = false;
      }
      continue;
    }
    const ReadResult want = h.model->read(t->port, t->id, t->user, t->burst, false);
    if (t->rdata != want.beat_data || t->rresp != want.beat_resp) {
      h.env.fail("%s: the read of line %llx differs from the model", what, (unsigned long long)(t->burst.addr >> 6));
      ok = false;
    }
  }
  return settle_and_compare(h, mark, what) && ok;
}

// runs until every planted error is corrected or the limit is reached
bool wait_corrected(Harness& h, const std::vector<Corrections*>& watches, uint64_t limit, const char* what) {
  const uint64_t start = h.env.cycle;
  auto left = [&] {
    int n = 0;
    for (const Corrections* w : watches) n += w->left();
    return n;
  };
  while (left() > 0 && !h.hung() && h.env.cycle - start < limit) h.tick();
  if (left() == 0) return true;
  size_t planted = 0;
  for (const Corrections* w : watches) planted += w->planted.size();
  h.env.fail("%s: %d of %zu planted errors still in the array after %" PRIu64 " cycles", what, left(), planted,
             h.env.cycle - start);
  return false;
}

uint32_t err_corr_count(Harness& h) { return h.reg_read(SBK_ERR_CORR_CNT_OFFSET); }

// DR-21: two ports read two lines of bank 0 whose stuck data bits give a correctable error on
// every read, while the patrol runs at SCRUB_INTERVAL 2 over single errors in a line of every set
// of bank 0 that nothing else touches, and a clean by range and a clean by partition run through
// the same engine queue. The patrol must correct every planted error in patrol order, both
// commands must complete, and every read must return the model's data.
void scrub_stuck_bit(Harness& h) {
  const int banks = h.build.num_banks, sets = h.build.sets_per_bank, ways = h.build.num_ways;
  const uint64_t stuck_dirty = h.model->line_at(0, 1 % sets, 0xC00);
  const uint64_t stuck_clean = h.model->line_at(0, 2 % sets, 0xC01);
  const int span = std::min(16, sets);
  const int range_set = sets >= 32 ? 16 : 0, owned_set = sets >= 64 ? 32 : 0;
  std::vector<uint64_t> quiet, range, owned;
  for (int s = 0; s < sets; s++) quiet.push_back(h.model->line_at(0, s, 0xD00));
  for (int s = 0; s < span; s++)
    for (int b = 0; b < banks; b++) {
      range.push_back(h.model->line_at(b, range_set + s, 0xE00));
      owned.push_back(h.model->line_at(b, owned_set + s, 0xF00));
    }

  // lines in place
  if (!load_lines(h, range, true, 0, "dirty lines of the range")) return;
  if (!load_lines(h, owned, true, 0, "dirty lines of partition 0")) return;
  if (!h.exact_line_write(0, 1, 0, stuck_dirty, kNever) || !h.exact_line_read(0, 1, 0, stuck_clean)) return;
  if (!load_lines(h, quiet, false, 1, "quiet lines of partition 1")) return;

  // stuck bits and planted errors
  struct Stuck {
    uint64_t line;
    int word, bit;
  };
  for (const Stuck& s : {Stuck{stuck_dirty, 2, 17}, Stuck{stuck_clean, 5, 66}}) {
    const int bank = h.model->bank_of(s.line), set = h.model->set_of(s.line), way = h.model->find_way(s.line);
    const int value = h.data_bit(bank, set, way, s.word, s.bit);
    if (value < 0 || !h.stick_data_bit(bank, set, way, s.word, s.bit, value ^ 1)) return;
  }
  Corrections watch(h);
  for (size_t i = 0; i < quiet.size(); i++)
    if (!watch.plant(quiet[i], int(i % 8), int((7 * i + 3) % 72))) return;

  ReadLoop loop(h, {0, 1}, {stuck_dirty, stuck_clean}, 0, 8);
  CycleHook hook(h, [&] {
    loop.step();
    watch.sample();
  });
  const uint32_t interval = 2;
  const uint64_t patrol = uint64_t(sets) * uint64_t(ways) * interval;
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, interval);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  const uint64_t enabled = h.env.cycle;
  h.run(patrol / 4 + 100);

  // both commands while the patrol and the reads run
  const uint64_t limit = 4 * patrol + 20000;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  const uint64_t range_start = byte_addr(range.front()), range_end = line_end(range.back());
  uint64_t maint_cycles[2] = {h.env.cycle, 0};
  if (!h.maint_command(kClean, kRange, 0, range_start, range_end, limit)) {
    printf("clean by range: DONE not seen in %" PRIu64 " cycles, %d of %zu planted errors left, %" PRIu64
           " reads of the stuck lines\n",
           limit, watch.left(), watch.planted.size(), loop.reads);
    return;
  }
  h.model->maint_range(CacheModel::kClean, range_start, range_end);
  maint_cycles[0] = h.env.cycle - maint_cycles[0];
  maint_cycles[1] = h.env.cycle;
  if (!h.maint_command(kClean, kPartition, Harness::maint_target(0, 0, 0, 0), 0, 0, limit)) {
    printf("clean by partition: DONE not seen in %" PRIu64 " cycles, %d of %zu planted errors left\n", limit,
           watch.left(), watch.planted.size());
    return;
  }
  h.model->maint_partition(CacheModel::kClean, 0);
  maint_cycles[1] = h.env.cycle - maint_cycles[1];

  const bool all = wait_corrected(h, {&watch}, 4 * patrol + 20000, "patrol under reads of stuck bits");
  printf("stuck bits: %" PRIu64 " reads of the stuck lines, cleans done in %" PRIu64 " and %" PRIu64
         " cycles, %zu planted errors corrected from cycle %" PRIu64 " to %" PRIu64 " after SCRUB_EN, %d left\n",
         loop.reads, maint_cycles[0], maint_cycles[1], watch.planted.size() - size_t(watch.left()),
         watch.first() == kNever ? 0 : watch.first() - enabled, watch.last() ? watch.last() - enabled : 0,
         watch.left());
  watch.print_times("stuck bits", enabled, 48);
  if (!loop.drain()) return;
  if (!stop_scrubber(h)) return;
  if (all) watch.in_patrol_order("patrol under reads of stuck bits");
  watch.rows_match("after the patrol");

  // every detection is an event: each read of a stuck line finds its word, and the patrol each
  // planted error at least once
  if (!h.quiesce()) return;
  h.compare_ops(mark, h.model->take_down_ops(), "write-backs of both cleans");
  const uint32_t corrected = err_corr_count(h);
  if (corrected < loop.reads + watch.planted.size())
    h.env.fail("ERR_CORR_CNT %u, below the %" PRIu64 " reads of the stuck lines and %zu planted errors", corrected,
               loop.reads, watch.planted.size());
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "stuck bits");
  h.expect_reg(SBK_MAINT_STATUS_OFFSET, SBK_MAINT_STATUS_DONE_MASK, "MAINT_STATUS after the cleans");
  h.exact_line_read(2, 3, 0, stuck_dirty);
  h.exact_line_read(2, 3, 0, stuck_clean);
  h.release_stuck();
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) h.env.fail("model invariant: %s", inv.c_str());
}

// Every way of one set of bank 0 holds a single error, dirty and clean lines alternating, with
// the errors in different words and one in the check bits. Ports 0 to 3 read a quarter of the
// ways in a loop, and every other set of bank 0 holds one planted error that nothing but the
// patrol reaches. At SCRUB_INTERVAL 1 every error must be corrected, those that the ports do not
// read in patrol order, and a further patrol must find nothing.
void scrub_every_way_reads(Harness& h) {
  const int sets = h.build.sets_per_bank, ways = h.build.num_ways;
  const int set = 5 % sets;
  std::vector<uint64_t> lines, markers;
  for (int t = 0; t < ways; t++) lines.push_back(h.model->line_at(0, set, 0xA0 + uint64_t(t)));
  for (int s = 0; s < sets; s++)
    if (s != set) markers.push_back(h.model->line_at(0, s, 0xB0));
  for (int t = 0; t < ways; t++) {
    const bool ok = t % 2 == 0 ? h.exact_line_write(0, 1, 0, lines[size_t(t)], kNever)
                               : h.exact_line_read(0, 1, 0, lines[size_t(t)]);
    if (!ok) return;
  }
  if (!load_lines(h, markers, false, 0, "one line in every other set")) return;

  const int read_ways = std::max(1, ways / 4);
  Corrections by_patrol(h), by_either(h);
  for (int t = 0; t < ways; t++) {
    const int bit = t == ways - 1 ? 64 + t % 8 : (11 * t + 3) % 72;
    if (!(t < read_ways ? by_either : by_patrol).plant(lines[size_t(t)], t % 8, bit)) return;
  }
  for (size_t i = 0; i < markers.size(); i++)
    if (!by_patrol.plant(markers[i], int(i % 8), int((13 * i + 5) % 72))) return;

  ReadLoop loop(h, {0, 1, 2, 3}, std::vector<uint64_t>(lines.begin(), lines.begin() + read_ways), 0, 4);
  CycleHook hook(h, [&] {
    loop.step();
    by_patrol.sample();
    by_either.sample();
  });
  const uint64_t patrol = uint64_t(sets) * uint64_t(ways);
  // The engine input gets weight 15 against 1 for each port, because at equal weights the reads
  // slow the patrol about fivefold and it no longer meets errors faster than they drain.
  h.reg_write(SBK_WEIGHT_OFFSET, 0x00F11111u);
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  const uint64_t enabled = h.env.cycle;
  const bool all = wait_corrected(h, {&by_patrol, &by_either}, 4 * patrol + 5000, "patrol beside reads of the set");
  int main_left = 0;
  for (const Planted& p : by_patrol.planted) main_left += p.set == set && !p.corrected;
  for (const Planted& p : by_either.planted) main_left += !p.corrected;
  printf("every way under reads: %d of %d ways of bank 0 set %d and %d of %zu other sets left, corrections from cycle "
         "%" PRIu64 " to %" PRIu64 " after SCRUB_EN, %" PRIu64 " reads\n",
         main_left, ways, set, by_patrol.left() - (main_left - by_either.left()), markers.size(),
         by_patrol.first() == kNever ? 0 : by_patrol.first() - enabled,
         std::max(by_patrol.last(), by_either.last()) ? std::max(by_patrol.last(), by_either.last()) - enabled : 0,
         loop.reads);
  by_patrol.print_times("every way under reads", enabled, 48);
  if (all) by_patrol.in_patrol_order("patrol beside reads of the set");
  by_patrol.rows_match("after the patrol");
  by_either.rows_match("after the patrol");

  // nothing left to find
  const size_t planted = by_patrol.planted.size() + by_either.planted.size();
  const uint32_t corrected = err_corr_count(h);
  if (corrected < planted) h.env.fail("ERR_CORR_CNT %u for %zu planted errors", corrected, planted);
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "every way under reads");
  h.reg_write(SBK_ERR_CLEAR_OFFSET, SBK_ERR_CLEAR_CLEAR_MASK);
  h.model->clear_errors();
  h.run(patrol + 200);
  h.expect_reg(SBK_ERR_INFO_OFFSET, 0, "a further patrol");
  h.expect_reg(SBK_ERR_CORR_CNT_OFFSET, 0, "a further patrol");
  if (!loop.drain() || !stop_scrubber(h)) return;

  // the dirty lines leave with the model's data
  exact_maint(h, kClean, kPartition, 0, 0, 0, 0);
  for (uint64_t line : lines) h.exact_line_read(4, 5, 0, line);
}

// The patrol's first request is due in the first cycle after INIT_DONE. SCRUB_INTERVAL 1 and
// SCRUB_EN are written in the first cycles of the reset sweep, and five ports present reads from
// the first cycle after reset, four of them in a loop over lines of the sets the patrol visits
// first. Tag entries that held double errors before the reset must log nothing. Single errors
// planted afterwards in lines that only the patrol reaches are each found once and corrected in
// patrol order.
void scrub_from_reset(Harness& h) {
  const int banks = h.build.num_banks, sets = h.build.sets_per_bank, ways = h.build.num_ways;
  for (int b = 0; b < banks; b++)
    for (int s = 0; s < std::min(sets, 8); s++)
      for (int w : {0, ways - 1}) {
        h.flip_tag_bit(b, s, w, 1);
        h.flip_tag_bit(b, s, w, 5);
      }

  std::vector<uint64_t> hot, quiet;
  for (int b = 0; b < banks; b++) hot.push_back(h.model->line_at(b, 0, 0x300));
  hot.push_back(h.model->line_at(0, 1 % sets, 0x301));
  const int quiet_sets = std::min(sets - 2, 8);
  for (int b = 0; b < banks; b++)
    for (int s = 0; s < quiet_sets; s++) quiet.push_back(h.model->line_at(b, 2 + s, 0x310));

  std::vector<std::pair<uint32_t, uint64_t>> status;
  bool polling = true;
  std::function<void()> poll = [&] {
    h.reg_read_async(SBK_STATUS_OFFSET, [&](uint32_t v, bool, uint64_t at) {
      status.push_back({v, at});
      if (polling) poll();
    });
  };
  ReadLoop loop(h, {0, 1, 2, 3}, hot, 0, 4);
  std::vector<TxnPtr> first;
  size_t mark = 0;
  h.set_reset_hook([&] {
    h.reg_write_async(SBK_SCRUB_INTERVAL_OFFSET, 1);
    h.reg_write_async(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
    poll();
    mark = h.mem->log.size();
    h.model->take_down_ops();
    for (uint64_t line : quiet) {
      first.push_back(h.make_read(4, 1, 1, line_burst(line)));
      h.issue(first.back());
    }
    loop.step();
  });
  const bool reset_ok = h.reset(6);
  h.set_reset_hook(nullptr);
  if (!reset_ok) return;
  CycleHook hook(h, [&] { loop.step(); });
  h.run_until([&] { return all_done(first); }, 100000, "reads of the quiet lines");
  polling = false;
  h.run_until([&] { return h.apb->idle(); }, 1000, "last STATUS read");
  if (h.hung()) return;

  // STATUS.SCRUB_BUSY rises one cycle after INIT_DONE and SCRUB_EN are both 1
  bool init_seen = false;
  int after_init = 0;
  for (const auto& s : status) {
    const bool init = s.first & SBK_STATUS_INIT_DONE_MASK, busy = s.first & SBK_STATUS_SCRUB_BUSY_MASK;
    if (!init && busy) h.env.fail("STATUS 0x%x at cycle %" PRIu64 ": SCRUB_BUSY before INIT_DONE", s.first, s.second);
    if (init && init_seen && !busy)
      h.env.fail("STATUS 0x%x at cycle %" PRIu64 ": SCRUB_BUSY 0 a cycle or more after INIT_DONE", s.first, s.second);
    after_init += init_seen;
    init_seen = init_seen || init;
  }
  if (after_init == 0) h.env.fail("no STATUS read after the one that saw INIT_DONE (%zu reads)", status.size());

  // the first address handshake in the first cycle of a ready
  uint64_t first_addr = kNever;
  for (const TxnPtr& t : first) first_addr = std::min(first_addr, t->t_addr);
  if (first_addr != h.first_addr_ready_cycle() || first_addr > h.init_done_cycle() + 1)
    h.env.fail("first quiet read taken at cycle %" PRIu64 ", an address ready first high at %" PRIu64
               ", INIT_DONE read at %" PRIu64,
               first_addr, h.first_addr_ready_cycle(), h.init_done_cycle());
  for (const TxnPtr& t : first) {
    const ReadResult want = h.model->read(t->port, t->id, t->user, t->burst, false);
    if (t->rdata != want.beat_data || t->rresp != want.beat_resp)
      h.env.fail("quiet read of line %llx differs from the model", (unsigned long long)(t->burst.addr >> 6));
  }
  h.expect_reg(SBK_ERR_INFO_OFFSET, 0, "patrol from reset over swept tag rows");
  h.expect_reg(SBK_ERR_CORR_CNT_OFFSET, 0, "patrol from reset over swept tag rows");
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "patrol from reset over swept tag rows");

  // planted errors that only the patrol reaches
  Corrections watch(h);
  for (size_t i = 0; i < quiet.size(); i++)
    if (!watch.plant(quiet[i], int(i % 8), int((5 * i + 2) % 72))) return;
  struct TagError {
    int bank, set, way;
  };
  std::vector<TagError> tags;
  for (int b = 0; b < banks; b++) {
    const int s = 2 + quiet_sets - 1, w = ways - 1;
    if (h.model->way(b, s, w).valid) continue;
    h.flip_tag_bit(b, s, w, 3);
    tags.push_back({b, s, w});
  }
  CycleHook watching(h, [&] {
    loop.step();
    watch.sample();
  });
  const uint64_t patrol = uint64_t(sets) * uint64_t(ways);
  const uint64_t planted_at = h.env.cycle;
  const bool all = wait_corrected(h, {&watch}, 4 * patrol + 5000, "patrol from reset");
  h.run(patrol + 200);
  printf("patrol from reset: INIT_DONE read %" PRIu64 " cycles after reset, first read taken %" PRId64
         " cycles after that read, %zu STATUS reads, %zu data and %zu tag errors planted, data corrected %" PRIu64
         " to %" PRIu64 " cycles after planting, %" PRIu64 " loop reads\n",
         h.init_done_cycle() - h.reset_release_cycle(), int64_t(first_addr) - int64_t(h.init_done_cycle()), status.size(),
         watch.planted.size(), tags.size(), watch.first() == kNever ? 0 : watch.first() - planted_at,
         watch.last() ? watch.last() - planted_at : 0, loop.reads);
  watch.print_times("patrol from reset", planted_at, 48);
  if (all) watch.in_patrol_order("patrol from reset");
  watch.rows_match("after the patrol");
  for (const TagError& t : tags) {
    const std::string row = h.check_tag_row(t.bank, t.set);
    if (!row.empty()) h.env.fail("after the patrol: %s", row.c_str());
  }

  // each planted error found once, and the captured one among them
  const size_t planted = watch.planted.size() + tags.size();
  h.expect_reg(SBK_ERR_CORR_CNT_OFFSET, uint32_t(planted), "patrol from reset");
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "patrol from reset");
  const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET);
  const int type = int(info & SBK_ERR_INFO_TYPE_MASK), bank = int((info & SBK_ERR_INFO_BANK_MASK) >> SBK_ERR_INFO_BANK_SHIFT);
  const int set = int((info & SBK_ERR_INFO_SET_MASK) >> SBK_ERR_INFO_SET_SHIFT);
  const int way = int((info & SBK_ERR_INFO_WAY_MASK) >> SBK_ERR_INFO_WAY_SHIFT);
  const uint64_t addr = uint64_t(h.reg_read(SBK_ERR_ADDR_LO_OFFSET)) | (uint64_t(h.reg_read(SBK_ERR_ADDR_HI_OFFSET)) << 32);
  bool known = false;
  for (const Planted& p : watch.planted)
    known = known || (type == CacheModel::kErrCorrData && bank == p.bank && set == p.set && way == p.way &&
                      addr == byte_addr(p.line));
  for (const TagError& t : tags)
    known = known || (type == CacheModel::kErrCorrTag && bank == t.bank && set == t.set && way == t.way &&
                      addr == byte_addr(h.model->line_at(t.bank, t.set, 0)));
  if (!(info & SBK_ERR_INFO_VALID_MASK) || !known)
    h.env.fail("ERR_INFO 0x%08x with address %llx is none of the planted errors", info, (unsigned long long)addr);

  if (!loop.drain() || !stop_scrubber(h)) return;
  settle_and_compare(h, mark, "fills from the first cycle after reset");
}

}  // namespace

SBK_TEST("top_scrub_stuck_bit", scrub_stuck_bit);
SBK_TEST("top_scrub_every_way_reads", scrub_every_way_reads);
SBK_TEST("top_scrub_from_reset", scrub_from_reset);

}  // namespace sbk
