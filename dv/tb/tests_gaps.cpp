#include <algorithm>
#include <cinttypes>
#include <set>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

constexpr int kPreload = SBK_LOCK_CMD_CMD_PRELOAD;
constexpr int kRelease = SBK_LOCK_CMD_CMD_RELEASE;
constexpr int kSuspend = SBK_LOCK_CMD_CMD_SUSPEND;
constexpr int kClean = SBK_MAINT_CMD_OP_CLEAN;
constexpr int kInvalidate = SBK_MAINT_CMD_OP_INVALIDATE;
constexpr int kCleanInvalidate = SBK_MAINT_CMD_OP_CLEAN_INVALIDATE;
constexpr int kRange = SBK_MAINT_CMD_SCOPE_RANGE;
constexpr int kSetWay = SBK_MAINT_CMD_SCOPE_SET_WAY;
constexpr int kPartition = SBK_MAINT_CMD_SCOPE_PARTITION;

uint64_t word_strobe(int word) { return 0xFFull << (8 * word); }

uint64_t byte_strobe(int lo, int hi) {
  uint64_t s = 0;
  for (int b = lo; b <= hi; b++) s |= 1ull << b;
  return s;
}

// a whole-line write with random data under the given byte strobes, not yet issued
TxnPtr line_write(Harness& h, int port, int id, int part, uint64_t line, uint64_t strobe) {
  TxnPtr t = h.make_write(port, id, part, line_burst(line));
  for (int n = 0; n < 4; n++) t->wstrb[size_t(n)] = uint16_t(strobe >> (16 * n));
  return t;
}

void model_write(Harness& h, const TxnPtr& t) {
  h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
}

// a whole-line read in model order whose beats that hold a word of poisoned answer SLVERR
bool read_poisoned(Harness& h, int port, int id, int part, uint64_t line, uint8_t poisoned, const char* what) {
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

// A dirty line gets a double error in one word and is evicted, so the poison table marks the
// word and memory keeps its old bytes there. The partition's mask must be a single way.
bool poison_through_table(Harness& h, int part, uint64_t x, uint64_t evictor, int word) {
  if (!h.exact_line_write(0, 1, part, x, ~0ull)) return false;
  const int bank = h.model->bank_of(x), set = h.model->set_of(x), way = h.model->find_way(x);
  h.flip_data_bit(bank, set, way, word, 1);
  h.flip_data_bit(bank, set, way, word, 60);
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

void clear_errors(Harness& h) {
  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  h.model->clear_errors();
}

// Partial writes into a word that the poison table marks, while the line's fill is out. The
// write must answer SLVERR on B and the word must stay poisoned until all its bytes are written.
// The error log is cleared after each merge and not compared for it, because the specification
// does not say whether a merge into a fill counts as a detection.
void poison_merge(Harness& h) {
  const int part = 2, word = 4;
  set_masks(h, {{part, 0x0001}});
  const int bank = h.build.num_banks - 1;
  const uint8_t poisoned = uint8_t(1u << word);
  const uint64_t into_word = byte_strobe(8 * word + 1, 8 * word + 3);
  const uint64_t other_word = byte_strobe(0, 5);
  for (int variant = 0; variant < 3 && !h.hung(); variant++) {
    const int set = 90 + 2 * variant;
    const uint64_t x = h.line_in(bank, set, 0x50), evictor = h.line_in(bank, set, 0x51);
    if (!poison_through_table(h, part, x, evictor, word)) return;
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

    ReadResult read_want;
    if (variant == 1) model_write(h, first);
    if (variant == 2) read_want = h.model->read(1, 4, part, line_burst(x), false);
    model_write(h, merged);
    if (merged->bresp != kSlvErr)
      h.env.fail("%s: BRESP %d, expected SLVERR (%d)", what, merged->bresp, kSlvErr);
    if (variant == 1 && first->bresp != kOkay) h.env.fail("%s: BRESP %d for the write to a good word", what, first->bresp);
    if (variant == 2) {
      for (int n = 0; n < 4; n++) {
        const bool bad = (poisoned >> (2 * n)) & 3;
        const int resp = bad ? kSlvErr : kOkay;
        if (first->rresp[size_t(n)] != resp)
          h.env.fail("%s: read answered from the fill, beat %d RRESP %d, expected %d", what, n,
                     first->rresp[size_t(n)], resp);
        else if (!bad && first->rdata[size_t(n)] != read_want.beat_data[size_t(n)])
          h.env.fail("%s: read answered from the fill, beat %d data differs from the model", what, n);
      }
    }
    h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
    if (!settle_and_compare(h, mark, what)) return;
    clear_errors(h);
    h.check_error_log("ERR_CLEAR after the merge");

    // the word stays poisoned in the cache, and the rest of the line holds the merged bytes
    const int way = h.model->find_way(x);
    read_poisoned(h, 0, 5, part, x, poisoned, "read of the word after the merge");
    h.model->log_event(CacheModel::kErrUncorrData, x, bank, set, way);
    h.check_error_log("read of the word after the merge");
    write_expect(h, 3, 6, part, x, byte_strobe(8 * word + 6, 8 * word + 6), kSlvErr, "byte write after the merge");
    h.model->log_event(CacheModel::kErrUncorrData, x, bank, set, way);
    read_poisoned(h, 0, 5, part, x, poisoned, "read after a second byte write");
    h.model->log_event(CacheModel::kErrUncorrData, x, bank, set, way);
    write_expect(h, 3, 6, part, x, word_strobe(word), kOkay, "whole-word write after the merge");
    read_poisoned(h, 0, 5, part, x, 0, "read after the whole-word write");
    h.check_error_log("poisoned merge healed");
    clear_errors(h);
  }
}

}  // namespace

SBK_TEST("top_poison_merge", poison_merge);

}  // namespace sbk
