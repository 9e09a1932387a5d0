#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <set>
#include <string>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

void model_write(Harness& h, const TxnPtr& t) {
  h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
}

// a write in model order with its BRESP given by the test
bool write_expect(Harness& h, int port, int id, int part, uint64_t line, uint64_t strobe, int bresp, const char* what) {
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  TxnPtr t = line_write(h, port, id, part, line, strobe);
  model_write(h, t);
  h.issue(t);
  if (!h.run_until([&] { return t->done; }, 100000, what)) return false;
  bool ok = true;
  if (t->bresp != bresp) {
    h.env.fail("%s: BRESP %d, expected %d", what, t->bresp, bresp);
    ok = false;
  }
  return settle_and_compare(h, mark, what) && ok;
}

void clear_errors(Harness& h) {
  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  h.model->clear_errors();
}

// Partial writes into a word that the poison table marks, while the line's fill is out. The
// write must answer SLVERR on B and the word must stay poisoned until all its bytes are written.
// The model is told of the table's mark and keeps the misses pending while the fill is out, so it
// predicts the responses and the error log: nothing for a write merged into the miss, and an
// uncorrectable data error in the installed line for a write that waited behind a read.
void poison_merge(Harness& h) {
  const int part = 2, word = 4;
  set_masks(h, {{part, 0x0001}});
  const int bank = h.build.num_banks - 1;
  const uint64_t into_word = byte_strobe(8 * word + 1, 8 * word + 3);
  const uint64_t other_word = byte_strobe(0, 5);
  for (int variant = 0; variant < 3 && !h.hung(); variant++) {
    const int set = 90 + 2 * variant;
    const uint64_t x = h.line_in(bank, set, 0x50), evictor = h.line_in(bank, set, 0x51);
    if (!poison_through_table(h, part, x, evictor, word, 1, 60)) return;
    h.model->mark_memory_poison(x, uint8_t(1u << word));
    clear_errors(h);
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 400;
    if (!h.quiesce()) return;
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    const char* what = variant == 0   ? "partial write miss into the poisoned word"
                       : variant == 1 ? "partial write merged behind a write miss"
                                      : "partial write behind a read miss";
    // variant 0: the partial write allocates the miss itself
    // variant 1: a write miss to another word allocates, the partial write merges
    // variant 2: a read miss allocates, and the write waits for the install
    TxnPtr first;
    TxnPtr merged = line_write(h, 2, 3, part, x, into_word);
    if (variant == 1) first = line_write(h, 2, 3, part, x, other_word);
    if (variant == 2) first = h.make_read(1, 4, part, line_burst(x));
    if (first) {
      h.issue(first);
      if (!h.run_until([&] { return fills_of(h, mark, x) > 0; }, 5000, "fill of the poisoned line")) return;
      h.run(20);
    }
    h.issue(merged);
    if (!h.run_until([&] { return merged->done && (!first || first->done); }, 20000, what)) return;
    if (fills_of(h, mark, x) != 1) h.env.fail("%s: %d fills of the line, expected one", what, fills_of(h, mark, x));

    h.model->hold_installs();
    WriteResult first_want;
    ReadResult read_want;
    if (variant == 1) first_want = h.model->write(2, 3, part, first->burst, false, first->wdata, first->wstrb);
    if (variant == 2) read_want = h.model->read(1, 4, part, line_burst(x), false);
    const WriteResult merged_want = h.model->write(2, 3, part, merged->burst, false, merged->wdata, merged->wstrb);
    h.model->release_installs();
    if (merged_want.bresp != kSlvErr) h.env.fail("%s: the model answers BRESP %d", what, merged_want.bresp);
    if (merged->bresp != merged_want.bresp)
      h.env.fail("%s: BRESP %d, the model has %d", what, merged->bresp, merged_want.bresp);
    if (variant == 1 && first->bresp != first_want.bresp)
      h.env.fail("%s: BRESP %d for the write to a good word, the model has %d", what, first->bresp, first_want.bresp);
    if (variant == 2) {
      for (int n = 0; n < 4; n++) {
        if (first->rresp[size_t(n)] != read_want.beat_resp[size_t(n)])
          h.env.fail("%s: read answered from the fill, beat %d RRESP %d, the model has %d", what, n,
                     first->rresp[size_t(n)], read_want.beat_resp[size_t(n)]);
        else if (read_want.beat_resp[size_t(n)] == kOkay && first->rdata[size_t(n)] != read_want.beat_data[size_t(n)])
          h.env.fail("%s: read answered from the fill, beat %d data differs from the model", what, n);
      }
    }
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
    if (!settle_and_compare(h, mark, what)) return;
    h.check_error_log(what);
    clear_errors(h);

    // the word stays poisoned in the cache, and the rest of the line holds the merged bytes
    h.exact_line_read(0, 5, part, x);
    h.check_error_log("read of the word after the merge");
    write_expect(h, 3, 6, part, x, byte_strobe(8 * word + 6, 8 * word + 6), kSlvErr, "byte write after the merge");
    h.exact_line_read(0, 5, part, x);
    h.check_error_log("read after a second byte write");
    write_expect(h, 3, 6, part, x, word_strobe(word), kOkay, "whole-word write after the merge");
    h.exact_line_read(0, 5, part, x);
    h.check_error_log("poisoned merge healed");
    clear_errors(h);
  }
}

// Maintenance against a fixed layout. Target lines live in ways 0 to 3 of their sets, owned by
// partitions 0 and 2 (mask 0x000F). Writer lines of partition 1 live in the other ways of the
// same sets. The probe partition has an empty mask, so its reads of targets install nothing and
// no target is ever evicted by traffic. The model follows the targets exactly, and the
// scoreboard follows the writer lines.
struct MaintCmd {
  int op = 0;
  int scope = 0;
  int partition = 0;
  int bank = 0;
  int set = 0;
  int way = 0;
  uint64_t start = 0;
  uint64_t end = 0;
};

class MaintBench {
 public:
  explicit MaintBench(Harness& h) : h_(h) {
    const int ways = h.build.num_ways;
    probe_ = h.build.num_partitions - 1;
    all_ = (1u << ways) - 1;
    set_masks(h, {{0, kTargetWays}, {2, kTargetWays}, {1, all_ & ~kTargetWays}, {probe_, 0}});
    for (int bank = 0; bank < h.build.num_banks; bank++)
      for (int k = 0; k < kSetsPerBank; k++) {
        const int set = 3 + 29 * k;
        sets_.push_back({bank, set});
        for (int t = 0; t < 4; t++) targets_.push_back(h.line_in(bank, set, kTargetTag + uint64_t(t)));
        for (int t = 0; t < 3; t++) writers_.push_back(h.line_in(bank, set, kWriterTag + uint64_t(t)));
      }
  }

  // each target absent, clean or dirty in model order, and owned by partition 0 or 2
  void refresh_targets() {
    for (uint64_t line : targets_) {
      if (h_.hung()) return;
      const int part = h_.env.chance(0.5) ? 0 : 2;
      const uint64_t pick = h_.env.rng() % 8;
      if (pick == 0) continue;
      if (pick < 3)
        h_.exact_line_read(int(line % 4), 1, part, line);
      else if (pick < 6)
        h_.exact_line_write(int(line % 4), 2, part, line, h_.env.rng() | 1);
      else
        h_.exact_line_write(int(line % 4), 2, part, line, ~0ull);
    }
  }

  MaintCmd random_command(int op, int scope) {
    MaintCmd c;
    c.op = op;
    c.scope = scope;
    if (scope == kRange) {
      const uint64_t lo = h_.env.rng() % 4, hi = lo + h_.env.rng() % (4 - lo);
      c.start = byte_addr(h_.line_in(0, 0, kTargetTag + lo)) + h_.env.rng() % 64;
      c.end = line_end(h_.line_in(h_.build.num_banks - 1, 255, kTargetTag + hi)) - h_.env.rng() % 64;
    } else if (scope == kPartition) {
      c.partition = h_.env.chance(0.5) ? 0 : 2;
    } else {
      const auto& bs = sets_[h_.env.rng() % sets_.size()];
      c.bank = bs.first;
      c.set = bs.second % h_.build.sets_per_bank;
      // ways of writer lines only for operations that keep the data
      const bool writer_way = op != kInvalidate && h_.env.chance(0.3);
      c.way = writer_way ? 4 + int(h_.env.rng() % uint64_t(h_.build.num_ways - 4)) : int(h_.env.rng() % 4);
    }
    return c;
  }

  // the targets the command drops or removes, from the model before the command
  std::vector<uint64_t> acted_on(const MaintCmd& c) const {
    std::vector<uint64_t> out;
    for (uint64_t line : targets_) {
      const int way = h_.model->find_way(line);
      if (way < 0) continue;
      const int bank = h_.model->bank_of(line), set = h_.model->set_of(line);
      const CacheModel::Way& v = h_.model->way(bank, set, way);
      bool hit = false;
      if (c.scope == kRange)
        hit = c.end >= c.start && line >= (c.start >> 6) && line <= (c.end >> 6);
      else if (c.scope == kPartition)
        hit = v.owner == c.partition;
      else
        hit = bank == c.bank && set == c.set && way == c.way;
      if (hit) out.push_back(line);
    }
    return out;
  }

  // Runs the commands one after another, with port traffic when traffic is set, and checks the
  // model's write-backs of targets against memory when each DONE is read.
  void run(const std::vector<MaintCmd>& cmds, bool traffic) {
    if (!h_.quiesce()) return;
    h_.model->take_down_ops();
    const size_t mark = h_.mem->log.size();
    std::vector<DownOp> expected;
    size_t next = 0;
    bool in_flight = false, reading = false;
    uint64_t poll_at = 0;
    std::vector<TxnPtr> dropped;
    uint64_t serial = (1ull << 62) + 4096 * uint64_t(rounds_++);

    auto start_next = [&] {
      const MaintCmd& c = cmds[next];
      // an invalidate drops dirty data, so each target it removes reads as memory from some
      // point of the command on; the scoreboard takes that as a write of the memory content
      dropped.clear();
      if (c.op == kInvalidate) {
        for (uint64_t line : acted_on(c)) {
          TxnPtr t = std::make_shared<AxiTxn>();
          t->serial = ++serial;
          t->write = true;
          t->port = 7;
          t->burst = line_burst(line);
          t->t_addr = h_.env.cycle;
          const LineData mem = h_.model->memory().line(line);
          t->wdata.assign(4, {});
          t->wstrb.assign(4, 0xFFFF);
          for (int n = 0; n < 4; n++)
            for (int b = 0; b < 16; b++) t->wdata[size_t(n)][size_t(b)] = mem[size_t(16 * n + b)];
          h_.sb->write_started(*t);
          dropped.push_back(t);
        }
      }
      h_.reg_write_async(SBK_MAINT_START_LO_OFFSET, uint32_t(c.start));
      h_.reg_write_async(SBK_MAINT_START_HI_OFFSET, uint32_t(c.start >> 32) & 0xFFu);
      h_.reg_write_async(SBK_MAINT_END_LO_OFFSET, uint32_t(c.end));
      h_.reg_write_async(SBK_MAINT_END_HI_OFFSET, uint32_t(c.end >> 32) & 0xFFu);
      h_.reg_write_async(SBK_MAINT_CMD_OFFSET, (uint32_t(c.op) << SBK_MAINT_CMD_OP_SHIFT) |
                                                   (uint32_t(c.scope) << SBK_MAINT_CMD_SCOPE_SHIFT) |
                                                   Harness::maint_target(c.partition, c.bank, c.set, c.way));
      in_flight = true;
      poll_at = h_.env.cycle + 8;
    };

    auto finished = [&](uint64_t at) {
      const MaintCmd& c = cmds[next];
      for (const TxnPtr& t : dropped) {
        t->t_done = at;
        h_.sb->write_finished(*t, true, true);
      }
      const CacheModel::MaintOp op = CacheModel::MaintOp(c.op);
      if (c.scope == kRange)
        h_.model->maint_range(op, c.start, c.end);
      else if (c.scope == kSetWay)
        h_.model->maint_set_way(op, c.bank, c.set, c.way);
      else
        h_.model->maint_partition(op, c.partition);
      for (const DownOp& d : h_.model->take_down_ops()) {
        expected.push_back(d);
        if (d.kind != DownOp::kWriteBack) continue;
        const LineData got = h_.mem->image.line(d.line);
        for (int b = 0; b < 64; b++)
          if (got[size_t(b)] != d.data[size_t(b)]) {
            h_.env.fail("command %zu (op %d scope %d): target %llx not in memory when DONE was read", next, c.op,
                        c.scope, (unsigned long long)d.line);
            break;
          }
      }
      in_flight = false;
      next++;
    };

    auto step = [&] {
      if (next >= cmds.size() || reading) return;
      if (!in_flight) {
        if (h_.apb->idle()) start_next();
        return;
      }
      if (h_.env.cycle < poll_at) return;
      reading = true;
      h_.reg_read_async(SBK_MAINT_STATUS_OFFSET, [&](uint32_t v, bool, uint64_t at) {
        reading = false;
        poll_at = h_.env.cycle + 8;
        if ((v & SBK_MAINT_STATUS_DONE_MASK) && !(v & SBK_MAINT_STATUS_BUSY_MASK)) finished(at);
      });
    };

    if (traffic) {
      std::vector<TrafficMix> mixes(kNumPorts);
      for (int p = 0; p < kNumPorts; p++) {
        TrafficMix& m = mixes[size_t(p)];
        const bool reader = p < 3;
        m.lines = reader ? targets_ : writers_;
        m.partitions = {reader ? probe_ : 1};
        m.write_share = reader ? 0.0 : 0.6;
      }
      TrafficRunner runner(h_, mixes);
      runner.start(traffic_per_port);
      runner.every_cycle = [&] {
        if (runner.issued > 40) step();
      };
      runner.run(4000000);
      h_.run_until([&] {
        step();
        return next >= cmds.size();
      }, 400000, "maintenance commands after the traffic");
    } else {
      h_.run_until([&] {
        step();
        return next >= cmds.size();
      }, 400000, "maintenance commands");
    }
    if (!h_.quiesce()) return;

    // write-backs of targets, in full when idle; under traffic the writer lines' own evictions
    // and cleans are left to the scoreboard
    std::vector<DownOp> want;
    for (const DownOp& d : expected)
      if (d.kind != DownOp::kFill) want.push_back(d);
    if (traffic)
      compare_target_writes(mark, want);
    else
      h_.compare_ops(mark, want, "maintenance commands");
    const std::string inv = h_.model->check_invariants();
    if (!inv.empty()) h_.env.fail("model invariant: %s", inv.c_str());
  }

  // every target read in model order: a dropped line misses and returns memory, a kept one hits
  void read_targets() {
    for (uint64_t line : targets_) {
      if (h_.hung()) return;
      h_.exact_line_read(int(line % 5), 3, h_.env.chance(0.5) ? 0 : 2, line);
    }
  }

  void read_writers() {
    std::vector<TxnPtr> reads;
    for (size_t i = 0; i < writers_.size(); i++)
      reads.push_back(h_.make_read(int(i % 5), 4, 1, line_burst(writers_[i])));
    run_concurrent(h_, reads);
  }

  // the writes of target lines since mark against the model's, line by line in order
  void compare_target_writes(size_t mark, const std::vector<DownOp>& want) {
    const std::set<uint64_t> mine(targets_.begin(), targets_.end());
    std::map<uint64_t, std::vector<std::pair<uint64_t, LineData>>> seen, expected;
    for (size_t i = mark; i < h_.mem->log.size(); i++) {
      const DownEvent& e = h_.mem->log[i];
      if (e.kind == DownEvent::kWrite && mine.count(e.line)) seen[e.line].push_back({e.strobe, e.data});
    }
    for (const DownOp& d : want) expected[d.line].push_back({d.strobe, d.data});
    for (uint64_t line : targets_) {
      const auto& a = expected[line];
      const auto& b = seen[line];
      bool same = a.size() == b.size();
      for (size_t i = 0; same && i < a.size(); i++) {
        same = a[i].first == b[i].first;
        for (int k = 0; same && k < 64; k++)
          if ((a[i].first >> k) & 1) same = a[i].second[size_t(k)] == b[i].second[size_t(k)];
      }
      if (!same)
        h_.env.fail("target %llx: %zu write-backs seen under traffic, the model has %zu (or their data differs)",
                    (unsigned long long)line, b.size(), a.size());
    }
  }

  int traffic_per_port = 200;

 private:
  static constexpr uint32_t kTargetWays = 0x000F;
  static constexpr uint64_t kTargetTag = 0x30;
  static constexpr uint64_t kWriterTag = 0x40;
  static constexpr int kSetsPerBank = 3;
  Harness& h_;
  int probe_ = 15;
  uint32_t all_ = 0xFFFF;
  int rounds_ = 0;
  std::vector<std::pair<int, int>> sets_;
  std::vector<uint64_t> targets_, writers_;
};

// CLEAN, INVALIDATE and CLEAN_INVALIDATE by set and way while the ports read the targets and
// write the other lines of the same sets
void maint_set_way_traffic(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = 20;
  h.mem->knobs.write_latency_max = 120;
  h.mem->knobs.read_latency_max = 60;
  for (auto& p : h.ports) {
    p->knobs.r_ready = 0.8;
    p->knobs.b_ready = 0.8;
  }
  MaintBench bench(h);
  for (int round = 0; round < 4 && !h.hung(); round++) {
    printf("round %d at cycle %" PRIu64 "\n", round, h.env.cycle);
    bench.refresh_targets();
    std::vector<MaintCmd> cmds;
    for (int n = 0; n < 9; n++) {
      const int op = n % 3 == 0 ? kClean : n % 3 == 1 ? kInvalidate : kCleanInvalidate;
      cmds.push_back(bench.random_command(op, kSetWay));
    }
    bench.run(cmds, true);
    bench.read_targets();
  }
  bench.read_writers();
  h.check_error_log("maintenance by set and way under traffic");
}

// INVALIDATE of dirty lines drops their data, by range, by set and way and by partition, first
// with the ports idle and then under traffic
void maint_invalidate_dirty(Harness& h) {
  h.mem->knobs.overtake = true;
  h.mem->knobs.write_latency_min = 20;
  h.mem->knobs.write_latency_max = 120;
  MaintBench bench(h);
  for (int round = 0; round < 6 && !h.hung(); round++) {
    const bool traffic = round >= 3;
    const int scope = round % 3 == 0 ? kRange : round % 3 == 1 ? kSetWay : kPartition;
    printf("round %d at cycle %" PRIu64 ", scope %d%s\n", round, h.env.cycle, scope, traffic ? " under traffic" : "");
    bench.refresh_targets();
    std::vector<MaintCmd> cmds;
    const int count = scope == kSetWay ? 8 : 2;
    for (int n = 0; n < count; n++) cmds.push_back(bench.random_command(kInvalidate, scope));
    bench.run(cmds, traffic);
    bench.read_targets();
  }
  bench.read_writers();
  h.check_error_log("invalidate of dirty lines");
}

// the downstream events of a log window against the model's operations, as multisets per line
bool compare_window(Harness& h, size_t from, size_t to, const std::vector<DownOp>& want, const char* what) {
  std::map<uint64_t, int> fills;
  std::map<uint64_t, std::vector<std::pair<uint64_t, LineData>>> writes;
  for (const DownOp& d : want) {
    if (d.kind == DownOp::kFill)
      fills[d.line]++;
    else
      writes[d.line].push_back({d.strobe, d.data});
  }
  bool ok = true;
  for (size_t i = from; i < to; i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind == DownEvent::kRead) {
      ok = ok && fills[e.line]-- > 0;
      continue;
    }
    auto& list = writes[e.line];
    bool found = false;
    for (size_t k = 0; k < list.size() && !found; k++) {
      if (list[k].first != e.strobe) continue;
      bool same = true;
      for (int b = 0; same && b < 64; b++)
        if ((e.strobe >> b) & 1) same = list[k].second[size_t(b)] == e.data[size_t(b)];
      if (same) {
        list.erase(list.begin() + long(k));
        found = true;
      }
    }
    ok = ok && found;
  }
  for (const auto& f : fills) ok = ok && f.second == 0;
  for (const auto& w : writes) ok = ok && w.second.empty();
  if (!ok) h.env.fail("%s: downstream traffic differs from the model", what);
  return ok;
}

// SUSPEND of a preload at a random point of its walk. The range holds one line per set: misses,
// hits in the partition's ways, hits in another partition's ways (relocations) and lines locked
// by a third partition (failures). Which lines got locked is seen through pressure: four reads of
// new lines per set through a mask over the range's ways evict every unlocked line there, and a
// probe read of each range line then shows which stayed. The reference model must give that
// outcome for one prefix of each bank's share of the walk, and LOCK_FAIL_CNT, the fills and the
// later RELEASE must follow the same prefixes.
void lock_suspend_walk(Harness& h) {
  const int q = 3, other = 4, holder = 5, pressure = 6, probe = h.build.num_partitions - 1;
  // one way each below 8 ways
  if (h.build.num_ways >= 8)
    set_masks(h, {{q, 0x0003}, {other, 0x000C}, {holder, 0x0030}, {pressure, 0x000F}, {probe, 0}});
  else
    set_masks(h, {{q, 0x0001}, {other, 0x0002}, {holder, 0x0004}, {pressure, 0x0003}, {probe, 0}});
  const int banks = h.build.num_banks;
  const int sets_per_round = std::min(16, h.build.sets_per_bank);
  for (int round = 0; round < 3 && !h.hung(); round++) {
    // one line per set over sets_per_round sets of every bank
    const uint64_t first = h.line_in(0, 40 * round, 0x700 + uint64_t(round));
    const int count = banks * sets_per_round;
    std::vector<uint64_t> lines;
    for (int i = 0; i < count; i++) lines.push_back(first + uint64_t(i));
    int misses = 0;
    for (uint64_t line : lines) {
      const uint64_t pick = h.env.rng() % 20;
      if (pick < 11) {
        misses++;
      } else if (pick < 14) {
        h.exact_line_read(0, 1, q, line);
      } else if (pick < 16) {
        h.exact_line_read(1, 1, other, line);
      } else if (pick < 18) {
        h.exact_line_write(1, 2, other, line, h.env.rng() | 1);
      } else {
        exact_preload(h, holder, byte_addr(line), line_end(line));
      }
    }
    if (!h.quiesce()) return;
    h.mem->knobs.read_latency_min = 40 + int(h.env.rng() % 60);
    h.mem->knobs.read_latency_max = h.mem->knobs.read_latency_min + 80;
    // a small miss quota makes the walk wait for its fills, so that the suspend falls inside it
    const uint32_t quota = 1 + uint32_t(round % 2);
    h.reg_write(SBK_PART_CFG_OFFSET(q), quota);
    h.model->write_part_cfg(q, quota);
    h.model->take_down_ops();
    const size_t mark = h.mem->log.size();
    auto fills_now = [&] {
      int n = 0;
      for (size_t i = mark; i < h.mem->log.size(); i++) n += h.mem->log[i].kind == DownEvent::kRead;
      return n;
    };

    // the suspend comes once k fills are out, then after a further random delay; k past the
    // misses means after the walk has finished
    h.start_lock(kPreload, q, byte_addr(first), line_end(lines.back()));
    const uint64_t preload_at = h.env.cycle;
    const int k = int(h.env.rng() % uint64_t(misses + 2));
    const uint64_t delay = h.env.rng() % 24;
    if (k > misses) {
      h.wait_done(SBK_LOCK_STATUS_OFFSET, 200000, "preload before the suspend");
    } else {
      if (!h.run_until([&] { return fills_now() >= k; }, 100000, "fills before the suspend")) return;
      h.run(delay);
    }
    h.reg_write(SBK_LOCK_CMD_OFFSET, (uint32_t(kSuspend) << SBK_LOCK_CMD_CMD_SHIFT) |
                                         (uint32_t(q) << SBK_LOCK_CMD_PARTITION_SHIFT));
    const uint64_t suspend_at = h.env.cycle;
    if (!h.wait_done(SBK_LOCK_STATUS_OFFSET, 200000, "suspended preload")) return;
    const uint64_t done_at = h.env.cycle;
    if (!h.quiesce()) return;
    const size_t after_walk = h.mem->log.size();
    const uint32_t fail_count = h.reg_read(SBK_LOCK_FAIL_CNT_OFFSET);
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;

    // fills of lines looked up after the suspend arrived: in each bank the line in progress and
    // up to 4 queued, with 16 cycles allowed from lookup to AR, which holds while the quota keeps
    // few fills out at once
    std::vector<int> late(size_t(banks), 0);
    int after_done = 0;
    for (size_t i = mark; i < after_walk; i++) {
      const DownEvent& e = h.mem->log[i];
      if (e.kind != DownEvent::kRead) continue;
      late[size_t(h.model->bank_of(e.line))] += e.cycle > suspend_at + 16;
      after_done += e.cycle > done_at;
    }
    for (size_t i = mark; i < after_walk && h.env.verbose; i++) {
      const DownEvent& e = h.mem->log[i];
      if (e.kind == DownEvent::kRead)
        h.env.note("fill of range line %lld at %lld cycles from the suspend", (long long)(e.line - first),
                   (long long)e.cycle - (long long)suspend_at);
    }
    h.env.note("preload written %lld cycles before the suspend, DONE read %lld after it",
               (long long)suspend_at - (long long)preload_at, (long long)done_at - (long long)suspend_at);
    for (int bank = 0; bank < banks; bank++)
      if (late[size_t(bank)] > 5)
        h.env.fail("round %d: bank %d sent %d preload fills more than 16 cycles after the suspend, at most 5 may be",
                   round, bank, late[size_t(bank)]);
    if (after_done) h.env.fail("round %d: %d preload fills sent after DONE was read", round, after_done);

    // pressure, all on one port so that each set sees its reads in a known order
    std::vector<TxnPtr> pressure_reads;
    for (uint64_t line : lines)
      for (int t = 0; t < 4; t++) {
        const uint64_t fresh = h.line_in(h.model->bank_of(line), h.model->set_of(line), 0x780 + uint64_t(4 * round + t));
        pressure_reads.push_back(h.make_read(0, 2, pressure, line_burst(fresh)));
      }
    if (!run_concurrent(h, pressure_reads, 2000000) || !h.quiesce()) return;
    const size_t after_pressure = h.mem->log.size();
    const std::vector<bool> held = probe_lines(h, probe, lines);
    if (h.hung()) return;

    // Every bank walks its own share of the range (architecture manual, Engines), so the model
    // needs one prefix of each bank's lines. Lines locked by the third partition stay whatever
    // the walk did, so several prefixes of a bank can fit; LOCK_FAIL_CNT picks among them.
    struct Fit {
      int lines;
      uint32_t fails;
    };
    std::vector<std::vector<Fit>> fits(static_cast<size_t>(banks));
    std::string closest_pattern(size_t(count), '?');
    for (int bank = 0; bank < banks; bank++) {
      std::vector<int> share;
      for (int i = bank; i < count; i += banks) share.push_back(i);
      CacheModel walk = *h.model;
      uint32_t fails = 0;
      int closest = count + 1;
      for (size_t n = 0; n <= share.size(); n++) {
        CacheModel trial = walk;
        for (const TxnPtr& t : pressure_reads) trial.read(t->port, t->id, t->user, t->burst, false);
        int differ = 0;
        std::string pattern = closest_pattern;
        for (int i : share) {
          const bool present = trial.find_way(lines[size_t(i)]) >= 0;
          pattern[size_t(i)] = present ? '1' : '0';
          differ += present != held[size_t(i)];
        }
        if (differ < closest) {
          closest = differ;
          for (int i : share) closest_pattern[size_t(i)] = pattern[size_t(i)];
        }
        if (differ == 0) fits[size_t(bank)].push_back(Fit{int(n), fails});
        if (n < share.size()) {
          const CacheModel::PreloadOutcome o = walk.preload_line(q, lines[size_t(share[n])]);
          fails += o == CacheModel::kLockedElsewhere || o == CacheModel::kNoWay || o == CacheModel::kPreloadFillError;
        }
      }
    }
    // one fit per bank, preferring a choice whose failures add up to LOCK_FAIL_CNT
    std::vector<int> choice(size_t(banks), 0);
    bool fitted = true;
    for (const auto& f : fits) fitted = fitted && !f.empty();
    if (fitted) {
      std::function<bool(int, uint32_t)> pick = [&](int bank, uint32_t sum) {
        if (bank == banks) return sum == fail_count;
        for (size_t c = 0; c < fits[size_t(bank)].size(); c++) {
          choice[size_t(bank)] = int(c);
          if (pick(bank + 1, sum + fits[size_t(bank)][c].fails)) return true;
        }
        choice[size_t(bank)] = 0;
        return false;
      };
      pick(0, 0);
    }
    std::vector<bool> performed(size_t(count), false);
    uint32_t prefix_fails = 0;
    std::string prefixes;
    for (int bank = 0; bank < banks && fitted; bank++) {
      const Fit& f = fits[size_t(bank)][size_t(choice[size_t(bank)])];
      prefix_fails += f.fails;
      for (int n = 0; n < f.lines; n++) performed[size_t(bank + n * banks)] = true;
      prefixes += (bank ? " " : "") + std::to_string(f.lines);
    }
    std::string seen;
    for (bool b : held) seen += b ? '1' : '0';
    printf("round %d: suspend after %d of %d fills and %" PRIu64 " cycles, lines held after pressure %s, lines walked "
           "per bank %s\n",
           round, k, misses, delay, seen.c_str(), fitted ? prefixes.c_str() : "(none fits)");
    if (!fitted) {
      std::string kinds;
      for (uint64_t line : lines) {
        const int way = h.model->find_way(line);
        const CacheModel::Way* v = way < 0 ? nullptr : &h.model->way(h.model->bank_of(line), h.model->set_of(line), way);
        kinds += !v ? 'm' : v->locked ? 'L' : v->owner == q ? 'h' : v->dirty ? 'D' : 'o';
      }
      h.env.fail("round %d: no prefix of each bank's walk leaves the lines seen after pressure (%s); the closest the "
                 "model gives is %s, and the lines were %s before the walk (m miss, h hit, o and D clean and dirty "
                 "in another partition's way, L locked by another partition)",
                 round, seen.c_str(), closest_pattern.c_str(), kinds.c_str());
      return;
    }
    if (fail_count != prefix_fails)
      h.env.fail("round %d: LOCK_FAIL_CNT %u, the model counts %u for the walk seen", round, fail_count, prefix_fails);

    // the real model takes the walked lines, the pressure and the probes, and the traffic of each
    // phase is compared with it
    h.model->preload(q, byte_addr(first), byte_addr(first) - 1);
    for (int i = 0; i < count; i++)
      if (performed[size_t(i)]) h.model->preload_line(q, lines[size_t(i)]);
    compare_window(h, mark, after_walk, h.model->take_down_ops(), "suspended preload");
    for (const TxnPtr& t : pressure_reads) h.model->read(t->port, t->id, t->user, t->burst, false);
    compare_window(h, after_walk, after_pressure, h.model->take_down_ops(), "pressure after the suspend");
    for (size_t i = 0; i < lines.size(); i++) model_read(h, int(i % 5), 15, probe, lines[i]);
    h.model->take_down_ops();
    const std::string inv = h.model->check_invariants();
    if (!inv.empty()) h.env.fail("model invariant: %s", inv.c_str());

    // after a release the locked lines give way to pressure, in model order
    exact_release(h, q);
    int checked = 0;
    for (int i = 0; i < count && checked < 6 && !h.hung(); i++) {
      const uint64_t line = lines[size_t(i)];
      if (!performed[size_t(i)]) continue;
      const int way = h.model->find_way(line);
      if (way < 0 || h.model->way(h.model->bank_of(line), h.model->set_of(line), way).owner != q) continue;
      for (int t = 0; t < 4; t++)
        h.exact_line_read(1, 3, pressure, h.line_in(h.model->bank_of(line), h.model->set_of(line), 0x7C0 + uint64_t(t)));
      Outcome o = Outcome::kHit;
      h.exact_line_read(2, 4, q, line, &o);
      if (o != Outcome::kMiss) h.env.fail("round %d: released line %llx reads as %s after pressure", round,
                                          (unsigned long long)line, outcome_name(o));
      checked++;
    }
    exact_release(h, holder);
    h.reg_write(SBK_PART_CFG_OFFSET(q), SBK_PART_CFG_RESET);
    h.model->write_part_cfg(q, SBK_PART_CFG_RESET);
    h.check_counters("suspended preload");
    h.check_error_log("suspended preload");
  }
}

// every fill since mark names the bank of its line in ARID[5:4]
bool check_fill_banks(Harness& h, size_t mark, const char* what) {
  int wrong = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++) {
    const DownEvent& e = h.mem->log[i];
    if (e.kind != DownEvent::kRead) continue;
    const int bank = h.model->bank_of(e.line);
    if ((e.id >> 4) != bank && wrong++ < 4)
      h.env.fail("%s: fill of line %llx has ARID 0x%x, its bank is %d", what, (unsigned long long)e.line, e.id, bank);
  }
  return wrong == 0;
}

// bank interleaving in model order: runs of consecutive lines, one set index in every bank
// filled past its ways, and bursts whose line requests alternate between banks
void banks_interleave(Harness& h) {
  const int banks = h.build.num_banks, ways = h.build.num_ways;
  const int sets = h.model->config().sets_per_bank;
  Outcome o = Outcome::kHit;

  // consecutive lines rotate over the banks; each is written in part, then read back
  const uint64_t run_first = h.line_in(0, 0, 0x40);
  const int run = std::min(2 * banks * sets, 64);
  for (int i = 0; i < run && !h.hung(); i++) h.exact_line_write(i % kNumPorts, 1, 0, run_first + uint64_t(i), h.env.rng() | 1);
  for (int i = run - 1; i >= 0 && !h.hung(); i--) {
    h.exact_line_read((i + 2) % kNumPorts, 2, 0, run_first + uint64_t(i), &o);
    if (o != Outcome::kHit && run <= banks * sets * ways)
      h.env.fail("line %d of the run reads as %s", i, outcome_name(o));
  }

  // the same set index in every bank, filled past its ways in alternation: each bank evicts
  // only its own lines
  const int set = sets - 1;
  for (int t = 0; t < ways + 2 && !h.hung(); t++)
    for (int bank = 0; bank < banks; bank++) {
      const uint64_t line = h.line_in(bank, set, 0x100 + uint64_t(t));
      if (t % 3 == 0)
        h.exact_line_write(bank % kNumPorts, 3, 1, line, ~0ull, &o);
      else
        h.exact_line_read(bank % kNumPorts, 3, 1, line, &o);
      if (o != Outcome::kMiss) h.env.fail("bank %d set %d tag %d reads as %s", bank, set, t, outcome_name(o));
    }
  for (int bank = 0; bank < banks && !h.hung(); bank++) {
    h.exact_line_read(4, 4, 1, h.line_in(bank, set, 0x100), &o);
    if (o != Outcome::kMiss) h.env.fail("bank %d: the oldest line of the set reads as %s", bank, outcome_name(o));
    h.exact_line_read(4, 4, 1, h.line_in(bank, set, 0x100 + uint64_t(ways + 1)), &o);
    if (o != Outcome::kHit) h.env.fail("bank %d: the newest line of the set reads as %s", bank, outcome_name(o));
  }

  // bursts over several lines and so over several banks
  const uint64_t page = byte_addr(h.line_in(0, 0, 0x180));
  const AxiBurst shapes[] = {
      burst_at(page, 255, 4, kIncr),        // 64 lines
      burst_at(page + 0x7C, 3, 2, kIncr),   // bytes 0x7C to 0x8B, two lines
      burst_at(page + 0x3A, 9, 0, kIncr),   // narrow and unaligned over a line boundary
      burst_at(page + 0x190, 15, 4, kWrap), // 256-byte window of four lines, started in the second
      burst_at(page + 0x2E8, 15, 3, kWrap), // 128-byte window of two lines, started near the end
      burst_at(page + 0x5F0, 31, 4, kIncr), // eight lines from the last beat of a line
  };
  // The model installs a missing line at its lookup, while the block does so at the fill pass, so
  // a burst in model order must not touch two lines of one set. Longer INCR bursts are cut to the
  // number of sets in the block.
  const size_t distinct = size_t(banks) * size_t(sets);
  for (AxiBurst b : shapes) {
    if (h.hung()) break;
    while (b.burst == kIncr && b.line_requests().size() > distinct) b.len = b.len / 2;
    exact_write_random(h, 1, 5, 2, b, true);
    h.exact_read(2, 5, 2, b);
    h.exact_read(3, 6, 0, b);
  }
  check_fill_banks(h, 0, "bank interleaving");
  h.check_counters("bank interleaving");
  h.check_error_log("bank interleaving");
}

// random traffic over runs of consecutive lines, so that bursts and ports spread over every
// bank, with the fills' bank IDs and a final read of every line
void banks_random(Harness& h) {
  const int banks = h.build.num_banks;
  const int sets = h.model->config().sets_per_bank;
  const uint32_t all = (1u << h.build.num_ways) - 1;
  set_masks(h, {{0, all}, {1, all & 0x5555u}, {2, all & 0xAAAAu}});
  std::vector<uint64_t> pool;
  const int per_run = std::min(banks * sets, 32);
  for (int r = 0; r < 6; r++) {
    const uint64_t first = h.line_in(0, 0, 0x200 + 0x10 * uint64_t(r));
    for (int i = 0; i < per_run; i++) pool.push_back(first + uint64_t(i));
  }
  std::vector<TrafficMix> mixes(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    TrafficMix& m = mixes[size_t(p)];
    m.lines = pool;
    m.partitions = {0, 1, 2};
    m.write_share = 0.5;
    m.long_incr = 0.08;
    h.ports[size_t(p)]->knobs.r_ready = 0.8;
    h.ports[size_t(p)]->knobs.b_ready = 0.8;
  }
  h.mem->knobs.read_latency_min = 5;
  h.mem->knobs.read_latency_max = 100;
  h.mem->knobs.write_latency_min = 2;
  h.mem->knobs.write_latency_max = 80;
  h.mem->knobs.interleave = true;
  h.mem->knobs.overtake = true;
  h.mem->knobs.ar_ready = 0.8;
  TrafficRunner runner(h, mixes);
  runner.start(800);
  runner.run(4000000);
  h.quiesce();
  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < pool.size(); i++) reads.push_back(h.make_read(int(i % kNumPorts), 2, 0, line_burst(pool[i])));
  run_concurrent(h, reads);
  h.quiesce();
  printf("banks: %" PRIu64 " transactions over %zu lines in %d banks\n", runner.issued, pool.size(), banks);
  check_fill_banks(h, 0, "random traffic over the banks");
}

}  // namespace

SBK_TEST("top_poison_merge", poison_merge);
SBK_TEST("top_maint_set_way_traffic", maint_set_way_traffic);
SBK_TEST("top_maint_invalidate_dirty", maint_invalidate_dirty);
SBK_TEST("top_lock_suspend_walk", lock_suspend_walk);
SBK_TEST("top_banks_interleave", banks_interleave);
SBK_TEST("top_banks_random", banks_random);

}  // namespace sbk
