#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

constexpr int kTargetPart = 1;
constexpr int kEvictPart = 2;
constexpr int kOneWayPart = 3;
constexpr int kOtherPart = 4;

constexpr uint64_t kTargetTag = 0x140;
constexpr uint64_t kEvictTag = 0x180;
constexpr uint64_t kEvictTag2 = 0x1A0;
constexpr uint64_t kOtherTag = 0x1C0;
constexpr uint64_t kFirstEvictTag = 0x1F0;

constexpr uint32_t kErrorIrqs = SBK_IRQ_STATUS_ECC_CORR_MASK | SBK_IRQ_STATUS_ECC_UNCORR_MASK |
                                SBK_IRQ_STATUS_DN_ERR_MASK | SBK_IRQ_STATUS_FATAL_MASK | SBK_IRQ_STATUS_PART_ERR_MASK;

struct Expected {
  TxnPtr txn;
  ReadResult want;
};

// Dirty lines that ports wrote are evicted by other traffic while the memory fails some of their
// write-backs. Each round fills the target sets with target lines alone, so that every later
// install in those sets evicts a target line while one is left and no target line is evicted
// twice. Which lines fail, what is written back and what is read afterwards then follow from the
// specification, whatever the order of the traffic.
class WriteBackErrors {
 public:
  explicit WriteBackErrors(Harness& h) : h_(h) {
    const int ways = h.build.num_ways;
    small_ = h.build.num_banks * h.build.sets_per_bank < 64;
    const std::vector<int> target_sets = small_ ? std::vector<int>{0, 1} : std::vector<int>{3, 9};
    const std::vector<int> other_sets = small_ ? std::vector<int>{2, 3} : std::vector<int>{20, 21, 22};
    for (int set : target_sets)
      for (int bank = h.build.num_banks - 1; bank >= 0; bank--) {
        std::vector<uint64_t> lines;
        for (int k = 0; k < ways; k++) lines.push_back(h.line_in(bank, set, kTargetTag + uint64_t(k)));
        groups_.push_back(lines);
        for (uint64_t l : lines) targets_.push_back(l);
      }
    target_set_ = std::set<uint64_t>(targets_.begin(), targets_.end());
    evictors_ = lines_in_sets(h, target_sets, kEvictTag, ways + 4);
    evictors2_ = lines_in_sets(h, target_sets, kEvictTag2, ways + 4);
    others_ = lines_in_sets(h, other_sets, kOtherTag, small_ ? ways + 2 : ways / 2);
    // the first line of the first three groups: the first failed write-back, then a dirty line
    // with a poisoned word whose write-back fails, and one whose write-back succeeds
    first_ = groups_[0][0];
    poison_fail_ = groups_[1][0];
    poison_ok_ = groups_[2][0];
    h.model->set_downstream([this](uint64_t line, bool write) -> int {
      if (!write) return kOkay;
      auto it = model_fail_.find(line);
      return it == model_fail_.end() ? kOkay : it->second;
    });
  }

  ~WriteBackErrors() {
    Harness& h = h_;
    h.model->set_downstream(
        [&h](uint64_t line, bool write) { return write ? h.errors.write_resp(line) : h.errors.read_resp(line); });
  }

  void run() {
    configure();
    fill_targets();
    if (stopped()) return;
    first_failure();
    if (stopped()) return;
    evict_round(evictors_, "first round");
    if (stopped()) return;
    clear_interrupts("first round");
    read_back("first round");
    if (stopped()) return;
    second_round();
    if (stopped()) return;
    read_back("second round");
    h_.errors.clear();
    printf("write-back errors: %zu target lines, %d failed write-backs, %d with a poisoned word, %" PRIu64
           " exact line reads\n",
           targets_.size(), failed_total_, int(poison_words_.size()), exact_reads_);
  }

 private:
  bool stopped() const { return h_.hung() || h_.failed(); }
  void mark(const char* step) { printf("write-back errors: %s at cycle %" PRIu64 "\n", step, h_.env.cycle); }

  void configure() {
    const uint32_t all = (1u << h_.build.num_ways) - 1;
    set_masks(h_, {{kTargetPart, all}, {kEvictPart, all}, {kOneWayPart, 0x1}, {kOtherPart, all}});
    write_irq_enable(kErrorIrqs);
    for (int p = 0; p < kNumPorts; p++) busy_port_knobs(*h_.ports[size_t(p)]);
    busy_memory_knobs(h_.mem->knobs, 100);
  }

  AxiBurst burst_in(uint64_t line) {
    TrafficMix mix;
    mix.lines = {line};
    mix.within_line = true;
    return random_burst(h_.env, mix);
  }

  TxnPtr write_in(int port, uint64_t line) {
    const AxiBurst b = burst_in(line);
    TxnPtr t = h_.make_write(port, int(env_rand(h_.env, 13)), kTargetPart, b);
    h_.fill_write(*t, h_.env.chance(0.4));
    return t;
  }

  // Issues each port's list in order, at most three waiting per port, with the runner's traffic
  // beside it, and waits until every transaction has its response.
  bool issue_lists(std::vector<std::vector<TxnPtr>> lists, TrafficRunner* traffic, const char* what) {
    std::vector<size_t> next(lists.size(), 0);
    std::vector<TxnPtr> all;
    const uint64_t start = h_.env.cycle;
    auto pending = [&] {
      for (size_t p = 0; p < lists.size(); p++)
        if (next[p] < lists[p].size()) return true;
      return false;
    };
    while (pending() || (traffic && !traffic->finished())) {
      if (h_.hung()) return false;
      if (h_.env.cycle - start > 4000000) {
        h_.env.fail("%s: not finished after 4000000 cycles", what);
        return false;
      }
      for (size_t p = 0; p < lists.size(); p++) {
        if (next[p] >= lists[p].size() || h_.ports[p]->queued() >= 3 || !h_.env.chance(0.5)) continue;
        const TxnPtr& t = lists[p][next[p]++];
        all.push_back(t);
        h_.issue(t);
      }
      if (traffic) traffic->step();
      h_.tick();
    }
    if (!h_.run_until([&] { return all_done(all); }, 400000, what))
      return false;
    return h_.quiesce();
  }

  // Downstream traffic of the target lines since mark against the model's, line by line: the
  // same fills and the same writes with the same strobes and data.
  bool compare_targets(size_t mark, const std::vector<DownOp>& want, const char* what) {
    struct Seen {
      int fills = 0;
      std::vector<std::pair<uint64_t, LineData>> writes;
    };
    std::map<uint64_t, Seen> seen, expected;
    for (const DownOp& op : want) {
      if (!target_set_.count(op.line)) continue;
      if (op.kind == DownOp::kFill)
        expected[op.line].fills++;
      else
        expected[op.line].writes.push_back({op.strobe, op.data});
    }
    for (size_t i = mark; i < h_.mem->log.size(); i++) {
      const DownEvent& e = h_.mem->log[i];
      if (!target_set_.count(e.line)) continue;
      if (e.kind == DownEvent::kRead)
        seen[e.line].fills++;
      else
        seen[e.line].writes.push_back({e.strobe, e.data});
    }
    bool ok = true;
    for (uint64_t line : targets_) {
      const Seen& a = seen[line];
      const Seen& b = expected[line];
      bool same = a.fills == b.fills && a.writes.size() == b.writes.size();
      for (size_t i = 0; same && i < a.writes.size(); i++) {
        same = a.writes[i].first == b.writes[i].first;
        for (int k = 0; same && k < 64; k++)
          if ((b.writes[i].first >> k) & 1) same = a.writes[i].second[size_t(k)] == b.writes[i].second[size_t(k)];
      }
      if (same) continue;
      h_.env.fail("%s: line %llx has %d fills and %zu writes%s, the model %d fills and %zu writes", what,
                  (unsigned long long)line, a.fills, a.writes.size(),
                  a.fills == b.fills && a.writes.size() == b.writes.size() ? " with other strobes or data" : "",
                  b.fills, b.writes.size());
      ok = false;
    }
    return ok;
  }

  bool check_target_counters(const char* what) {
    h_.run(32);
    const CacheModel::PartCounters& c = h_.model->counters(kTargetPart);
    bool ok = h_.expect_reg(SBK_OCC_OFFSET(kTargetPart), c.occ, what);
    ok = h_.expect_reg(SBK_WB_OFFSET(kTargetPart), c.wb, what) && ok;
    return ok;
  }

  // irq_err against the level that the model's IRQ_STATUS and the enable give
  bool check_irq_pin(const char* what) {
    h_.run(2);
    const uint32_t status = h_.model->error_log().irq_status;
    const bool want = (status & enable_ & kErrorIrqs) != 0;
    if (bool(h_.dut()->irq_err) == want) return true;
    h_.env.fail("%s: irq_err %d, expected %d (IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x in the model)", what,
                int(h_.dut()->irq_err), int(want), status, enable_);
    return false;
  }

  void write_irq_enable(uint32_t v) {
    enable_ = v;
    h_.reg_write(SBK_IRQ_ENABLE_OFFSET, v);
  }

  void clear_irq(uint32_t bits) {
    h_.reg_write(SBK_IRQ_STATUS_OFFSET, bits);
    h_.model->error_log().irq_status &= ~bits;
  }

  void arm(uint64_t line, int resp) {
    h_.errors.set_write_error(line, resp, 1);
    model_fail_[line] = resp;
  }

  // Round one, step one: the first line of every group is written alone, so it takes way 0 of its
  // empty set, and then ports fill the sets with concurrent writes and reads of the target partition.
  // Each line has one writer port, so its content is set by that port's AW order.
  void fill_targets() {
    mark("fill");
    for (const auto& g : groups_) {
      if (!h_.exact_line_write(0, 1, kTargetPart, g[0], ~0ull)) return;
      if (h_.model->find_way(g[0]) != 0)
        h_.env.fail("fill: the model puts line %llx in way %d", (unsigned long long)g[0], h_.model->find_way(g[0]));
    }
    const size_t mark_log = h_.mem->log.size();
    const int ways = h_.build.num_ways;
    std::vector<int> writes_left(targets_.size(), 0);
    for (size_t i = 0; i < targets_.size(); i++) {
      if (i % size_t(ways) % 4 == 3)
        clean_.insert(targets_[i]);
      else
        writes_left[i] = 1 + int(env_rand(h_.env, 3));
    }
    // passes over the lines in a random order, one write of each line per pass, so that a port's
    // list holds its lines' writes in creation order
    std::vector<std::vector<TxnPtr>> lists(kNumPorts);
    std::vector<TxnPtr> order;
    std::vector<size_t> shuffled(targets_.size());
    for (size_t i = 0; i < shuffled.size(); i++) shuffled[i] = i;
    for (int pass = 0; pass < 3; pass++) {
      std::shuffle(shuffled.begin(), shuffled.end(), h_.env.rng);
      for (size_t i : shuffled) {
        const uint64_t line = targets_[i];
        const int writer = int(i % kNumPorts);
        if (writes_left[i] > 0) {
          writes_left[i]--;
          TxnPtr t = write_in(writer, line);
          lists[size_t(writer)].push_back(t);
          order.push_back(t);
        }
        if (pass == 0 ? clean_.count(line) != 0 : h_.env.chance(0.3)) {
          const int reader = int((writer + 1 + env_rand(h_.env, 4)) % kNumPorts);
          TxnPtr r = h_.make_read(reader, int(env_rand(h_.env, 13)), kTargetPart, burst_in(line));
          lists[size_t(reader)].push_back(r);
          order.push_back(r);
        }
      }
    }
    if (!issue_lists(lists, nullptr, "fill")) return;
    h_.model->take_down_ops();
    replay(h_, order);
    std::vector<DownOp> ops = h_.model->take_down_ops();
    for (const DownOp& op : ops)
      if (op.kind != DownOp::kFill) h_.env.fail("fill: the model writes line %llx back", (unsigned long long)op.line);
    for (size_t i = mark_log; i < h_.mem->log.size(); i++)
      if (h_.mem->log[i].kind == DownEvent::kWrite)
        h_.env.fail("fill: line %llx written downstream while no set is over full",
                    (unsigned long long)h_.mem->log[i].line);
    for (uint64_t line : targets_) {
      const int way = h_.model->find_way(line);
      const bool clean = clean_.count(line) != 0;
      if (way < 0 || h_.model->way(h_.model->bank_of(line), h_.model->set_of(line), way).dirty == clean)
        h_.env.fail("fill: the model does not hold line %llx as the test needs", (unsigned long long)line);
    }
    check_target_counters("fill");
    h_.check_error_log("fill");
    check_irq_pin("fill");
  }

  // a double error in one data word of a line in way 0
  bool poison(uint64_t line) {
    const int word = int(env_rand(h_.env, 8));
    const int bit_a = int(env_rand(h_.env, 64));
    const int bit_b = (bit_a + 1 + int(env_rand(h_.env, 63))) % 64;
    const int bank = h_.model->bank_of(line), set = h_.model->set_of(line);
    if (!h_.flip_data_bit(bank, set, 0, word, bit_a) || !h_.flip_data_bit(bank, set, 0, word, bit_b)) {
      h_.env.fail("poison: no data cell for line %llx (%s)", (unsigned long long)line, h_.array_error().c_str());
      return false;
    }
    h_.errors.set_ecc_line(line);
    h_.model->poison_cached_word(line, word);
    poison_words_[line] = word;
    return true;
  }

  // The failures of round one are armed, and the first target line is evicted alone through a
  // partition whose mask is way 0, so it is the event that the log captures.
  void first_failure() {
    mark("first failure");
    int n = 0;
    for (uint64_t line : targets_) {
      const bool fail = line == first_ || line == poison_fail_ || (line != poison_ok_ && h_.env.chance(0.4));
      // clean lines are armed as well, and must see no write
      if (fail) arm(line, n++ % 2 ? kDecErr : kSlvErr);
    }
    if (!poison(poison_fail_) || !poison(poison_ok_)) return;
    const uint64_t e0 = h_.line_in(h_.model->bank_of(first_), h_.model->set_of(first_), kFirstEvictTag);
    const size_t failed_mark = h_.mem->failed_writes.size();
    if (!h_.exact_line_read(0, 1, kOneWayPart, e0)) return;
    model_fail_.erase(first_);
    failed_lines_.insert(first_);
    if (h_.mem->failed_writes.size() != failed_mark + 1 || h_.mem->failed_writes[failed_mark].line != first_)
      h_.env.fail("first failure: the memory failed %zu writes, expected the one of line %llx",
                  h_.mem->failed_writes.size() - failed_mark, (unsigned long long)first_);
    failed_total_++;
    if (!(h_.model->error_log().irq_status & SBK_IRQ_STATUS_DN_ERR_MASK))
      h_.env.fail("first failure: the model sets no DN_ERR");
    h_.check_error_log("first failed write-back");
    check_irq_pin("first failed write-back");
  }

  // Traffic of two other partitions runs over the evictor lines of the target sets and over
  // lines of other sets, and one read of every evictor line is mixed into it, which installs at
  // least NUM_WAYS new lines in each target set. The target lines are then each evicted once.
  void evict_round(const std::vector<uint64_t>& evictors, const char* what) {
    mark(what);
    const size_t log_mark = h_.mem->log.size();
    const size_t failed_mark = h_.mem->failed_writes.size();
    std::vector<TrafficMix> mixes(kNumPorts);
    for (TrafficMix& m : mixes) {
      m.lines = evictors;
      m.lines.insert(m.lines.end(), others_.begin(), others_.end());
      m.partitions = {kEvictPart, kOtherPart};
      m.within_line = small_;
    }
    TrafficRunner traffic(h_, mixes);
    traffic.start(small_ ? 60 : 90);
    std::vector<std::vector<TxnPtr>> sweep(kNumPorts);
    std::vector<uint64_t> order = evictors;
    std::shuffle(order.begin(), order.end(), h_.env.rng);
    for (size_t i = 0; i < order.size(); i++)
      sweep[i % kNumPorts].push_back(h_.make_read(int(i % kNumPorts), int(env_rand(h_.env, 13)), kEvictPart,
                                                  line_burst(order[i])));
    if (!issue_lists(sweep, &traffic, what)) return;

    // The model evicts every target line that it still holds, in the order in which the memory
    // failed their writes and then the rest. The order only decides which event the log keeps,
    // and the first failure has been captured already in round one.
    std::vector<uint64_t> victims;
    for (size_t i = failed_mark; i < h_.mem->failed_writes.size(); i++) {
      const uint64_t line = h_.mem->failed_writes[i].line;
      if (target_set_.count(line) && std::find(victims.begin(), victims.end(), line) == victims.end())
        victims.push_back(line);
    }
    for (uint64_t line : targets_)
      if (std::find(victims.begin(), victims.end(), line) == victims.end()) victims.push_back(line);
    h_.model->take_down_ops();
    int failures = 0;
    for (uint64_t line : victims) {
      const int way = h_.model->find_way(line);
      if (way < 0) continue;
      const int bank = h_.model->bank_of(line), set = h_.model->set_of(line);
      const bool dirty = h_.model->way(bank, set, way).dirty;
      const uint8_t poisoned = h_.model->way(bank, set, way).poison;
      // a write-back reads its poisoned word out of the array, which is a detection
      for (int w = 0; w < 8 && dirty; w++)
        if ((poisoned >> w) & 1) h_.model->log_event(CacheModel::kErrUncorrData, line, bank, set, way);
      if (dirty && model_fail_.count(line)) {
        failures++;
        failed_lines_.insert(line);
      }
      h_.model->maint_way(CacheModel::kCleanInvalidate, bank, set, way);
      if (dirty) model_fail_.erase(line);
    }
    failed_total_ += failures;
    const std::vector<DownOp> ops = h_.model->take_down_ops();
    compare_targets(log_mark, ops, what);

    // the memory's own record of what it failed
    int failed_targets = 0;
    for (size_t i = failed_mark; i < h_.mem->failed_writes.size(); i++) {
      const MemSlave::FailedWrite& f = h_.mem->failed_writes[i];
      if (!target_set_.count(f.line))
        h_.env.fail("%s: the memory failed a write of line %llx", what, (unsigned long long)f.line);
      failed_targets++;
    }
    if (failed_targets != failures)
      h_.env.fail("%s: the memory failed %d write-backs, the model %d", what, failed_targets, failures);
    for (const auto& kv : model_fail_)
      if (h_.errors.writes_to_fail(kv.first) != 1)
        h_.env.fail("%s: clean line %llx armed to fail was written", what, (unsigned long long)kv.first);
    check_target_counters(what);
    h_.check_error_log(what);
    check_irq_pin(what);
  }

  // IRQ_STATUS bits one at a time, the enable, then ERR_CLEAR
  void clear_interrupts(const char* what) {
    const uint32_t status = h_.model->error_log().irq_status;
    h_.expect_reg(SBK_IRQ_STATUS_OFFSET, status, what);
    if (status & SBK_IRQ_STATUS_DN_ERR_MASK) {
      clear_irq(SBK_IRQ_STATUS_DN_ERR_MASK);
      h_.check_error_log(what);
      check_irq_pin("DN_ERR cleared");
    }
    write_irq_enable(SBK_IRQ_ENABLE_DN_ERR_MASK);
    check_irq_pin("DN_ERR alone enabled");
    clear_irq(kErrorIrqs);
    write_irq_enable(kErrorIrqs);
    check_irq_pin("every error bit cleared");
    h_.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h_.model->clear_errors();
    h_.check_error_log("ERR_CLEAR");
  }

  // One whole-line read of every target line, issued together with traffic on the other sets.
  // A target line is not written meanwhile, so the model's answer does not depend on the order:
  // the memory's content, with SLVERR on the beat of a word that the poison table marks.
  void read_back(const char* what) {
    mark("read back");
    for (uint64_t line : targets_) h_.sb->resync_line(line, h_.model->memory());
    const size_t log_mark = h_.mem->log.size();
    h_.model->take_down_ops();
    std::vector<std::vector<TxnPtr>> lists(kNumPorts);
    std::vector<Expected> expected;
    for (size_t i = 0; i < targets_.size(); i++) {
      const int port = int((i * 3 + 1) % kNumPorts);
      const int id = int(env_rand(h_.env, 13));
      TxnPtr t = h_.make_read(port, id, kTargetPart, line_burst(targets_[i]));
      expected.push_back(Expected{t, h_.model->read(port, id, kTargetPart, line_burst(targets_[i]), false)});
      lists[size_t(port)].push_back(t);
    }
    const std::vector<DownOp> ops = h_.model->take_down_ops();
    std::vector<TrafficMix> mixes(kNumPorts);
    for (TrafficMix& m : mixes) {
      m.lines = others_;
      m.partitions = {kOtherPart};
      m.within_line = true;
    }
    TrafficRunner traffic(h_, mixes);
    traffic.start(small_ ? 30 : 40);
    if (!issue_lists(lists, &traffic, what)) return;
    for (const Expected& e : expected) {
      const AxiTxn& t = *e.txn;
      for (size_t n = 0; n < 4; n++) {
        if (t.rresp[n] != e.want.beat_resp[n]) {
          h_.env.fail("%s: line %llx beat %zu RRESP %d, the model %d", what, (unsigned long long)line_of(t.burst.addr),
                      n, t.rresp[n], e.want.beat_resp[n]);
          break;
        }
        if (e.want.beat_resp[n] == kOkay && t.rdata[n] != e.want.beat_data[n]) {
          h_.env.fail("%s: line %llx beat %zu data differs from the model (%s)", what,
                      (unsigned long long)line_of(t.burst.addr), n,
                      failed_lines_.count(line_of(t.burst.addr)) ? "a write-back of it failed"
                                                                 : "no write-back of it failed");
          break;
        }
      }
      exact_reads_++;
    }
    compare_targets(log_mark, ops, what);
    check_target_counters(what);
    h_.check_error_log(what);
    check_irq_pin(what);
  }

  // Round two: the target lines are in the cache again, clean. Ports write most of them, a new
  // set of write-backs is armed to fail, and fresh evictor lines evict them under traffic. The
  // log keeps the line of the first failed B that the memory sent.
  void second_round() {
    mark("second round writes");
    std::vector<std::vector<TxnPtr>> lists(kNumPorts);
    std::vector<TxnPtr> order;
    for (size_t i = 0; i < targets_.size(); i++) {
      const uint64_t line = targets_[i];
      if (poison_words_.count(line) || h_.env.chance(0.3)) continue;
      const int writer = int((i + 3) % kNumPorts);
      const int writes = 1 + int(env_rand(h_.env, 2));
      for (int n = 0; n < writes; n++) {
        TxnPtr t = write_in(writer, line);
        lists[size_t(writer)].push_back(t);
        order.push_back(t);
      }
    }
    const size_t log_mark = h_.mem->log.size();
    if (!issue_lists(lists, nullptr, "second round writes")) return;
    h_.model->take_down_ops();
    replay(h_, order);
    for (const DownOp& op : h_.model->take_down_ops())
      h_.env.fail("second round writes: the model sends line %llx downstream", (unsigned long long)op.line);
    for (size_t i = log_mark; i < h_.mem->log.size(); i++)
      h_.env.fail("second round writes: line %llx sent downstream while every write hits",
                  (unsigned long long)h_.mem->log[i].line);
    int n = 0;
    model_fail_.clear();
    h_.errors.clear();
    for (const auto& kv : poison_words_) h_.errors.set_ecc_line(kv.first);
    for (uint64_t line : targets_)
      if (h_.env.chance(0.45)) arm(line, n++ % 2 ? kSlvErr : kDecErr);
    h_.check_error_log("second round writes");
    evict_round(evictors2_, "second round");
    if (stopped()) return;
    clear_interrupts("second round");
  }

  Harness& h_;
  bool small_ = false;
  std::vector<std::vector<uint64_t>> groups_;
  std::vector<uint64_t> targets_;
  std::set<uint64_t> target_set_;
  std::vector<uint64_t> evictors_, evictors2_, others_;
  uint64_t first_ = 0, poison_fail_ = 0, poison_ok_ = 0;
  std::set<uint64_t> clean_;
  std::map<uint64_t, int> poison_words_;
  std::map<uint64_t, int> model_fail_;
  std::set<uint64_t> failed_lines_;
  uint32_t enable_ = kErrorIrqs;
  int failed_total_ = 0;
  uint64_t exact_reads_ = 0;
};

// A dirty line in way 0 is evicted through a one-way partition while memory holds its write for
// 400 cycles and then fails it. The next access to the line comes before that B, so it finds the
// full entry, which is forwarded into its miss (interface specification, Order of fills and
// write-backs). The line is then evicted once more and read from memory.
class ForwardAfterFailure {
 public:
  explicit ForwardAfterFailure(Harness& h) : h_(h) {}

  void run() {
    const uint32_t all = (1u << h_.build.num_ways) - 1;
    set_masks(h_, {{kTargetPart, all}, {kOneWayPart, 0x1}});
    h_.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_DN_ERR_MASK);
    MemKnobs& k = h_.mem->knobs;
    k.write_latency_min = 400;
    k.write_latency_max = 400;
    // a read, a partial write and a full-line write meet the failed entry, with SLVERR and DECERR
    for (int c = 0; c < 6 && !h_.hung() && !h_.failed(); c++) one_case(c);
  }

 private:
  void one_case(int c) {
    const int access = c % 3;
    const int resp = c < 3 ? kSlvErr : kDecErr;
    const int bank = c % h_.build.num_banks;
    const int set = h_.build.sets_per_bank < 64 ? c / h_.build.num_banks : 50 + c;
    const uint64_t x = h_.line_in(bank, set, 0x240);
    const uint64_t e0 = h_.line_in(bank, set, 0x241);
    const uint64_t e1 = h_.line_in(bank, set, 0x242);
    static const char* names[3] = {"read", "partial write", "full-line write"};
    char what[96];
    snprintf(what, sizeof what, "line %llx, %s after a failed write-back (%s)", (unsigned long long)x,
             names[access], resp == kSlvErr ? "SLVERR" : "DECERR");

    printf("%s at cycle %" PRIu64 "\n", what, h_.env.cycle);
    set_masks(h_, {{kOneWayPart, 0x1}});
    if (!h_.exact_line_write(0, 1, kTargetPart, x, ~0ull)) return;
    const int way = h_.model->find_way(x);
    if (way != 0) h_.env.fail("%s: the model puts the line in way %d", what, way);
    const LineData written = h_.model->way(bank, h_.model->set_of(x), way).data;
    h_.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
    h_.reg_write(SBK_IRQ_STATUS_OFFSET, 0xFF);
    h_.model->clear_errors();
    h_.model->error_log().irq_status = 0;
    h_.errors.set_write_error(x, resp, 1);
    model_fail_ = resp;
    h_.model->set_downstream([this, x](uint64_t line, bool write) -> int {
      return write && line == x ? model_fail_ : kOkay;
    });

    // the evicting read, then the access as soon as its answer is in
    if (!h_.quiesce()) return;
    h_.model->take_down_ops();
    const size_t mark = h_.mem->log.size();
    const ReadResult evict_want = h_.model->read(2, 1, kOneWayPart, line_burst(e0), false);
    model_fail_ = kOkay;
    TxnPtr evict = h_.make_read(2, 1, kOneWayPart, line_burst(e0));
    const size_t failed_mark = h_.mem->failed_writes.size();
    h_.issue(evict);
    if (!h_.run_until([&] { return evict->done; }, 10000, what)) return;
    TxnPtr t;
    if (access == 0)
      t = h_.make_read(1, 3, kTargetPart, line_burst(x));
    else
      t = line_write(h_, 1, 3, kTargetPart, x, access == 1 ? 0x0000'FFFF'0000'0FF0ull : ~0ull);
    h_.issue(t);
    if (!h_.run_until([&] { return t->done; }, 10000, what)) return;
    if (h_.mem->failed_writes.size() != failed_mark)
      h_.env.fail("%s: the write-back failed before the access was answered, so the test did not time it", what);
    h_.model->forward_next_miss(x, written);
    ReadResult read_want;
    WriteResult write_want;
    if (access == 0)
      read_want = h_.model->read(1, 3, kTargetPart, line_burst(x), false);
    else
      write_want = h_.model->write(1, 3, kTargetPart, line_burst(x), false, t->wdata, t->wstrb);
    if (!h_.quiesce(64, 20000)) return;
    if (h_.mem->failed_writes.size() != failed_mark + 1 || h_.mem->failed_writes.back().line != x)
      h_.env.fail("%s: the memory failed %zu writes, expected the write-back of the line", what,
                  h_.mem->failed_writes.size() - failed_mark);
    for (size_t n = 0; n < 4; n++) {
      if (evict->rresp[n] != evict_want.beat_resp[n] || evict->rdata[n] != evict_want.beat_data[n])
        h_.env.fail("%s: the evicting read's beat %zu differs from the model", what, n);
      if (access == 0 && (t->rresp[n] != read_want.beat_resp[n] || t->rdata[n] != read_want.beat_data[n]))
        h_.env.fail("%s: beat %zu (RRESP %d) differs from the model, which forwards the written line", what, n,
                    t->rresp[n]);
    }
    if (access != 0 && t->bresp != write_want.bresp)
      h_.env.fail("%s: BRESP %d, the model %d", what, t->bresp, write_want.bresp);
    h_.compare_ops(mark, h_.model->take_down_ops(), what);
    h_.check_error_log(what);
    h_.run(2);
    if (!h_.dut()->irq_err) h_.env.fail("%s: irq_err low with DN_ERR enabled", what);

    // the line leaves again through a one-way mask on its new way, and is read back from memory
    const int again = h_.model->find_way(x);
    if (again < 0) {
      h_.env.fail("%s: the model does not hold the line after the access", what);
      return;
    }
    set_masks(h_, {{kOneWayPart, 1u << again}});
    if (!h_.exact_line_read(2, 1, kOneWayPart, e1)) return;
    if (h_.model->find_way(x) >= 0) h_.env.fail("%s: the model keeps the line after the second eviction", what);
    h_.sb->resync_line(x, h_.model->memory());
    h_.exact_line_read(3, 2, kTargetPart, x);
    h_.check_error_log(what);
  }

  Harness& h_;
  int model_fail_ = kOkay;
};

}  // namespace

static void test_wb_error_forward(Harness& h) {
  ForwardAfterFailure t(h);
  t.run();
  h.model->set_downstream(
      [&h](uint64_t line, bool write) { return write ? h.errors.write_resp(line) : h.errors.read_resp(line); });
}
SBK_TEST("top_wb_error_forward", test_wb_error_forward);

static void test_wb_error_traffic(Harness& h) {
  if (!h.arrays_found()) {
    h.env.fail("write-back errors: arrays not found: %s", h.array_error().c_str());
    return;
  }
  WriteBackErrors t(h);
  t.run();
}
SBK_TEST("top_wb_error_traffic", test_wb_error_traffic);

}  // namespace sbk
