#include <algorithm>
#include <cinttypes>
#include <set>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

struct Place {
  int bank;
  int set;
  int way;
};

Place place_of(Harness& h, uint64_t line) {
  return Place{h.model->bank_of(line), h.model->set_of(line), h.model->find_way(line)};
}

// the address that a tag error is logged with: the set, tag bits 0
uint64_t set_line(Harness& h, const Place& p) { return h.line_in(p.bank, p.set, 0); }

// a write of bytes [lo, hi] of a line in model order, with its BRESP given by the test
bool write_bytes(Harness& h, int port, int id, int part, uint64_t line, int lo, int hi, int bresp, const char* what) {
  uint64_t strobe = 0;
  for (int b = lo; b <= hi; b++) strobe |= 1ull << b;
  if (!h.quiesce()) return false;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  WriteData w = random_data(h, line_burst(line), false);
  for (int n = 0; n < 4; n++) w.strobes[size_t(n)] = uint16_t(strobe >> (16 * n));
  h.model->write(port, id, part, line_burst(line), false, w.data, w.strobes);
  TxnPtr t = h.make_read(port, id, part, line_burst(line));
  t->write = true;
  t->wdata = w.data;
  t->wstrb = w.strobes;
  h.issue(t);
  if (!h.run_until([&] { return t->done; }, 100000, what)) return false;
  bool ok = true;
  if (t->bresp != bresp) {
    h.env.fail("%s: BRESP %d, expected %d", what, t->bresp, bresp);
    ok = false;
  }
  return settle_and_compare(h, mark, what) && ok;
}

uint64_t hit_latency(Harness& h, int port, int part, uint64_t line) {
  if (!h.quiesce()) return 0;
  TxnPtr t = h.make_read(port, 7, part, line_burst(line));
  h.issue(t);
  h.run_until([&] { return t->done; }, 10000, "latency read");
  h.model->read(port, 7, part, line_burst(line), false);
  return t->t_first - t->t_addr;
}

// the layout that the injection calls assume, checked on full lines written into known ways
void array_map(Harness& h) {
  if (!h.arrays_found()) {
    h.env.fail("arrays: %s", h.array_error().c_str());
    return;
  }
  const int ways = h.build.num_ways;
  for (int bank = 0; bank < h.build.num_banks; bank++) {
    for (int set_index : {0, 1, 137, 255}) {
      const int set = set_index % h.build.sets_per_bank;
      for (int t = 0; t < 3; t++) {
        const uint64_t line = h.line_in(bank, set_index, 0x100 + uint64_t(t));
        if (!h.exact_line_write(0, 1, 0, line, ~0ull)) return;
        const int way = h.model->find_way(line);
        if (way < 0 || way >= ways) {
          h.env.fail("line %llx not installed in the model", (unsigned long long)line);
          return;
        }
        const std::string data = h.check_data_row(bank, set, way, h.model->way(bank, set, way).data);
        if (!data.empty()) h.env.fail("data layout: %s", data.c_str());
      }
      const std::string tags = h.check_tag_row(bank, set);
      if (!tags.empty()) h.env.fail("tag layout: %s", tags.c_str());
    }
  }

  // the checks see a flipped bit, and a second flip restores the row
  const uint64_t line = h.line_in(0, 137, 0x100);
  const int set = h.model->set_of(line);
  const int way = h.model->find_way(line);
  const LineData& data = h.model->way(0, set, way).data;
  h.flip_data_bit(0, set, way, 5, 70);
  if (h.check_data_row(0, set, way, data).empty()) h.env.fail("data layout: a flipped check bit is not seen");
  h.flip_data_bit(0, set, way, 5, 70);
  h.flip_tag_bit(0, set, way, 3);
  if (h.check_tag_row(0, set).empty()) h.env.fail("tag layout: a flipped entry bit is not seen");
  h.flip_tag_bit(0, set, way, 3);
  if (!h.check_data_row(0, set, way, data).empty() || !h.check_tag_row(0, set).empty())
    h.env.fail("layout: the row differs after flipping a bit twice");
}

// single and double data word errors in model order: correction, correction pass, poison,
// partial and full-word writes into a poisoned word, a corrected dirty victim
void ecc_data(Harness& h) {
  const int bank = h.build.num_banks > 1 ? 1 : 0;
  const uint64_t x = h.line_in(bank, 40, 0x10);
  h.exact_line_write(0, 1, 0, x, ~0ull);
  const Place p = place_of(h, x);

  h.flip_data_bit(p.bank, p.set, p.way, 3, 17);
  h.exact_line_read(1, 2, 0, x);
  h.model->log_event(CacheModel::kErrCorrData, x, p.bank, p.set, p.way);
  h.check_error_log("single data error");
  h.quiesce();
  std::string row = h.check_data_row(p.bank, p.set, p.way, h.model->way(p.bank, p.set, p.way).data);
  if (!row.empty()) h.env.fail("after the correction pass: %s", row.c_str());
  h.exact_line_read(1, 2, 0, x);
  h.check_error_log("read after the correction pass");

  h.flip_data_bit(p.bank, p.set, p.way, 5, 66);
  h.exact_line_read(2, 2, 0, x);
  h.model->log_event(CacheModel::kErrCorrData, x, p.bank, p.set, p.way);
  h.check_error_log("single check bit error");

  h.reg_write(SBK_ERR_CLEAR_OFFSET, 1);
  h.model->clear_errors();
  h.check_error_log("after ERR_CLEAR");

  // a double error poisons word 2 until all its eight bytes are written
  h.flip_data_bit(p.bank, p.set, p.way, 2, 5);
  h.flip_data_bit(p.bank, p.set, p.way, 2, 40);
  h.errors.set_ecc_line(x);
  read_poisoned(h, 0, 3, 0, x, 1u << 2, "read of a poisoned word");
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  read_poisoned(h, 0, 3, 0, x, 1u << 2, "second read of a poisoned word");
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  h.check_error_log("poisoned word read twice");
  write_bytes(h, 1, 4, 0, x, 17, 17, kSlvErr, "byte write into a poisoned word");
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  read_poisoned(h, 0, 3, 0, x, 1u << 2, "read after a byte write into a poisoned word");
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  write_bytes(h, 1, 4, 0, x, 16, 23, kOkay, "full write of a poisoned word");
  read_poisoned(h, 0, 3, 0, x, 0, "read after the word was written whole");
  h.check_error_log("poisoned word made good");

  // a dirty victim with a single error leaves corrected
  set_masks(h, {{3, 0x0001}});
  const uint64_t v = h.line_in(bank, 41, 0x10);
  h.exact_line_write(0, 1, 3, v, 0xFFFF0000FFFF0000ull);
  const Place q = place_of(h, v);
  h.flip_data_bit(q.bank, q.set, q.way, 6, 0);
  h.exact_line_read(0, 1, 3, h.line_in(bank, 41, 0x11));
  h.model->log_event(CacheModel::kErrCorrData, v, q.bank, q.set, q.way);
  h.check_error_log("corrected dirty victim");
}

// single and double tag entry errors in model order: in-flight correction and its extra cycle,
// invalidation by a read, a write and a fill pass
void ecc_tag(Harness& h) {
  const int banks = h.build.num_banks;
  const uint64_t x = h.line_in(0, 50, 0x20), y = h.line_in(0, 50, 0x21), z = h.line_in(0, 50, 0x22);
  h.exact_line_write(0, 1, 0, x, ~0ull);
  h.exact_line_write(0, 1, 0, y, ~0ull);
  h.exact_line_read(0, 1, 0, z);
  const Place px = place_of(h, x), py = place_of(h, y);

  const uint64_t clean_latency = hit_latency(h, 1, 0, x);
  h.flip_tag_bit(px.bank, px.set, px.way, 5);
  const uint64_t error_latency = hit_latency(h, 1, 0, x);
  h.model->log_event(CacheModel::kErrCorrTag, set_line(h, px), px.bank, px.set, px.way);
  printf("hit latency %" PRIu64 " cycles, %" PRIu64 " with a tag error in the set\n", clean_latency, error_latency);
  if (clean_latency != 8 || error_latency != 9)
    h.env.fail("hit latency %" PRIu64 " and %" PRIu64 " with a tag error, expected 8 and 9", clean_latency, error_latency);
  h.check_error_log("single tag error");
  std::string row = h.check_tag_row(px.bank, px.set);
  if (!row.empty()) h.env.fail("single tag error not written back: %s", row.c_str());

  // an invalid way's entry
  const int spare = std::min(12, h.build.num_ways - 1);
  if (h.model->way(px.bank, px.set, spare).valid) h.env.fail("way %d of the set is not invalid", spare);
  h.flip_tag_bit(px.bank, px.set, spare, 30);
  h.exact_line_read(2, 1, 0, z);
  h.model->log_event(CacheModel::kErrCorrTag, set_line(h, px), px.bank, px.set, spare);
  h.check_error_log("single error in an invalid entry");

  // a double error in y's entry, met by a read of z: SLVERR, y dropped with its dirty data
  h.flip_tag_bit(py.bank, py.set, py.way, 2);
  h.flip_tag_bit(py.bank, py.set, py.way, 9);
  h.errors.set_ecc_line(z);
  h.quiesce();
  {
    TxnPtr t = h.make_read(3, 2, 0, line_burst(z));
    h.issue(t);
    h.run_until([&] { return t->done; }, 10000, "read meeting a double tag error");
    for (int n = 0; n < 4; n++)
      if (t->rresp[size_t(n)] != kSlvErr) h.env.fail("read meeting a double tag error: beat %d RRESP %d", n, t->rresp[size_t(n)]);
  }
  h.model->maint_way(CacheModel::kInvalidate, py.bank, py.set, py.way);
  h.model->log_event(CacheModel::kErrUncorrTag, set_line(h, py), py.bank, py.set, py.way);
  h.quiesce();
  h.check_error_log("double tag error met by a read");
  row = h.check_tag_row(py.bank, py.set);
  if (!row.empty()) h.env.fail("double tag error not invalidated: %s", row.c_str());
  h.sb->resync_line(y, h.mem->image);
  Outcome o = Outcome::kHit;
  h.exact_line_read(3, 2, 0, z, &o);
  if (o != Outcome::kHit) h.env.fail("the read that met the error is performed again as %s", outcome_name(o));
  h.exact_line_read(3, 2, 0, y, &o);
  if (o != Outcome::kMiss) h.env.fail("the dropped line reads as %s", outcome_name(o));

  // a write meeting a double error gets SLVERR and is not performed
  const uint64_t w = h.line_in(banks - 1, 51, 0x30), u = h.line_in(banks - 1, 51, 0x31);
  h.exact_line_write(0, 1, 0, w, ~0ull);
  h.exact_line_read(0, 1, 0, u);
  const Place pw = place_of(h, w);
  h.flip_tag_bit(pw.bank, pw.set, pw.way, 0);
  h.flip_tag_bit(pw.bank, pw.set, pw.way, h.tag_entry_bits() - 1);
  h.errors.set_ecc_line(u);
  h.quiesce();
  {
    TxnPtr t = h.make_write(4, 2, 0, line_burst(u));
    h.issue(t);
    h.run_until([&] { return t->done; }, 10000, "write meeting a double tag error");
    if (t->bresp != kSlvErr) h.env.fail("write meeting a double tag error: BRESP %d", t->bresp);
  }
  h.model->maint_way(CacheModel::kInvalidate, pw.bank, pw.set, pw.way);
  h.model->log_event(CacheModel::kErrUncorrTag, set_line(h, pw), pw.bank, pw.set, pw.way);
  h.sb->resync_line(w, h.mem->image);
  h.sb->resync_line(u, h.mem->image);
  h.exact_line_read(0, 3, 0, u, &o);
  if (o != Outcome::kHit) h.env.fail("the line of the failed write reads as %s", outcome_name(o));
  h.check_error_log("double tag error met by a write");

  // a fill pass meeting a double error takes the way as invalid
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 300;
  set_masks(h, {{4, 0x0003}});
  const uint64_t a = h.line_in(0, 52, 0x40), b = h.line_in(0, 52, 0x41), c = h.line_in(0, 52, 0x42);
  h.exact_line_write(0, 1, 4, a, ~0ull);
  h.exact_line_write(0, 1, 4, b, ~0ull);
  const Place pa = place_of(h, a);
  h.quiesce();
  const size_t mark = h.mem->log.size();
  TxnPtr t = h.make_read(1, 5, 4, line_burst(c));
  h.issue(t);
  h.run_until([&] { return fills_of(h, mark, c) > 0; }, 10000, "fill sent");
  h.flip_tag_bit(pa.bank, pa.set, pa.way, 4);
  h.flip_tag_bit(pa.bank, pa.set, pa.way, 11);
  h.run_until([&] { return t->done; }, 10000, "read behind the fill");
  h.model->take_down_ops();
  h.model->maint_way(CacheModel::kInvalidate, pa.bank, pa.set, pa.way);
  h.model->log_event(CacheModel::kErrUncorrTag, set_line(h, pa), pa.bank, pa.set, pa.way);
  const ReadResult want = h.model->read(1, 5, 4, line_burst(c), false);
  for (int n = 0; n < 4; n++)
    if (t->rresp[size_t(n)] != kOkay || t->rdata[size_t(n)] != want.beat_data[size_t(n)])
      h.env.fail("read whose fill met a double tag error: beat %d RRESP %d or data differs", n, t->rresp[size_t(n)]);
  h.quiesce();
  h.model->take_down_ops();
  h.sb->resync_line(a, h.mem->image);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 20;
  h.exact_line_read(2, 6, 4, a, &o);
  h.exact_line_read(2, 6, 4, b, &o);
  h.check_error_log("double tag error met by a fill pass");

  // a double error in the entry of an invalid way: the request gets SLVERR, and no line is lost
  const uint64_t e = h.line_in(banks - 1, 53, 0x48);
  h.exact_line_read(0, 1, 0, e);
  const Place pe{banks - 1, h.model->set_of(e), std::min(9, h.build.num_ways - 1)};
  if (h.model->way(pe.bank, pe.set, pe.way).valid) h.env.fail("way %d of the set is not invalid", pe.way);
  h.flip_tag_bit(pe.bank, pe.set, pe.way, 1);
  h.flip_tag_bit(pe.bank, pe.set, pe.way, 2);
  h.errors.set_ecc_line(e);
  h.quiesce();
  {
    TxnPtr t = h.make_read(3, 2, 0, line_burst(e));
    h.issue(t);
    h.run_until([&] { return t->done; }, 10000, "read meeting a double error in an invalid entry");
    if (t->rresp[0] != kSlvErr) h.env.fail("read meeting a double error in an invalid entry: RRESP %d", t->rresp[0]);
  }
  h.model->log_event(CacheModel::kErrUncorrTag, set_line(h, pe), pe.bank, pe.set, pe.way);
  h.exact_line_read(0, 1, 0, e, &o);
  if (o != Outcome::kHit) h.env.fail("the line beside the invalid entry reads as %s", outcome_name(o));
  h.check_error_log("double error in an invalid entry");
  h.check_counters("tag errors");

  // double errors that change the stored bits above the tag of a valid entry: whatever owner the
  // stored bits give, no OCC may go below 0 or above the capacity
  const uint32_t capacity = uint32_t(banks * h.build.sets_per_bank * h.build.num_ways);
  const int tag_bits = h.tag_data_bits() - 7;
  for (int bit = tag_bits; bit < h.tag_data_bits() && !h.hung(); bit++) {
    const int set = 54 + bit - tag_bits;
    const uint64_t line = h.line_in(0, set, 0x49);
    h.exact_line_read(0, 1, 0, line);
    const Place pl = place_of(h, line);
    h.flip_tag_bit(pl.bank, pl.set, pl.way, bit);
    h.flip_tag_bit(pl.bank, pl.set, pl.way, h.tag_data_bits());
    h.errors.set_ecc_line(line);
    TxnPtr t = h.make_read(1, 2, 0, line_burst(line));
    h.issue(t);
    h.run_until([&] { return t->done; }, 10000, "read meeting a double error above the tag");
    h.quiesce();
    h.run(32);
    // the entry is dropped, which a build with few sets meets again in the next lines of the loop
    h.model->maint_way(CacheModel::kInvalidate, pl.bank, pl.set, pl.way);
    h.model->take_down_ops();
    h.sb->resync_line(line, h.mem->image);
    for (int q = 0; q < h.build.num_partitions; q++) {
      const uint32_t occ = h.reg_read(SBK_OCC_OFFSET(q));
      if (occ > capacity) h.env.fail("entry bit %d flipped: OCC[%d] reads %u, above the capacity", bit, q, occ);
    }
  }
}

// DR-8: a dirty line with a double error leaves with the word's strobes clear, the poison table
// marks it, and the line read back from memory answers SLVERR for that word until it is written
void dr8_poison_round_trip(Harness& h) {
  set_masks(h, {{2, 0x0001}});
  const int bank = h.build.num_banks - 1;
  const uint64_t x = h.line_in(bank, 60, 0x50), y = h.line_in(bank, 60, 0x51), z = h.line_in(bank, 60, 0x52);
  const int word = 4;
  const uint64_t word_bytes = 0xFFull << (8 * word);
  h.exact_line_write(0, 1, 2, x, ~0ull);
  const Place p = place_of(h, x);
  h.flip_data_bit(p.bank, p.set, p.way, word, 1);
  h.flip_data_bit(p.bank, p.set, p.way, word, 60);
  h.errors.set_ecc_line(x);

  // the miss of y evicts x
  h.quiesce();
  h.model->take_down_ops();
  size_t mark = h.mem->log.size();
  const LineData memory_before = h.mem->image.line(x);
  h.model->read(1, 2, 2, line_burst(y), false);
  std::vector<DownOp> ops = h.model->take_down_ops();
  for (DownOp& d : ops)
    if (d.kind == DownOp::kWriteBack && d.line == x) d.strobe &= ~word_bytes;
  h.model->memory().write_line(x, memory_before, word_bytes);
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  {
    TxnPtr t = h.make_read(1, 2, 2, line_burst(y));
    h.issue(t);
    h.run_until([&] { return t->done; }, 10000, "read that evicts the poisoned line");
  }
  h.quiesce();
  h.compare_ops(mark, ops, "write-back of a poisoned line");
  h.check_error_log("write-back of a poisoned line");

  // the line comes back poisoned from the table, and a hit on it stays poisoned
  // the read behind the fill is answered from the fill's line, not read out of the cache, so it
  // logs no event; the hit after it does
  read_poisoned(h, 2, 3, 2, x, 1u << word, "fill of a poisoned line");
  h.check_error_log("fill of a poisoned line");
  read_poisoned(h, 2, 3, 2, x, 1u << word, "hit on the refilled poisoned line");
  h.model->log_event(CacheModel::kErrUncorrData, x, p.bank, p.set, p.way);
  h.check_error_log("hit on the refilled poisoned line");

  // a whole-word write heals it in the cache, and its write-back clears the table entry
  write_bytes(h, 3, 4, 2, x, 8 * word, 8 * word + 7, kOkay, "whole-word write of the poisoned word");
  h.exact_line_read(4, 5, 2, z);
  read_poisoned(h, 4, 6, 2, x, 0, "line read back after the healed write-back");
  h.check_error_log("poison round trip");
}

// DR-14: a stuck tag bit costs one cycle per access to its set and never blocks it
void tag_stuck(Harness& h) {
  const uint32_t all = (1u << h.build.num_ways) - 1;
  const uint32_t top = 1u << (h.build.num_ways - 1);
  set_masks(h, {{0, 0x00FF & all & ~top}, {1, top}});
  const int bank = 0, set = 70;
  const uint64_t keeper = h.line_in(bank, set, 0x60);
  h.exact_line_read(0, 1, 1, keeper);
  const Place pk = place_of(h, keeper);
  const uint64_t hot = h.line_in(bank, set, 0x61);
  h.exact_line_read(0, 1, 0, hot);
  const uint64_t clean_latency = hit_latency(h, 0, 0, hot);
  const int bit = 7;
  const int value = int((h.tag_entry(pk.bank, pk.set, pk.way) >> bit) & 1) ^ 1;
  h.stick_tag_bit(pk.bank, pk.set, pk.way, bit, value);
  // every access on its own meets the stuck bit once and takes one more cycle
  const int alone = 20;
  for (int n = 0; n < alone && !h.hung(); n++) {
    const uint64_t stuck_latency = hit_latency(h, n % kNumPorts, 0, hot);
    if (stuck_latency != clean_latency + 1)
      h.env.fail("hit latency %" PRIu64 " with a stuck tag bit, %" PRIu64 " without", stuck_latency, clean_latency);
  }
  h.run(32);
  h.expect_reg(SBK_ERR_CORR_CNT_OFFSET, alone, "accesses one at a time to a set with a stuck bit");
  printf("hit latency %" PRIu64 " cycles without the stuck bit\n", clean_latency);

  std::vector<uint64_t> pool;
  for (int t = 0; t < 10; t++) pool.push_back(h.line_in(bank, set, 0x61 + uint64_t(t)));
  std::vector<TrafficMix> mixes(kNumPorts);
  for (TrafficMix& m : mixes) {
    m.lines = pool;
    m.within_line = true;
  }
  TrafficRunner runner(h, mixes);
  runner.start(60);
  runner.run(200000);
  h.quiesce();
  h.run(32);
  const uint32_t corrected = h.reg_read(SBK_ERR_CORR_CNT_OFFSET);
  // back-to-back requests to the set may take the corrected row by forwarding, so the count
  // under traffic only has to grow
  printf("stuck bit: %" PRIu64 " transactions to the set, ERR_CORR_CNT %u\n", runner.issued, corrected);
  if (corrected <= uint32_t(alone)) h.env.fail("ERR_CORR_CNT %u did not grow under traffic", corrected);
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "stuck tag bit");
  h.release_stuck();
  h.issue(h.make_read(0, 1, 0, line_burst(hot)));
  h.quiesce();
  const std::string row = h.check_tag_row(pk.bank, pk.set);
  if (!row.empty()) h.env.fail("after the stuck bit is freed: %s", row.c_str());
}

// the patrol scrubber with no port traffic: it corrects, invalidates and logs what was injected
void scrub_idle(Harness& h) {
  const int banks = h.build.num_banks, ways = h.build.num_ways, sets = h.build.sets_per_bank;
  // The correctable tag error sits in way 0 of set 0 of bank 1 (bank 0 at one bank), so it is the
  // first event of the patrol and the one the log captures. The uncorrectable tag error goes to set
  // 0 of bank 2, or to set 1 where there are fewer than three banks, so that it never shares a set
  // with the correctable one. The correctable data error is in way 3 of set 0 of bank 0, and the
  // uncorrectable one in the last way of the last set of the last bank.
  const int t1_bank = std::min(1, banks - 1), t2_bank = std::min(2, banks - 1), t2_set = banks >= 3 ? 0 : 1;
  const int last_bank = banks - 1, last_set = sets - 1;
  std::vector<std::pair<int, int>> written = {{0, 0}, {t1_bank, 0}, {t2_bank, t2_set}};
  std::sort(written.begin(), written.end());
  written.erase(std::unique(written.begin(), written.end()), written.end());
  for (const auto& bs : written)
    for (int t = 0; t < 4; t++) h.exact_line_write(0, 1, 0, h.line_in(bs.first, bs.second, 0x70 + uint64_t(t)), ~0ull);
  for (int t = 0; t < ways; t++) h.exact_line_read(0, 1, 0, h.line_in(last_bank, last_set, 0x70 + uint64_t(t)));
  const uint64_t data1 = h.line_in(0, 0, 0x73), tag1 = h.line_in(t1_bank, 0, 0x70),
                 tag2 = h.line_in(t2_bank, t2_set, 0x71), data2 = h.line_in(last_bank, last_set, 0x70 + uint64_t(ways - 1));
  const Place d1 = place_of(h, data1), t1 = place_of(h, tag1), t2 = place_of(h, tag2), d2 = place_of(h, data2);
  h.flip_data_bit(d1.bank, d1.set, d1.way, 3, 9);
  h.flip_tag_bit(t1.bank, t1.set, t1.way, 6);
  h.flip_tag_bit(t2.bank, t2.set, t2.way, 1);
  h.flip_tag_bit(t2.bank, t2.set, t2.way, 13);
  h.flip_data_bit(d2.bank, d2.set, d2.way, 6, 3);
  h.flip_data_bit(d2.bank, d2.set, d2.way, 6, 33);
  h.errors.set_ecc_line(data2);

  // At an interval below 8 a patrol over valid lines takes up to 8 cycles a way, because a scrub
  // request holds the patrol's correction slot until its data is checked, and a patrol over
  // invalid ways takes one. The patrol is therefore stopped once the error in its last way is
  // logged, which is a whole patrol of that bank before the word is visited again.
  const uint64_t patrol = uint64_t(h.build.sets_per_bank) * uint64_t(ways) * 8;
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 0);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  const uint32_t busy = h.reg_read(SBK_STATUS_OFFSET);
  if (!(busy & SBK_STATUS_SCRUB_BUSY_MASK)) h.env.fail("STATUS.SCRUB_BUSY is 0 while the scrubber runs");
  const uint64_t start = h.env.cycle;
  while (h.reg_read(SBK_ERR_UNCORR_CNT_OFFSET) < 2) {
    if (h.hung() || h.env.cycle - start > patrol + patrol / 4) {
      h.env.fail("one patrol did not log both uncorrectable errors within %llu cycles",
                 (unsigned long long)(patrol + patrol / 4));
      break;
    }
    h.run(4);
  }
  stop_scrubber(h);

  // in patrol order: set 0 of every bank in one cycle, the lowest bank first, then the later sets
  h.model->log_event(CacheModel::kErrCorrTag, set_line(h, t1), t1.bank, t1.set, t1.way);
  h.model->log_event(CacheModel::kErrUncorrTag, set_line(h, t2), t2.bank, t2.set, t2.way);
  h.model->maint_way(CacheModel::kInvalidate, t2.bank, t2.set, t2.way);
  h.sb->resync_line(tag2, h.mem->image);
  h.model->log_event(CacheModel::kErrCorrData, data1, d1.bank, d1.set, d1.way);
  h.model->log_event(CacheModel::kErrUncorrData, data2, d2.bank, d2.set, d2.way);
  h.check_error_log("one patrol");
  for (const Place& p : {t1, t2}) {
    const std::string row = h.check_tag_row(p.bank, p.set);
    if (!row.empty()) h.env.fail("after the patrol: %s", row.c_str());
  }
  const std::string row = h.check_data_row(d1.bank, d1.set, d1.way, h.model->way(d1.bank, d1.set, d1.way).data);
  if (!row.empty()) h.env.fail("after the patrol: %s", row.c_str());
  Outcome o = Outcome::kHit;
  h.exact_line_read(1, 2, 0, tag2, &o);
  if (o != Outcome::kMiss) h.env.fail("the invalidated line reads as %s", outcome_name(o));
  h.exact_line_read(1, 2, 0, data1);
  h.exact_line_read(1, 2, 0, tag1);
  read_poisoned(h, 1, 3, 0, data2, 1u << 6, "poisoned word after the patrol");
  h.model->log_event(CacheModel::kErrUncorrData, data2, d2.bank, d2.set, d2.way);
  h.check_error_log("reads after the patrol");
}

// Single errors in word 0 of every way of one set, with the ports idle. One patrol must leave
// every way a codeword that holds the model's data, and every line must read back.
void scrub_every_way_at(Harness& h, uint32_t interval) {
  const int ways = h.build.num_ways;
  const int set = 5 % h.build.sets_per_bank;
  std::vector<uint64_t> lines;
  for (int t = 0; t < ways; t++) lines.push_back(h.line_in(0, set, 0xA0 + uint64_t(t)));
  for (uint64_t line : lines) h.exact_line_write(0, 1, 0, line, ~0ull);
  if (!h.quiesce()) return;
  std::vector<Place> places;
  for (uint64_t line : lines) {
    places.push_back(place_of(h, line));
    if (places.back().way < 0) {
      h.env.fail("line %llx is not in the model after its write", (unsigned long long)line);
      return;
    }
    h.flip_data_bit(places.back().bank, places.back().set, places.back().way, 0, 11);
  }

  const uint64_t patrol = uint64_t(h.build.sets_per_bank) * uint64_t(ways) * interval;
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, interval);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  h.run(patrol + patrol / 4 + 200);
  if (!stop_scrubber(h)) return;

  int left = 0;
  for (const Place& p : places) {
    const std::string row = h.check_data_row(p.bank, p.set, p.way, h.model->way(p.bank, p.set, p.way).data);
    if (!row.empty()) {
      h.env.fail("after one patrol: %s", row.c_str());
      left++;
    }
  }
  printf("scrub every way at interval %u: %d of %d ways of bank 0 set %d still hold their error after one patrol\n",
         interval, left, ways, set);
  for (uint64_t line : lines) h.exact_line_read(1, 2, 0, line);
}

void scrub_every_way(Harness& h) { scrub_every_way_at(h, 1); }

// the same at the interval that the README gives users for one patrol to correct every way
void scrub_every_way_interval8(Harness& h) { scrub_every_way_at(h, 8); }

// the scrubber under port traffic: single errors injected into lines the traffic does not touch
// are corrected, and single errors in lines it does touch are corrected by whoever comes first
void scrub_traffic(Harness& h) {
  const int ways = h.build.num_ways;
  // A build whose sets do not fill a page keeps its quiet lines in the last set, its pool in the
  // first three, and every burst in one line, so that the traffic never reaches a quiet line.
  const int sets = h.build.sets_per_bank;
  const bool small = h.build.num_banks * sets < 64;
  std::vector<uint64_t> quiet;
  for (int b = 0; b < h.build.num_banks; b++)
    for (int t = 0; t < 4; t++) quiet.push_back(small ? h.line_in(b, sets - 1, 0x80 + uint64_t(t)) : h.line_in(b, 200 + t, 0x80));
  for (uint64_t line : quiet) h.exact_line_write(0, 1, 0, line, ~0ull);
  std::vector<uint64_t> pool = small ? lines_in_sets(h, {0, 1, 2}, 0x90, 6) : lines_in_sets(h, {10, 11, 12, 13}, 0x90, 6);
  std::vector<TrafficMix> mixes(kNumPorts);
  for (TrafficMix& m : mixes) {
    m.lines = pool;
    m.within_line = small;
  }
  for (uint64_t line : quiet) {
    const Place p = place_of(h, line);
    h.flip_data_bit(p.bank, p.set, p.way, int(line % 8), int(line % 72));
    h.flip_tag_bit(p.bank, p.set, p.way, int(line % 20));
  }
  h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
  h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK);
  TrafficRunner runner(h, mixes);
  runner.start(1500);
  uint64_t flips = 0;
  // a word is flipped once at most, so that two flips never meet in one word
  std::set<uint64_t> flipped;
  runner.every_cycle = [&] {
    if (h.env.cycle % 97 != 0) return;
    const uint64_t line = pool[h.env.rng() % pool.size()];
    const int way = int(h.env.rng() % uint64_t(ways)), word = int(h.env.rng() % 8);
    if (!flipped.insert((line << 8) | uint64_t(way * 8 + word)).second) return;
    h.flip_data_bit(h.model->bank_of(line), h.model->set_of(line), way, word, int(h.env.rng() % 72));
    flips++;
  };
  runner.run(2000000);
  const uint64_t patrol = uint64_t(h.build.sets_per_bank) * uint64_t(ways);
  h.run(patrol + 200);
  h.reg_write(SBK_CTRL_OFFSET, 0);
  h.quiesce();
  for (uint64_t line : quiet) {
    const Place p = place_of(h, line);
    std::string row = h.check_tag_row(p.bank, p.set);
    if (row.empty()) row = h.check_data_row(p.bank, p.set, p.way, h.model->way(p.bank, p.set, p.way).data);
    if (!row.empty()) h.env.fail("after a patrol under traffic: %s", row.c_str());
  }
  const uint32_t corrected = h.reg_read(SBK_ERR_CORR_CNT_OFFSET);
  printf("scrub under traffic: %zu injected in quiet lines, %" PRIu64 " in the pool, ERR_CORR_CNT %u\n",
         2 * quiet.size(), flips, corrected);
  if (corrected < 2 * quiet.size()) h.env.fail("ERR_CORR_CNT %u for %zu injected errors", corrected, 2 * quiet.size());
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 0, "scrub under traffic");
}

// single errors in tag entries and data words under random traffic, and double errors in lines
// that the ports only read, so that an invalidated entry loses no data
void ecc_traffic(Harness& h) {
  const int ways = h.build.num_ways;
  std::vector<uint64_t> pool = lines_in_sets(h, {20, 21, 22}, 0xA0, 5);
  // The read-only set lies outside the 4 KiB pages of the pool, so no pool burst reaches it. A
  // build whose sets do not fill a page takes a set of its own and keeps every burst in one line.
  const bool small = h.build.num_banks * h.build.sets_per_bank < 64;
  std::vector<uint64_t> readonly = lines_in_sets(h, {small ? h.build.sets_per_bank - 1 : 100}, 0xA8, 3);
  for (uint64_t line : readonly) h.errors.set_ecc_line(line);
  std::vector<TrafficMix> mixes(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    mixes[size_t(p)].lines = p == 4 ? readonly : pool;
    mixes[size_t(p)].write_share = p == 4 ? 0.0 : 0.5;
    mixes[size_t(p)].within_line = small;
  }
  TrafficRunner runner(h, mixes);
  runner.start(2500);
  uint64_t singles = 0, doubles = 0;
  // an entry or word is flipped once at most, so that single flips never add up to a double error
  std::set<uint64_t> flipped;
  runner.every_cycle = [&] {
    if (h.env.cycle % 151 != 0) return;
    const bool ro = h.env.rng() % 4 == 0;
    const std::vector<uint64_t>& from = ro ? readonly : pool;
    const uint64_t line = from[h.env.rng() % from.size()];
    const int bank = h.model->bank_of(line), set = h.model->set_of(line), way = int(h.env.rng() % uint64_t(ways));
    const bool tag = h.env.rng() & 1;
    const uint64_t key = (uint64_t(bank) << 20) | (uint64_t(set) << 12) | (uint64_t(way) << 4) | (tag ? 8 : 0);
    if (!flipped.insert(key).second) return;
    const int first = int(h.env.rng() % uint64_t(tag ? h.tag_entry_bits() : 72));
    const int word = int(h.env.rng() % 8);
    if (tag)
      h.flip_tag_bit(bank, set, way, first);
    else
      h.flip_data_bit(bank, set, way, word, first);
    if (ro && doubles < 6) {
      const int second = (first + 1 + int(h.env.rng() % 30)) % (tag ? h.tag_entry_bits() : 72);
      if (tag)
        h.flip_tag_bit(bank, set, way, second);
      else
        h.flip_data_bit(bank, set, way, word, second);
      doubles++;
    } else {
      singles++;
    }
  };
  runner.run(2000000);
  h.quiesce();
  h.run(32);
  const uint32_t irq = h.reg_read(SBK_IRQ_STATUS_OFFSET);
  printf("errors under traffic: %" PRIu64 " single and %" PRIu64 " double flips, ERR_CORR_CNT %u, ERR_UNCORR_CNT %u\n",
         singles, doubles, h.reg_read(SBK_ERR_CORR_CNT_OFFSET), h.reg_read(SBK_ERR_UNCORR_CNT_OFFSET));
  if (irq & (SBK_IRQ_STATUS_DN_ERR_MASK | SBK_IRQ_STATUS_FATAL_MASK | SBK_IRQ_STATUS_PART_ERR_MASK))
    h.env.fail("IRQ_STATUS 0x%x shows a downstream, fatal or partition error", irq);
  // every pool line read once more; a single flip left in a way must read corrected
  std::vector<TxnPtr> reads;
  for (size_t i = 0; i < pool.size(); i++) reads.push_back(h.make_read(int(i % 4), 3, 0, line_burst(pool[i])));
  run_concurrent(h, reads);
}

// DR-6: a single tag bit flips in a set whose four fills are pending at four MSHRs per bank
void dr6_tag_flip_fills_pending(Harness& h) {
  if (h.build.mshrs_per_bank != 4) h.env.fail("the test needs 4 MSHRs per bank");
  const int bank = h.build.num_banks > 2 ? 2 : 0, set = 80;
  const uint64_t resident = h.line_in(bank, set, 0xB0);
  h.exact_line_write(0, 1, 0, resident, ~0ull);
  const Place p = place_of(h, resident);
  h.mem->knobs.read_latency_min = h.mem->knobs.read_latency_max = 400;
  h.quiesce();
  const size_t mark = h.mem->log.size();
  std::vector<TxnPtr> txns;
  for (int t = 0; t < 4; t++) txns.push_back(h.make_read(t, 2, 0, line_burst(h.line_in(bank, set, 0xB1 + uint64_t(t)))));
  for (const TxnPtr& t : txns) h.issue(t);
  h.run_until([&] {
    int fills = 0;
    for (int t = 0; t < 4; t++) fills += fills_of(h, mark, h.line_in(bank, set, 0xB1 + uint64_t(t)));
    return fills == 4;
  }, 5000, "four fills out");
  h.flip_tag_bit(p.bank, p.set, p.way, 3);
  TxnPtr late = h.make_read(4, 3, 0, line_burst(h.line_in(bank, set, 0xB5)));
  TxnPtr hit = h.make_read(4, 4, 0, line_burst(resident));
  h.issue(late);
  h.issue(hit);
  txns.push_back(late);
  txns.push_back(hit);
  h.run_until([&] { return all_done(txns); }, 20000, "set drains");
  h.quiesce();
  const std::string row = h.check_tag_row(p.bank, p.set);
  if (!row.empty()) h.env.fail("tag entry not rewritten: %s", row.c_str());
  const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET);
  if ((info & SBK_ERR_INFO_TYPE_MASK) != SBK_ERR_INFO_TYPE_ECC_CORR_TAG || !(info & SBK_ERR_INFO_VALID_MASK))
    h.env.fail("ERR_INFO 0x%x, expected a corrected tag error", info);
  if (h.reg_read(SBK_ERR_CORR_CNT_OFFSET) == 0) h.env.fail("ERR_CORR_CNT is 0");
}

}  // namespace

SBK_TEST("top_array_map", array_map);
SBK_TEST("top_ecc_data", ecc_data);
SBK_TEST("top_ecc_tag", ecc_tag);
SBK_TEST("top_dr8_poison_round_trip", dr8_poison_round_trip);
SBK_TEST("top_tag_stuck", tag_stuck);
SBK_TEST("top_scrub_idle", scrub_idle);
SBK_TEST("top_scrub_traffic", scrub_traffic);
SBK_TEST("top_scrub_every_way", scrub_every_way);
SBK_TEST("top_scrub_every_way_interval8", scrub_every_way_interval8);
SBK_TEST("top_ecc_traffic", ecc_traffic);
SBK_TEST("top_dr6_tag_flip_fills_pending", dr6_tag_flip_fills_pending);

}  // namespace sbk
