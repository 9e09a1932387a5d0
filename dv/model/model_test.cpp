#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "sbk_model.h"

using namespace sbk;

static int g_checks = 0;
static int g_fails = 0;
static const char* g_case = "";

#define CHECK(cond)                                                              \
  do {                                                                           \
    g_checks++;                                                                  \
    if (!(cond)) {                                                               \
      g_fails++;                                                                 \
      printf("  FAIL %s line %d: %s\n", g_case, __LINE__, #cond);                \
    }                                                                            \
  } while (0)

static AxiBurst burst_at_model(uint64_t addr, int len, int size, int type) {
  AxiBurst b;
  b.addr = addr;
  b.len = len;
  b.size = size;
  b.burst = type;
  return b;
}

static AxiBurst line_burst(uint64_t line) {
  AxiBurst b;
  b.addr = line << 6;
  b.len = 3;
  b.size = 4;
  b.burst = kIncr;
  return b;
}

static LineResult rd(CacheModel& m, uint64_t line, int part = 0, int port = 0, int id = 0, bool excl = false) {
  LineRequest q;
  q.port = port;
  q.id = id;
  q.partition = part;
  q.line = line;
  q.exclusive = excl;
  return m.access_line(q);
}

static LineResult wr(CacheModel& m, uint64_t line, uint8_t value, uint64_t strobe, int part = 0, int port = 0,
                     int id = 0, bool excl = false) {
  LineRequest q;
  q.port = port;
  q.id = id;
  q.partition = part;
  q.line = line;
  q.write = true;
  q.exclusive = excl;
  q.strobe = strobe;
  q.data.fill(value);
  return m.access_line(q);
}

// bursts against the protocol's address rules
static void test_bursts() {
  g_case = "bursts";
  AxiBurst b;
  b.addr = 0x1003;
  b.len = 3;
  b.size = 2;
  b.burst = kIncr;
  auto beats = b.expand();
  CHECK(beats[0].addr == 0x1003 && beats[0].lane_lo == 3 && beats[0].lane_hi == 3);
  CHECK(beats[1].addr == 0x1004 && beats[1].lane_lo == 4 && beats[1].lane_hi == 7);
  CHECK(beats[3].addr == 0x100C && beats[3].lane_lo == 12 && beats[3].lane_hi == 15);

  b.addr = 0x2038;
  b.len = 7;
  b.size = 3;
  b.burst = kWrap;
  beats = b.expand();
  const uint64_t want[8] = {0x2038, 0x2000, 0x2008, 0x2010, 0x2018, 0x2020, 0x2028, 0x2030};
  for (int i = 0; i < 8; i++) CHECK(beats[i].addr == want[i]);
  CHECK(beats[0].lane_lo == 8 && beats[0].lane_hi == 15);
  CHECK(b.line_requests().size() == 1);
  CHECK(b.line_requests()[0].first_beat == 0 && b.line_requests()[0].last_beat == 7);
  CHECK(b.within_one_line());

  b.addr = 0x3030;
  b.len = 15;
  b.size = 4;
  b.burst = kWrap;
  // a wide wrap that starts inside a line returns to it, within its first line request
  auto lines = b.line_requests();
  CHECK(lines.size() == 4);
  if (lines.size() == 4) {
    CHECK(lines[0].line == (0x3000 >> 6) && lines[0].first_beat == 0 && lines[0].last_beat == 15);
    CHECK(lines[1].line == (0x3040 >> 6) && lines[1].first_beat == 1 && lines[1].last_beat == 4);
    CHECK(lines[3].line == (0x30C0 >> 6) && lines[3].first_beat == 9 && lines[3].last_beat == 12);
  }
  b.addr = 0x3000;
  CHECK(b.line_requests().size() == 4);

  b.addr = 0x4005;
  b.len = 2;
  b.size = 1;
  b.burst = kFixed;
  beats = b.expand();
  CHECK(beats.size() == 3 && beats[2].addr == 0x4005 && beats[2].lane_lo == 5 && beats[2].lane_hi == 5);
  CHECK(b.line_requests().size() == 3);

  b.addr = 0x0FF0;
  b.len = 1;
  b.size = 4;
  b.burst = kIncr;
  CHECK(!b.legal());
  b.len = 0;
  CHECK(b.legal());
  b.addr = 0x1000;
  b.len = 2;
  b.burst = kWrap;
  CHECK(!b.legal());
  b.addr = 0x1004;
  b.len = 3;
  b.size = 3;
  CHECK(!b.legal());

  b.addr = 0x5038;
  b.len = 1;
  b.size = 4;
  b.burst = kIncr;
  CHECK(!b.within_one_line());
  CHECK(b.line_requests().size() == 2);
}

static void test_address_split() {
  g_case = "address split";
  ModelConfig c;
  CacheModel m(c);
  const uint64_t addr = 0xAB'CDEF'1234ull;
  const uint64_t line = addr >> 6;
  CHECK(m.bank_of(line) == int((addr >> 6) & 3));
  CHECK(m.set_of(line) == int((addr >> 8) & 255));
  CHECK(m.tag_of(line) == (addr >> 16));
  CHECK(m.line_at(m.bank_of(line), m.set_of(line), m.tag_of(line)) == line);
  ModelConfig one;
  one.num_banks = 1;
  CacheModel m1(one);
  CHECK(m1.bank_of(line) == 0);
  CHECK(m1.set_of(line) == int((addr >> 6) & 255));
  CHECK(m1.tag_of(line) == (addr >> 14));
}

// lines of one set of bank 1, tags 1, 2, ...
static uint64_t set_line(const CacheModel& m, uint64_t tag) { return m.line_at(1, 5, tag); }

static void test_lru_victims() {
  g_case = "lru victims";
  ModelConfig c;
  CacheModel m(c);
  for (int t = 0; t < 16; t++) {
    LineResult r = rd(m, set_line(m, 1 + t));
    CHECK(r.outcome == Outcome::kMiss && r.way == t);
  }
  // touch ways 0 and 5 so way 1 is the oldest
  CHECK(rd(m, set_line(m, 1)).outcome == Outcome::kHit);
  CHECK(rd(m, set_line(m, 6)).outcome == Outcome::kHit);
  LineResult r = rd(m, set_line(m, 100));
  CHECK(r.outcome == Outcome::kMiss && r.way == 1);
  r = rd(m, set_line(m, 101));
  CHECK(r.outcome == Outcome::kMiss && r.way == 2);
  // line with tag 2 was evicted
  r = rd(m, set_line(m, 2));
  CHECK(r.outcome == Outcome::kMiss && r.way == 3);
  // ranks after the sequence: way 3 newest, then 2, 1, 5, 0, 15 ...
  CHECK(m.rank(1, 5, 3) == 0 && m.rank(1, 5, 2) == 1 && m.rank(1, 5, 1) == 2);
  CHECK(m.rank(1, 5, 5) == 3 && m.rank(1, 5, 0) == 4 && m.rank(1, 5, 15) == 5);
  CHECK(m.rank(1, 5, 4) == 15);
  CHECK(m.check_invariants().empty());
}

// independent LRU from timestamps, against the rank model
static void test_lru_random() {
  g_case = "lru random";
  ModelConfig c;
  c.num_ways = 12;
  CacheModel m(c);
  std::mt19937_64 rng(7);
  std::vector<long> stamp(12, -1);
  std::vector<uint64_t> tag_in(12, 0);
  int errors = 0;
  for (long step = 0; step < 20000; step++) {
    const uint64_t tag = 1 + rng() % 20;
    int hit = -1;
    for (int w = 0; w < 12; w++)
      if (stamp[w] >= 0 && tag_in[w] == tag) hit = w;
    int expect = hit;
    if (hit < 0) {
      for (int w = 0; w < 12 && expect < 0; w++)
        if (stamp[w] < 0) expect = w;
      if (expect < 0) {
        expect = 0;
        for (int w = 1; w < 12; w++)
          if (stamp[w] < stamp[expect]) expect = w;
      }
    }
    LineResult r = rd(m, set_line(m, tag));
    if (r.way != expect || (r.outcome == Outcome::kHit) != (hit >= 0)) errors++;
    stamp[expect] = step;
    tag_in[expect] = tag;
  }
  CHECK(errors == 0);
  CHECK(m.check_invariants().empty());
}

static void test_masks() {
  g_case = "masks";
  ModelConfig c;
  CacheModel m(c);
  m.write_shadow_mask(3, 0x00F0);
  CHECK(m.active_mask(3) == 0xFFFF);
  m.commit_masks();
  CHECK(m.active_mask(3) == 0x00F0);
  for (int t = 0; t < 4; t++) CHECK(rd(m, set_line(m, 10 + t), 3).way == 4 + t);
  CHECK(rd(m, set_line(m, 11), 3).outcome == Outcome::kHit);
  LineResult r = rd(m, set_line(m, 20), 3);
  CHECK(r.way == 4);
  // partition 0 fills the lowest invalid way of its full mask
  CHECK(rd(m, set_line(m, 30), 0).way == 0);
  // a line in another partition's way still hits after the masks change
  m.write_shadow_mask(3, 0x0F00);
  m.write_shadow_mask(0, 0x00FF);
  m.commit_masks();
  r = rd(m, set_line(m, 20), 0);
  CHECK(r.outcome == Outcome::kHit && r.way == 4);
  r = rd(m, set_line(m, 30), 3);
  CHECK(r.outcome == Outcome::kHit && r.way == 0);
  CHECK(rd(m, set_line(m, 40), 3).way == 8);
  // empty mask bypasses: a read miss installs nothing and misses again
  m.write_shadow_mask(5, 0);
  m.commit_masks();
  r = rd(m, set_line(m, 50), 5);
  CHECK(r.outcome == Outcome::kBypass && r.resp == kOkay);
  CHECK(r.data == m.memory().line(set_line(m, 50)));
  CHECK(rd(m, set_line(m, 50), 5).outcome == Outcome::kBypass);
  CHECK(m.find_way(set_line(m, 50)) < 0);
  auto ops = m.take_down_ops();
  int fills = 0;
  for (auto& op : ops) fills += op.kind == DownOp::kFill && op.line == set_line(m, 50);
  CHECK(fills == 2);
  // empty mask write miss goes downstream with its strobes and no fill
  r = wr(m, set_line(m, 51), 0x5A, 0xF0, 5);
  ops = m.take_down_ops();
  CHECK(r.outcome == Outcome::kBypass && ops.size() == 1 && ops[0].kind == DownOp::kBypassWrite &&
        ops[0].strobe == 0xF0);
  CHECK(m.memory().byte((set_line(m, 51) << 6) + 4) == 0x5A);
  // narrow mask at build with 8 ways
  ModelConfig c8;
  c8.num_ways = 8;
  CacheModel m8(c8);
  CHECK(m8.active_mask(0) == 0xFF);
  m8.write_shadow_mask(1, 0xFFFF);
  CHECK(m8.shadow_mask(1) == 0xFF);
  CHECK(m.check_invariants().empty());
}

static void test_locked() {
  g_case = "locked";
  ModelConfig c;
  CacheModel m(c);
  m.write_shadow_mask(2, 0x0003);
  m.commit_masks();
  CHECK(rd(m, set_line(m, 1), 2).way == 0);
  CHECK(rd(m, set_line(m, 2), 2).way == 1);
  m.set_locked(set_line(m, 1), true);
  // way 0 is older but locked, so way 1 goes
  CHECK(rd(m, set_line(m, 3), 2).way == 1);
  CHECK(rd(m, set_line(m, 4), 2).way == 1);
  m.set_locked(set_line(m, 4), true);
  LineResult r = rd(m, set_line(m, 5), 2);
  CHECK(r.outcome == Outcome::kBypass);
  CHECK(m.find_way(set_line(m, 1)) == 0 && m.find_way(set_line(m, 4)) == 1);
  CHECK(m.check_invariants().empty());
}

static void test_dirty_writeback() {
  g_case = "write-back";
  ModelConfig c;
  c.num_ways = 8;
  CacheModel m(c);
  m.write_shadow_mask(0, 0x01);
  m.commit_masks();
  const uint64_t a = set_line(m, 1), b = set_line(m, 2);
  const LineData before = m.memory().line(a);
  LineResult r = wr(m, a, 0x77, 0x0000'0000'0000'FF00ull);
  CHECK(r.outcome == Outcome::kMiss && r.way == 0);
  auto ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kFill && ops[0].line == a);
  CHECK(m.memory().line(a) == before);
  r = rd(m, b);
  ops = m.take_down_ops();
  CHECK(ops.size() == 2 && ops[0].kind == DownOp::kFill && ops[1].kind == DownOp::kWriteBack);
  if (ops.size() == 2) {
    LineData want = before;
    for (int i = 8; i < 16; i++) want[i] = 0x77;
    CHECK(ops[1].line == a && ops[1].data == want && ops[1].strobe == ~0ull);
  }
  CHECK(m.memory().byte((a << 6) + 9) == 0x77);
  // clean victim leaves no write-back
  rd(m, a);
  ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kFill);
  // full-line write miss needs no fill
  r = wr(m, set_line(m, 3), 0x11, ~0ull);
  ops = m.take_down_ops();
  CHECK(r.outcome == Outcome::kMiss && ops.empty());
  r = rd(m, set_line(m, 3));
  CHECK(r.outcome == Outcome::kHit && r.data[63] == 0x11);
}

static void test_exclusive() {
  g_case = "exclusive";
  ModelConfig c;
  CacheModel m(c);
  const uint64_t x = set_line(m, 1), y = set_line(m, 2);
  CHECK(rd(m, x, 0, 1, 3, true).resp == kExOkay);
  LineResult r = wr(m, x, 0x42, 0xF, 0, 1, 3, true);
  CHECK(r.resp == kExOkay && r.performed);
  // reservation was cleared by the successful write
  r = wr(m, x, 0x43, 0xF, 0, 1, 3, true);
  CHECK(r.resp == kOkay && !r.performed && r.outcome == Outcome::kExclFail);
  CHECK(rd(m, x).data[0] == 0x42);
  // a normal write by another pair clears the reservation
  rd(m, x, 0, 1, 3, true);
  wr(m, x, 0x50, 0x1, 0, 2, 3);
  CHECK(wr(m, x, 0x44, 0xF, 0, 1, 3, true).resp == kOkay);
  // a pair's own normal write leaves its reservation
  rd(m, x, 0, 1, 3, true);
  wr(m, x, 0x51, 0x1, 0, 1, 3);
  CHECK(wr(m, x, 0x45, 0xF, 0, 1, 3, true).resp == kExOkay);
  // a new exclusive read of the pair replaces its old reservation
  rd(m, x, 0, 1, 4, true);
  rd(m, y, 0, 1, 4, true);
  CHECK(wr(m, x, 0x46, 0xF, 0, 1, 4, true).resp == kOkay);
  CHECK(wr(m, y, 0x46, 0xF, 0, 1, 4, true).resp == kExOkay);
  // same ID on another port is another pair
  rd(m, x, 0, 0, 4, true);
  CHECK(wr(m, x, 0x47, 0xF, 0, 2, 4, true).resp == kOkay);
  CHECK(wr(m, x, 0x47, 0xF, 0, 0, 4, true).resp == kExOkay);
  // eviction keeps the reservation
  m.write_shadow_mask(0, 0x1);
  m.commit_masks();
  const uint64_t z = set_line(m, 7);
  CHECK(rd(m, z, 0, 3, 9, true).resp == kExOkay);
  CHECK(rd(m, set_line(m, 8), 0).outcome == Outcome::kMiss);
  CHECK(m.find_way(z) < 0);
  r = wr(m, z, 0x99, 0xFF, 0, 3, 9, true);
  CHECK(r.resp == kExOkay && r.outcome == Outcome::kMiss && m.find_way(z) == 0);
  // sixteen reservations, the oldest is replaced
  ExclusiveMonitor mon;
  mon.reset();
  for (int i = 0; i < 16; i++) mon.set(i % 5, i, 100 + i);
  CHECK(mon.valid_count() == 16);
  mon.set(0, 15, 300);
  CHECK(mon.valid_count() == 16 && !mon.holds(0, 15, 115) && mon.holds(0, 15, 300));
  mon.set(0, 20, 400);
  CHECK(!mon.holds(0, 0, 100) && mon.holds(1, 1, 101) && mon.holds(0, 20, 400));
  mon.set(2, 21, 401);
  CHECK(!mon.holds(1, 1, 101) && mon.holds(2, 2, 102) && mon.valid_count() == 16);
}

static void test_bursts_in_model() {
  g_case = "burst model";
  ModelConfig c;
  CacheModel m(c);
  // partition out of range
  CacheModel m8([] {
    ModelConfig k;
    k.num_partitions = 8;
    return k;
  }());
  AxiBurst b = line_burst(0x100);
  ReadResult rr = m8.read(0, 1, 8, b, false);
  CHECK(rr.beat_resp.size() == 4);
  for (int resp : rr.beat_resp) CHECK(resp == kSlvErr);
  for (auto& d : rr.beat_data) CHECK(d == (std::array<uint8_t, 16>{}));
  CHECK(m8.take_down_ops().empty() && m8.error_log().type == CacheModel::kErrPart);
  CHECK(m8.read(0, 1, 7, b, false).beat_resp[0] == kOkay);

  // narrow unaligned write then an exclusive read spanning two lines
  AxiBurst w;
  w.addr = 0x2003A;
  w.len = 4;
  w.size = 2;
  w.burst = kIncr;
  std::vector<std::array<uint8_t, 16>> data(5);
  std::vector<uint16_t> strb(5, 0xFFFF);
  for (int n = 0; n < 5; n++) data[n].fill(uint8_t(0xA0 + n));
  WriteResult wres = m.write(1, 2, 0, w, false, data, strb);
  CHECK(wres.bresp == kOkay && wres.lines.size() == 2);
  AxiBurst r;
  r.addr = 0x20038;
  r.len = 1;
  r.size = 4;
  r.burst = kIncr;
  rr = m.read(1, 2, 0, r, true);
  CHECK(rr.beat_resp[0] == kOkay && rr.beat_resp[1] == kOkay);
  CHECK(rr.beat_data[0][10] == 0xA0 && rr.beat_data[0][11] == 0xA0 && rr.beat_data[0][12] == 0xA1);
  CHECK(rr.beat_data[0][15] == 0xA1 && rr.beat_data[1][0] == 0xA2 && rr.beat_data[1][3] == 0xA2);
  CHECK(rr.beat_data[1][4] == 0xA3 && rr.beat_data[1][8] == 0xA4 && rr.beat_data[1][11] == 0xA4);
  CHECK(rr.beat_data[1][12] == m.memory().byte(0x2004C));
  CHECK(rr.beat_data[0][0] == m.memory().byte(0x20030) && rr.beat_data[0][7] == m.memory().byte(0x20037));
  CHECK(rr.beat_data[0][9] == m.memory().byte(0x20039));

  // exclusive within a line
  r.addr = 0x20040;
  r.len = 3;
  rr = m.read(1, 2, 0, r, true);
  for (int resp : rr.beat_resp) CHECK(resp == kExOkay);
  std::vector<std::array<uint8_t, 16>> d4(4);
  std::vector<uint16_t> s4(4, 0x00FF);
  wres = m.write(1, 2, 0, r, true, d4, s4);
  CHECK(wres.bresp == kExOkay);
  wres = m.write(1, 2, 0, r, true, d4, s4);
  CHECK(wres.bresp == kOkay);

  // fixed burst: the last beat wins
  AxiBurst f;
  f.addr = 0x30010;
  f.len = 2;
  f.size = 0;
  f.burst = kFixed;
  std::vector<std::array<uint8_t, 16>> fd(3);
  std::vector<uint16_t> fs(3, 0x0001);
  for (int n = 0; n < 3; n++) fd[n].fill(uint8_t(n + 1));
  wres = m.write(0, 0, 0, f, false, fd, fs);
  CHECK(wres.lines.size() == 3 && m.find_way(0x30010 >> 6) >= 0);
  rr = m.read(0, 0, 0, line_burst(0x30000 >> 6), false);
  CHECK(rr.beat_data[1][0] == 3);
  // a narrow read still carries the whole 16-byte chunk on every lane
  rr = m.read(0, 0, 0, burst_at_model(0x30013, 0, 0, kIncr), false);
  CHECK(rr.beat_data[0][0] == 3 && rr.beat_data[0][15] == m.memory().line(0x30000 >> 6)[31]);

  // fill error
  CacheModel e(c);
  e.set_downstream([](uint64_t line, bool write) { return (!write && line == 0x777) ? kSlvErr : kOkay; });
  rr = e.read(0, 0, 0, line_burst(0x777), false);
  for (int resp : rr.beat_resp) CHECK(resp == kSlvErr);
  CHECK(e.find_way(0x777) < 0 && e.error_log().type == CacheModel::kErrDnFill);
  wres = e.write(0, 0, 0, line_burst(0x777), false, d4, s4);
  CHECK(wres.bresp == kSlvErr && e.find_way(0x777) < 0);
  std::vector<uint16_t> full(4, 0xFFFF);
  wres = e.write(0, 0, 0, line_burst(0x777), false, d4, full);
  CHECK(wres.bresp == kOkay && e.find_way(0x777) >= 0);
  CHECK(e.read(0, 0, 0, line_burst(0x777), false).beat_resp[3] == kOkay);
}

int main() {
  test_bursts();
  test_address_split();
  test_lru_victims();
  test_lru_random();
  test_masks();
  test_locked();
  test_dirty_writeback();
  test_exclusive();
  test_bursts_in_model();
  printf("model unit checks: %d run\n", g_checks);
  printf("%d passed, %d failed\n", g_checks - g_fails, g_fails);
  return g_fails ? 1 : 0;
}
