#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

#include "Vsbk_llc.h"
#include "harness.h"
#include "sbk_llc_regs.h"
#include "tests.h"

namespace sbk {

// lock and maintenance command fields
inline constexpr int kPreload = SBK_LOCK_CMD_CMD_PRELOAD;
inline constexpr int kRelease = SBK_LOCK_CMD_CMD_RELEASE;
inline constexpr int kSuspend = SBK_LOCK_CMD_CMD_SUSPEND;
inline constexpr int kClean = SBK_MAINT_CMD_OP_CLEAN;
inline constexpr int kInvalidate = SBK_MAINT_CMD_OP_INVALIDATE;
inline constexpr int kCleanInvalidate = SBK_MAINT_CMD_OP_CLEAN_INVALIDATE;
inline constexpr int kRange = SBK_MAINT_CMD_SCOPE_RANGE;
inline constexpr int kSetWay = SBK_MAINT_CMD_SCOPE_SET_WAY;
inline constexpr int kPartition = SBK_MAINT_CMD_SCOPE_PARTITION;

inline bool all_done(const std::vector<TxnPtr>& txns) {
  return std::all_of(txns.begin(), txns.end(), [](const TxnPtr& t) { return t->done; });
}

// clears SCRUB_EN and waits for STATUS.SCRUB_BUSY to fall, which must take at most 2000 cycles
inline bool stop_scrubber(Harness& h) {
  h.reg_write(SBK_CTRL_OFFSET, 0);
  const uint64_t stop = h.env.cycle;
  while (!h.hung() && (h.reg_read(SBK_STATUS_OFFSET) & SBK_STATUS_SCRUB_BUSY_MASK)) {
    if (h.env.cycle - stop > 2000) {
      h.env.fail("STATUS.SCRUB_BUSY still 1 2000 cycles after SCRUB_EN was cleared");
      return false;
    }
  }
  return true;
}

// a busy master: ready most cycles, short gaps, up to 12 bursts open each way
inline void busy_port_knobs(AxiMaster& m) {
  m.knobs.r_ready = 0.7;
  m.knobs.b_ready = 0.7;
  m.knobs.ar_idle = 0.2;
  m.knobs.aw_idle = 0.2;
  m.knobs.w_idle = 0.3;
  m.knobs.w_lead = 3;
  m.knobs.max_reads = 12;
  m.knobs.max_writes = 12;
}

// a busy memory: ready most cycles, latencies up to the given read latency, out of order
inline void busy_memory_knobs(MemKnobs& k, int read_latency_max) {
  k.ar_ready = 0.7;
  k.aw_ready = 0.7;
  k.w_ready = 0.7;
  k.r_idle = 0.1;
  k.read_latency_min = 5;
  k.read_latency_max = read_latency_max;
  k.write_latency_min = 2;
  k.write_latency_max = 90;
  k.overtake = true;
  k.interleave = true;
}

inline AxiBurst burst_at(uint64_t addr, int len, int size, int type) {
  AxiBurst b;
  b.addr = addr;
  b.len = len;
  b.size = size;
  b.burst = type;
  return b;
}

inline int fills_of(const Harness& h, size_t mark, uint64_t line) {
  int n = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    n += h.mem->log[i].kind == DownEvent::kRead && h.mem->log[i].line == line;
  return n;
}

inline int writes_of(const Harness& h, size_t mark, uint64_t line) {
  int n = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    n += h.mem->log[i].kind == DownEvent::kWrite && h.mem->log[i].line == line;
  return n;
}

struct WriteData {
  std::vector<std::array<uint8_t, 16>> data;
  std::vector<uint16_t> strobes;
};

inline WriteData random_data(Harness& h, const AxiBurst& b, bool sparse) {
  AxiTxn t;
  t.burst = b;
  h.fill_write(t, sparse);
  return WriteData{t.wdata, t.wstrb};
}

inline bool exact_write_random(Harness& h, int port, int id, int user, const AxiBurst& b, bool sparse,
                               bool lock = false, WriteResult* out = nullptr) {
  WriteData w = random_data(h, b, sparse);
  return h.exact_write(port, id, user, b, w.data, w.strobes, lock, out);
}

// waits for every transaction and applies them to the model afterwards in the
// given order, for sequences whose end state does not depend on their order
inline bool run_concurrent(Harness& h, const std::vector<TxnPtr>& txns, uint64_t limit = 200000) {
  for (const TxnPtr& t : txns) h.issue(t);
  return h.run_until([&] { return all_done(txns); }, limit, "concurrent sequence");
}

inline void replay(Harness& h, const std::vector<TxnPtr>& txns) {
  for (const TxnPtr& t : txns) {
    if (t->write)
      h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
    else
      h.model->read(t->port, t->id, t->user, t->burst, t->lock);
  }
}

}  // namespace sbk

namespace sbk {

inline void set_masks(Harness& h, const std::vector<std::pair<int, uint32_t>>& masks) {
  for (const auto& m : masks) h.write_mask(m.first, m.second);
  h.commit_masks();
}

// the downstream traffic since mark against the model's, then the model's invariants
inline bool settle_and_compare(Harness& h, size_t mark, const std::string& what) {
  if (!h.quiesce()) return false;
  bool ok = h.compare_downstream(mark, what);
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) {
    h.env.fail("%s: model invariant: %s", what.c_str(), inv.c_str());
    ok = false;
  }
  return ok;
}

// a preload in model order: the command alone, then its downstream traffic and LOCK_FAIL_CNT
inline bool exact_preload(Harness& h, int partition, uint64_t start, uint64_t end, uint32_t* fails = nullptr) {
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  if (!h.lock_command(SBK_LOCK_CMD_CMD_PRELOAD, partition, start, end)) return false;
  const uint32_t want = h.model->preload(partition, start, end);
  if (fails) *fails = want;
  char what[128];
  snprintf(what, sizeof what, "preload %d 0x%llx..0x%llx", partition, (unsigned long long)start,
           (unsigned long long)end);
  bool ok = settle_and_compare(h, mark, what);
  ok = h.expect_reg(SBK_LOCK_FAIL_CNT_OFFSET, want, what) && ok;
  return ok;
}

inline bool exact_release(Harness& h, int partition) {
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  if (!h.lock_command(SBK_LOCK_CMD_CMD_RELEASE, partition)) return false;
  h.model->release(partition);
  char what[64];
  snprintf(what, sizeof what, "release %d", partition);
  return settle_and_compare(h, mark, what);
}

// a maintenance command in model order; with the memory in overtake mode a write lands when its
// B is sent, so the lines the model cleaned must already be in memory when DONE is read
inline bool exact_maint(Harness& h, int op, int scope, int partition, int bank, int set, int way, uint64_t start = 0,
                        uint64_t end = 0) {
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  // an invalidate drops dirty data, which the scoreboard then takes from memory
  std::vector<uint64_t> dirty;
  if (op == SBK_MAINT_CMD_OP_INVALIDATE) {
    const ModelConfig& c = h.model->config();
    for (int b = 0; b < c.num_banks; b++)
      for (int st = 0; st < c.sets_per_bank; st++)
        for (int w = 0; w < c.num_ways; w++) {
          const CacheModel::Way& v = h.model->way(b, st, w);
          if (v.valid && v.dirty) dirty.push_back(h.model->line_at(b, st, v.tag));
        }
  }
  if (!h.maint_command(op, scope, Harness::maint_target(partition, bank, set, way), start, end)) return false;
  const MemImage at_done = h.mem->image;
  const CacheModel::MaintOp mop = CacheModel::MaintOp(op);
  if (scope == SBK_MAINT_CMD_SCOPE_RANGE)
    h.model->maint_range(mop, start, end);
  else if (scope == SBK_MAINT_CMD_SCOPE_SET_WAY)
    h.model->maint_set_way(mop, bank, set, way);
  else
    h.model->maint_partition(mop, partition);
  char what[128];
  snprintf(what, sizeof what, "maintenance op %d scope %d (partition %d, bank %d set %d way %d, 0x%llx..0x%llx)", op,
           scope, partition, bank, set, way, (unsigned long long)start, (unsigned long long)end);
  for (uint64_t line : dirty)
    if (h.model->find_way(line) < 0) h.sb->resync_line(line, h.mem->image);
  std::vector<DownOp> ops = h.model->take_down_ops();
  bool ok = true;
  for (const DownOp& d : ops) {
    if (d.kind != DownOp::kWriteBack || !h.mem->knobs.overtake) continue;
    const LineData got = at_done.line(d.line);
    for (int b = 0; b < 64; b++) {
      if (((d.strobe >> b) & 1) && got[size_t(b)] != d.data[size_t(b)]) {
        h.env.fail("%s: line %llx not in memory when DONE was read", what, (unsigned long long)d.line);
        ok = false;
        break;
      }
    }
  }
  if (!h.quiesce()) return false;
  ok = h.compare_ops(mark, ops, what) && ok;
  const std::string inv = h.model->check_invariants();
  if (!inv.empty()) {
    h.env.fail("%s: model invariant: %s", what, inv.c_str());
    ok = false;
  }
  return ok;
}

}  // namespace sbk

namespace sbk {

// whether the cache holds the line, seen by a read of a partition whose active mask is empty: a
// hit sends no fill, and a miss is answered without installing anything; the model is not told
inline bool probe_line(Harness& h, int partition, uint64_t line, int port = 4, int id = 15) {
  if (!h.quiesce()) return false;
  const size_t mark = h.mem->log.size();
  TxnPtr t = h.make_read(port, id, partition, line_burst(line));
  h.issue(t);
  if (!h.run_until([&] { return t->done; }, 100000, "probe read")) return false;
  if (!h.quiesce()) return false;
  return fills_of(h, mark, line) == 0;
}

inline void model_read(Harness& h, int port, int id, int partition, uint64_t line) {
  h.model->read(port, id, partition, line_burst(line), false);
}

}  // namespace sbk

namespace sbk {

// probe_line for many lines at once; the reads are issued together, because a probe changes no
// line, and each result says whether that line's read sent no fill
inline std::vector<bool> probe_lines(Harness& h, int partition, const std::vector<uint64_t>& lines) {
  std::vector<bool> out(lines.size(), false);
  if (!h.quiesce()) return out;
  const size_t mark = h.mem->log.size();
  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < lines.size(); i++) reads.push_back(h.make_read(int(i % 5), 15, partition, line_burst(lines[i])));
  if (!run_concurrent(h, reads, 2000000) || !h.quiesce()) return out;
  for (size_t i = 0; i < lines.size(); i++) out[i] = fills_of(h, mark, lines[i]) == 0;
  return out;
}

// a whole-line read in model order in which the words marked in poisoned answer SLVERR; the
// model still performs the read, because a poisoned hit is performed
inline bool read_poisoned(Harness& h, int port, int id, int part, uint64_t line, uint8_t poisoned, const char* what) {
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  const ReadResult want = h.model->read(port, id, part, line_burst(line), false);
  TxnPtr t = h.make_read(port, id, part, line_burst(line));
  h.issue(t);
  if (!h.run_until([&] { return t->done; }, 100000, what)) return false;
  bool ok = true;
  for (int n = 0; n < 4 && ok; n++) {
    const bool bad = (poisoned >> (2 * n)) & 3;
    const int resp = bad ? kSlvErr : want.beat_resp[size_t(n)];
    if (t->rresp[size_t(n)] != resp) {
      h.env.fail("%s beat %d: RRESP %d, expected %d", what, n, t->rresp[size_t(n)], resp);
      ok = false;
    } else if (!bad && t->rdata[size_t(n)] != want.beat_data[size_t(n)]) {
      h.env.fail("%s beat %d: data differs from the model", what, n);
      ok = false;
    }
  }
  return settle_and_compare(h, mark, what) && ok;
}

inline uint64_t byte_addr(uint64_t line) { return line << 6; }
inline uint64_t line_end(uint64_t line) { return (line << 6) + 63; }

}  // namespace sbk

namespace sbk {

inline uint64_t word_strobe(int word) { return 0xFFull << (8 * word); }

inline uint64_t byte_strobe(int lo, int hi) {
  uint64_t s = 0;
  for (int b = lo; b <= hi; b++) s |= 1ull << b;
  return s;
}

// a whole-line write of the bytes set in strobe, with the harness's data
inline TxnPtr line_write(Harness& h, int port, int id, int part, uint64_t line, uint64_t strobe) {
  TxnPtr t = h.make_write(port, id, part, line_burst(line));
  for (int n = 0; n < 4; n++) t->wstrb[size_t(n)] = uint16_t(strobe >> (16 * n));
  return t;
}

// A dirty line gets a double error (bits bit_a and bit_b) in one word and is evicted by a miss of
// the evictor, so the poison table marks the word and memory keeps its old bytes there. The
// partition's mask must be a single way.
inline bool poison_through_table(Harness& h, int part, uint64_t x, uint64_t evictor, int word, int bit_a, int bit_b) {
  if (!h.exact_line_write(0, 1, part, x, ~0ull)) return false;
  const int bank = h.model->bank_of(x), set = h.model->set_of(x), way = h.model->find_way(x);
  h.flip_data_bit(bank, set, way, word, bit_a);
  h.flip_data_bit(bank, set, way, word, bit_b);
  h.errors.set_ecc_line(x);
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  const LineData memory_before = h.mem->image.line(x);
  h.model->read(1, 2, part, line_burst(evictor), false);
  std::vector<DownOp> ops = h.model->take_down_ops();
  for (DownOp& d : ops)
    if (d.kind == DownOp::kWriteBack && d.line == x) d.strobe &= ~word_strobe(word);
  h.model->memory().write_line(x, memory_before, word_strobe(word));
  h.model->log_event(CacheModel::kErrUncorrData, x, bank, set, way);
  TxnPtr t = h.make_read(1, 2, part, line_burst(evictor));
  h.issue(t);
  if (!h.run_until([&] { return t->done; }, 10000, "read that evicts the poisoned line")) return false;
  if (!h.quiesce()) return false;
  bool ok = h.compare_ops(mark, ops, "write-back of the poisoned line");
  ok = h.check_error_log("write-back of the poisoned line") && ok;
  return ok;
}

}  // namespace sbk

namespace sbk {

// The master port seen from outside, sampled once a cycle after the clock edge: the longest
// memory answer (from the first cycle of ARVALID or AWVALID of an ID to the cycle of its last R
// beat or its B, open ones included), the fills of bank 0 and the writes in the order they are
// sent, and counts of completed fills of bank 0 and of write responses. An R or B handshake shows
// in the sample after its cycle, so a closed answer counts up to the sample before.
class MasterWatch {
 public:
  void sample(Vsbk_llc* d, uint64_t now) {
    const size_t ar_id = size_t(d->m_arid), aw_id = size_t(d->m_awid);
    if (d->m_arvalid && !read_open_[ar_id]) {
      read_open_[ar_id] = true;
      read_start_[ar_id] = now;
    }
    if (d->m_arvalid && d->m_arready && (ar_id >> 4) == 0) bank0_fills.push_back({now, line_of(d->m_araddr)});
    if (d->m_awvalid && !write_open_[aw_id]) {
      write_open_[aw_id] = true;
      write_start_[aw_id] = now;
    }
    if (d->m_awvalid && d->m_awready) writes.push_back({now, line_of(d->m_awaddr)});
    if (d->m_rvalid && d->m_rready && d->m_rlast) {
      const size_t id = size_t(d->m_rid);
      read_open_[id] = false;
      if ((id >> 4) == 0) bank0_fills_done++;
    }
    if (d->m_bvalid && d->m_bready) {
      write_open_[size_t(d->m_bid)] = false;
      write_responses++;
    }
    for (size_t id = 0; id < 64; id++) {
      if (read_open_[id]) longest = std::max(longest, now - read_start_[id] + 1);
      if (write_open_[id]) longest = std::max(longest, now - write_start_[id] + 1);
    }
  }

  // entries of `sent` after cycle `after` and ahead of the first one of `line`, or -1 when that
  // line was not sent
  static int ahead_of(const std::vector<std::pair<uint64_t, uint64_t>>& sent, uint64_t after, uint64_t line) {
    int n = 0;
    for (const auto& s : sent) {
      if (s.first <= after) continue;
      if (s.second == line) return n;
      n++;
    }
    return -1;
  }

  uint64_t longest = 0;
  uint64_t bank0_fills_done = 0;
  uint64_t write_responses = 0;
  std::vector<std::pair<uint64_t, uint64_t>> bank0_fills;
  std::vector<std::pair<uint64_t, uint64_t>> writes;

 private:
  std::array<bool, 64> read_open_{}, write_open_{};
  std::array<uint64_t, 64> read_start_{}, write_start_{};
};

}  // namespace sbk
