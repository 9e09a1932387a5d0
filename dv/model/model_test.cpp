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
  // the proof build: bank [6], set [8:7], tag [39:9]
  ModelConfig proof;
  proof.num_banks = 2;
  proof.sets_per_bank = 4;
  proof.num_ways = 4;
  CacheModel m2(proof);
  CHECK(m2.bank_of(line) == 0);
  CHECK(m2.set_of(line) == 0);
  CHECK(m2.tag_of(line) == 0x55E6F789ull);
  CHECK(m2.set_of(0x12'3456'7890ull >> 6) == 1);
  CHECK(m2.line_at(1, 2, 0x55E6F789ull) == ((0x55E6F789ull << 3) | 0x5));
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

// partial tags from the table of the specification, and the sampled-set rule
static void test_partial_tag() {
  g_case = "partial tag";
  struct Row {
    uint64_t addr;
    int banks;
    uint64_t tag;
    uint16_t ptag;
  };
  const Row rows[] = {{0x12'3456'7890ull, 4, 0x123456, 0x3444},
                      {0x12'3456'7890ull, 2, 0x2468AC, 0x6888},
                      {0x12'3456'7890ull, 1, 0x48D159, 0xD111},
                      {0xFF'FFFF'FFC0ull, 4, 0xFFFFFF, 0xFF00}};
  for (const Row& r : rows) {
    ModelConfig c;
    c.num_banks = r.banks;
    CacheModel m(c);
    CHECK(m.tag_of(r.addr >> 6) == r.tag);
    CHECK(m.monitors().partial_tag(r.addr >> 6) == r.ptag);
  }
  const int steps[3][3] = {{16, 8, 4}, {32, 16, 8}, {64, 32, 16}};
  const int banks[3] = {1, 2, 4};
  const int sampled[3] = {16, 32, 64};
  for (int b = 0; b < 3; b++) {
    for (int k = 0; k < 3; k++) {
      ModelConfig c;
      c.num_banks = banks[b];
      c.umon_sampled_sets = sampled[k];
      UtilityMonitors u(c);
      int per_bank = 0;
      for (int set = 0; set < 256; set++) per_bank += u.sampled(set);
      CHECK(u.set_step() == steps[b][k]);
      CHECK(per_bank * banks[b] == sampled[k]);
    }
  }
  // fewer sets than sampled sets: all 8 sets of the proof build are sampled
  ModelConfig proof;
  proof.num_banks = 2;
  proof.sets_per_bank = 4;
  proof.umon_sampled_sets = 16;
  CacheModel m(proof);
  CHECK(m.tag_of(0x12'3456'7890ull >> 6) == 0x91A2B3Cull);
  CHECK(m.monitors().partial_tag(0x12'3456'7890ull >> 6) == 0x2226);
  CHECK(m.monitors().set_step() == 1);
  for (int set = 0; set < 4; set++) CHECK(m.monitors().sampled(set));
}

// directory hits by rank, misses, replacement of rank 15, slot rules
static void test_monitor_directory() {
  g_case = "monitor directory";
  ModelConfig c;
  CacheModel m(c);
  UtilityMonitors& u = m.monitors();
  m.umon_bind(0, true, 2);
  // bank 1, set 32 is sampled at 32 sampled sets over four banks; set 33 is not
  auto line = [&](uint64_t tag, int set = 32) { return m.line_at(1, set, tag); };
  CHECK(u.sampled(32) && !u.sampled(33) && u.sampled(0) && !u.sampled(16));
  CHECK(rd(m, line(0xA), 2).outcome == Outcome::kMiss);
  CHECK(u.counter(0, 16) == 1);
  rd(m, line(0xB), 2);
  CHECK(u.counter(0, 16) == 2);
  // A is at rank 1 behind B, so C2 counts
  rd(m, line(0xA), 2);
  CHECK(u.counter(0, 1) == 1);
  rd(m, line(0xA), 2);
  CHECK(u.counter(0, 0) == 1);
  // the directory outcome does not follow the cache: a write that hits counts too
  wr(m, line(0xB), 1, 0xFF, 2);
  CHECK(u.counter(0, 1) == 2);
  // fill the directory with 14 more tags: A is now at rank 15
  for (uint64_t t = 0x10; t < 0x1E; t++) rd(m, line(t), 2);
  CHECK(u.counter(0, 16) == 16);
  rd(m, line(0xA), 2);
  CHECK(u.counter(0, 15) == 1);
  // a 17th tag replaces the entry of rank 15, which is B
  rd(m, line(0x40), 2);
  CHECK(u.counter(0, 16) == 17);
  rd(m, line(0xB), 2);
  CHECK(u.counter(0, 16) == 18);
  // partial tags alias: tag 0x1_0001 folds to 0x0000 ^ ... = 0x0001 ^ 0x0001 = 0 like tag 0
  CHECK(u.partial_tag(line(0x10001)) == 0x0000 && u.partial_tag(line(0)) == 0x0000);
  rd(m, line(0), 2);
  const uint32_t c1 = u.counter(0, 0);
  rd(m, line(0x10001), 2);
  CHECK(u.counter(0, 0) == c1 + 1);
  // an unsampled set, an unbound partition and a partition error change nothing
  const UtilityMonitors::Counters before = u.counters();
  rd(m, line(0x77, 33), 2);
  rd(m, line(0x77), 3);
  m.read(0, 0, 16, line_burst(line(0x78)), false);
  CHECK(u.counters() == before);
  // the directory holds 16 distinct entries with ranks 0 to 15
  const UtilityMonitors::Directory& d = u.directory(0, 1, 32);
  uint32_t ranks = 0;
  for (const auto& e : d) ranks |= 1u << e.rank;
  CHECK(ranks == 0xFFFF);
  CHECK(d[0].valid);
}

static void test_monitor_slots() {
  g_case = "monitor slots";
  ModelConfig c;
  c.num_partitions = 8;
  CacheModel m(c);
  UtilityMonitors& u = m.monitors();
  auto line = [&](uint64_t tag) { return m.line_at(0, 64, tag); };
  // slots 1 and 3 on partition 4: only slot 1 counts
  m.umon_bind(3, true, 4);
  m.umon_bind(1, true, 4);
  m.umon_bind(5, false, 5);
  m.umon_bind(6, true, 9);
  rd(m, line(1), 4);
  rd(m, line(1), 4);
  CHECK(u.counter(1, 16) == 1 && u.counter(1, 0) == 1);
  CHECK(u.counter(3, 16) == 0 && u.counter(3, 0) == 0);
  rd(m, line(2), 5);
  for (int k = 0; k < 17; k++) CHECK(u.counter(5, k) == 0 && u.counter(6, k) == 0);
  CHECK(u.slot_for(4) == 1 && u.slot_for(5) == -1 && u.slot_for(9) == -1);
  // disabling slot 1 hands partition 4 to slot 3, whose directory is still empty
  m.umon_bind(1, false, 4);
  CHECK(u.counter(1, 16) == 0 && u.counter(1, 0) == 0);
  rd(m, line(1), 4);
  CHECK(u.counter(3, 16) == 1);
  // a bind clears counters and keeps the directory
  m.umon_bind(1, true, 4);
  rd(m, line(1), 4);
  CHECK(u.counter(1, 0) == 1 && u.counter(1, 16) == 0);
  // halving at the epoch end; the copy holds the values before it
  for (int i = 0; i < 4; i++) rd(m, line(1), 4);
  CHECK(u.counter(1, 0) == 5);
  m.epoch_end();
  CHECK(u.counter(1, 0) == 2);
  CHECK((m.error_log().irq_status >> CacheModel::kIrqEpoch) & 1);
  // saturation at 24 bits
  UtilityMonitors big(c);
  big.bind(0, true, 0);
  for (uint32_t i = 0; i < 0x1000005u; i++) big.observe(0, line(7));
  CHECK(big.counter(0, 0) == 0xFFFFFFu && big.counter(0, 16) == 1);
  const UtilityMonitors::Counters seen = big.epoch_end();
  CHECK(seen[0][0] == 0xFFFFFFu && big.counter(0, 0) == 0x7FFFFFu && big.counter(0, 16) == 0);
}

static AllocSnapshot two_full_masks() {
  AllocSnapshot s;
  s.active.fill(0xFFFF);
  s.bind_enable[0] = s.bind_enable[1] = true;
  s.bind_part[0] = 1;
  s.bind_part[1] = 2;
  s.part_auto = (1u << 1) | (1u << 2);
  return s;
}

// the search and the way assignment worked by hand
static void test_allocation() {
  g_case = "allocation";
  // the example of the specification: full masks, all-zero counters, 8 and 8
  AllocSnapshot s = two_full_masks();
  AllocResult r = allocate_ways(s, 16, 16);
  CHECK(r.commit && !r.error && r.ways == std::vector<int>({8, 8}));
  CHECK(r.masks[1] == 0x00FF && r.masks[2] == 0xFF00 && r.part_sel == 0x6);
  CHECK(r.masks[0] == 0xFFFF && r.masks[3] == 0xFFFF);

  // slot 0 on partition 3: C1 20, C2 10; slot 2 on partition 7: C3 90, C5 40; pool of 12
  // ways, partition 3 at least one.  Rounds: slot 2 takes 3 (90/3), slot 2 takes 2 (40/2),
  // slot 0 takes 1 (10), then five zero-utility ways go 0, 2, 0, 2, 0: counts 5 and 7.
  s = AllocSnapshot{};
  s.active.fill(0xFFFF);
  s.active[7] = 0x00F0;
  s.bind_enable[0] = s.bind_enable[2] = true;
  s.bind_part[0] = 3;
  s.bind_part[2] = 7;
  s.part_auto = (1u << 3) | (1u << 7);
  s.pool = 0x0FFF;
  s.min_ways[3] = 1;
  s.counts[0][0] = 20;
  s.counts[0][1] = 10;
  s.counts[2][2] = 90;
  s.counts[2][4] = 40;
  r = allocate_ways(s, 16, 16);
  CHECK(r.slots == std::vector<int>({0, 2}));
  CHECK(r.ways == std::vector<int>({5, 7}));
  CHECK(r.masks[3] == 0xF01F && r.masks[7] == 0x0FE0);

  // equal utility at two extents takes the smaller, equal winners take the lower slot, so
  // with equal flat curves slot 0 wins every round and takes the whole pool
  s = two_full_masks();
  for (int k = 0; k < 16; k++) s.counts[0][size_t(k)] = s.counts[1][size_t(k)] = 6;
  r = allocate_ways(s, 16, 16);
  CHECK(r.ways == std::vector<int>({16, 0}));
  CHECK(r.masks[1] == 0xFFFF && r.masks[2] == 0x0000);
  s.counts[1][0] = 7;
  s.counts[1][1] = 0;
  // slot 1 takes one way at 7; then slot 0 runs at 6 per way to 15 ways, because C2 of
  // slot 1 is 0 and the rest of its curve (6 per way from C3) ties with slot 0, which wins
  r = allocate_ways(s, 16, 16);
  CHECK(r.ways == std::vector<int>({15, 1}));
  CHECK(r.masks[1] == 0x7FFF && r.masks[2] == 0x8000);

  // DR-15: pinned way 15 goes to the first holder, and every pool way has one owner
  s = two_full_masks();
  s.pin = 0x8000;
  r = allocate_ways(s, 16, 16);
  CHECK(r.ways == std::vector<int>({9, 7}) && r.pinned[0] == 0x8000);
  CHECK(r.masks[1] == 0x80FF && r.masks[2] == 0x7F00);
  s.active[1] = 0x7FFF;
  r = allocate_ways(s, 16, 16);
  CHECK(r.ways == std::vector<int>({8, 8}) && r.pinned[1] == 0x8000);
  CHECK(r.masks[1] == 0x00FF && r.masks[2] == 0xFF00);
  // a pinned way that no participant holds leaves the pool
  s.active[2] = 0x7FFF;
  r = allocate_ways(s, 16, 16);
  CHECK(r.orphan_pins == 0x8000 && r.ways == std::vector<int>({8, 7}));
  CHECK(r.masks[1] == 0x00FF && r.masks[2] == 0x7F00);

  // minima over the pool: error, no mask changed
  s = two_full_masks();
  s.min_ways[1] = 9;
  s.min_ways[2] = 8;
  r = allocate_ways(s, 16, 16);
  CHECK(r.error && !r.commit && r.part_sel == 0);
  // ways outside the pool stay where they are
  s = two_full_masks();
  s.pool = 0x00F0;
  s.active[2] = 0x0F0F;
  r = allocate_ways(s, 16, 16);
  CHECK(r.masks[1] == 0xFF3F && r.masks[2] == 0x0FCF);
  // two slots on one partition: the lower takes part with its own counters, and a
  // partition at or above NUM_PARTITIONS or without AUTO does not
  s = two_full_masks();
  s.bind_enable[3] = true;
  s.bind_part[3] = 1;
  s.bind_enable[4] = true;
  s.bind_part[4] = 9;
  s.part_auto |= 1u << 9;
  s.bind_enable[5] = true;
  s.bind_part[5] = 4;
  s.counts[3][0] = 1000;
  r = allocate_ways(s, 16, 8);
  CHECK(r.slots == std::vector<int>({0, 1}) && r.ways == std::vector<int>({8, 8}));
  // no participant
  s.part_auto = 0;
  r = allocate_ways(s, 16, 16);
  CHECK(!r.commit && !r.error && r.slots.empty());
  // 8 ways: the pool is cut to the build
  s = two_full_masks();
  s.active.fill(0xFF);
  r = allocate_ways(s, 8, 16);
  CHECK(r.masks[1] == 0x0F && r.masks[2] == 0xF0);

  // engine inside the cache model: ALLOC_ERR set, then cleared by a commit
  ModelConfig c;
  CacheModel m(c);
  m.set_auto_alloc(true);
  m.umon_bind(0, true, 1);
  m.umon_bind(1, true, 2);
  m.set_part_auto(1, true);
  m.set_part_auto(2, true);
  m.set_min_ways(1, 9);
  m.set_min_ways(2, 8);
  m.epoch_end();
  CHECK(m.alloc_err() && m.active_mask(1) == 0xFFFF);
  // minima 9 and 0, then seven zero-utility ways alternate from slot 0: 13 and 3
  m.set_min_ways(2, 0);
  m.epoch_end();
  CHECK(!m.alloc_err() && m.active_mask(1) == 0x1FFF && m.active_mask(2) == 0xE000);
  CHECK(m.shadow_mask(1) == 0xFFFF);
}

// preload, relocation, failures and release
static void test_lock() {
  g_case = "lock";
  ModelConfig c;
  CacheModel m(c);
  m.write_shadow_mask(0, 0x0001);
  m.write_shadow_mask(1, 0x00F0);
  m.write_shadow_mask(2, 0x0003);
  m.commit_masks();
  const uint64_t x = set_line(m, 1), y = set_line(m, 2), z = set_line(m, 3);
  // partition 0 owns x dirty in way 0; a preload by 1 moves it to way 4
  wr(m, x, 0x33, 0xFF, 0);
  m.take_down_ops();
  CHECK(m.counters(0).occ == 1);
  CHECK(m.preload_line(1, x) == CacheModel::kRelocated);
  CHECK(m.find_way(x) == 4 && m.way(1, 5, 4).locked && m.way(1, 5, 4).dirty && m.way(1, 5, 4).owner == 1);
  CHECK(!m.way(1, 5, 0).valid && m.rank(1, 5, 4) == 0);
  CHECK(m.counters(0).occ == 0 && m.counters(1).occ == 1 && m.take_down_ops().empty());
  // partition 2 cannot lock it now
  CHECK(m.preload_line(2, x) == CacheModel::kLockedElsewhere && m.lock_fail_count() == 1);
  // a preload miss fills and locks in partition 2's lowest invalid way
  CHECK(m.preload(2, y << 6, (y << 6) + 63) == 0);
  CHECK(m.preload(2, z << 6, z << 6) == 0);
  CHECK(m.find_way(y) == 0 && m.find_way(z) == 1 && m.way(1, 5, 1).locked && m.way(1, 5, 0).owner == 2);
  auto ops = m.take_down_ops();
  CHECK(ops.size() == 2 && ops[0].kind == DownOp::kFill && ops[1].line == z);
  // both of partition 2's ways are locked: a port miss bypasses and a preload fails
  CHECK(rd(m, set_line(m, 9), 2).outcome == Outcome::kBypass);
  CHECK(m.preload(2, set_line(m, 10) << 6, set_line(m, 10) << 6) == 1);
  CHECK(m.find_way(set_line(m, 10)) < 0);
  // a hit in partition 2's own way by a line partition 1 does not own moves the owner
  m.write_shadow_mask(3, 0x0300);
  m.commit_masks();
  rd(m, set_line(m, 20), 3);
  CHECK(m.find_way(set_line(m, 20)) == 8 && m.counters(3).occ == 1);
  m.write_shadow_mask(1, 0x0100);
  m.commit_masks();
  CHECK(m.preload_line(1, set_line(m, 20)) == CacheModel::kLocked);
  CHECK(m.way(1, 5, 8).owner == 1 && m.counters(3).occ == 0 && m.counters(1).occ == 2);
  // release of 2: ways 0 and 1 to the oldest ranks in their old order, still valid
  const int r0 = m.rank(1, 5, 0), r1 = m.rank(1, 5, 1);
  m.release(2);
  CHECK(!m.way(1, 5, 0).locked && !m.way(1, 5, 1).locked && m.way(1, 5, 1).valid && m.way(1, 5, 0).owner == 2);
  CHECK(m.rank(1, 5, 0) == (r0 < r1 ? 14 : 15) && m.rank(1, 5, 1) == (r0 < r1 ? 15 : 14));
  CHECK(m.way(1, 5, 4).locked);
  // after the release partition 2 evicts its older released line
  const int older = r0 > r1 ? 0 : 1;
  CHECK(rd(m, set_line(m, 11), 2).way == older);
  // preload for a partition outside the build does nothing
  ModelConfig c8;
  c8.num_partitions = 8;
  CacheModel m8(c8);
  CHECK(m8.preload(9, 0, 0x3FF) == 0 && m8.counters(9).occ == 0);
  // and leaves LOCK_FAIL_CNT of the last preload alone
  m8.write_shadow_mask(0, 0);
  m8.commit_masks();
  CHECK(m8.preload(0, 0x1000, 0x1000) == 1);
  CHECK(m8.preload(9, 0, 0x3FF) == 1 && ((m8.error_log().irq_status >> CacheModel::kIrqLockDone) & 1));
  CHECK(m.check_invariants().empty());
}

// a write line request with every strobe clear is a write that changes no byte
static void test_zero_strobe() {
  g_case = "zero strobes";
  ModelConfig c;
  CacheModel m(c);
  const uint64_t x = set_line(m, 1), y = set_line(m, 2), z = set_line(m, 3), v = set_line(m, 4);
  const LineData x_mem = m.memory().line(x);

  // a miss fetches and installs the line dirty, and a clean writes the fetched data back
  LineResult r = wr(m, x, 0x5A, 0);
  CHECK(r.outcome == Outcome::kMiss && r.resp == kOkay && r.data == x_mem);
  CHECK(m.way(1, 5, r.way).dirty && m.way(1, 5, r.way).data == x_mem);
  auto ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kFill);
  m.maint_range(CacheModel::kClean, x << 6, (x << 6) + 63);
  ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kWriteBack && ops[0].strobe == ~0ull && ops[0].data == x_mem);
  CHECK(m.counters(0).wb == 1);

  // a hit on a clean line marks it dirty
  rd(m, y);
  m.take_down_ops();
  CHECK(!m.way(1, 5, m.find_way(y)).dirty);
  CHECK(wr(m, y, 0x11, 0).outcome == Outcome::kHit);
  CHECK(m.way(1, 5, m.find_way(y)).dirty && m.way(1, 5, m.find_way(y)).data == m.memory().line(y));

  // it clears the reservations of other pairs
  CHECK(rd(m, y, 0, 3, 7, true).resp == kExOkay);
  wr(m, y, 0x22, 0, 0, 1, 2);
  r = wr(m, y, 0x33, 0xF, 0, 3, 7, true);
  CHECK(r.outcome == Outcome::kExclFail && r.resp == kOkay);

  // with the mask empty at the lookup it goes downstream with no strobe and no fill
  m.write_shadow_mask(6, 0);
  m.commit_masks();
  m.take_down_ops();
  r = wr(m, z, 0x44, 0, 6);
  ops = m.take_down_ops();
  CHECK(r.outcome == Outcome::kBypass && r.resp == kOkay);
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kBypassWrite && ops[0].strobe == 0);

  // held installs take whole bursts
  auto burst_write = [&](uint64_t line, uint8_t value, uint64_t strobe, int part, int port, int id) {
    std::vector<std::array<uint8_t, 16>> data(4);
    std::vector<uint16_t> strobes(4);
    for (int n = 0; n < 4; n++) {
      data[size_t(n)].fill(value);
      strobes[size_t(n)] = uint16_t(strobe >> (16 * n));
    }
    return m.write(port, id, part, line_burst(line), false, data, strobes);
  };

  // a mask emptied while the fill is out: the fill pass installs nothing and sends the merged
  // writes as one write with no strobe, and the merged read sees memory's line
  m.write_shadow_mask(2, 0xFFFF);
  m.commit_masks();
  m.hold_installs();
  WriteResult w = burst_write(v, 0x66, 0, 2, 1, 4);
  CHECK(w.lines.size() == 1 && w.lines[0].outcome == Outcome::kMiss && w.bresp == kOkay);
  const ReadResult merged = m.read(2, 5, 0, line_burst(v), false);
  CHECK(merged.lines.size() == 1 && merged.lines[0].outcome == Outcome::kMiss &&
        merged.lines[0].data == m.memory().line(v));
  m.write_shadow_mask(2, 0);
  m.commit_masks();
  m.release_installs();
  ops = m.take_down_ops();
  CHECK(ops.size() == 2 && ops[0].kind == DownOp::kFill && ops[1].kind == DownOp::kBypassWrite &&
        ops[1].line == v && ops[1].strobe == 0);
  CHECK(m.find_way(v) < 0);

  // a merged write with some strobes set joins the same downstream write
  m.write_shadow_mask(2, 0xFFFF);
  m.commit_masks();
  const uint64_t u = set_line(m, 5);
  m.hold_installs();
  burst_write(u, 0x66, 0, 2, 1, 4);
  burst_write(u, 0x77, 0xF000, 2, 3, 4);
  m.write_shadow_mask(2, 0);
  m.commit_masks();
  m.release_installs();
  ops = m.take_down_ops();
  CHECK(ops.size() == 2 && ops[1].kind == DownOp::kBypassWrite && ops[1].strobe == 0xF000);
  CHECK(m.memory().byte((u << 6) + 13) == 0x77 && m.find_way(u) < 0);

  // a held read miss whose fill pass finds no way is answered and sends nothing downstream
  m.write_shadow_mask(2, 0xFFFF);
  m.commit_masks();
  const uint64_t t = set_line(m, 6);
  m.hold_installs();
  m.read(0, 1, 2, line_burst(t), false);
  m.write_shadow_mask(2, 0);
  m.commit_masks();
  m.release_installs();
  ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kFill && m.find_way(t) < 0);
  CHECK(m.check_invariants().empty());
}

static void test_maintenance() {
  g_case = "maintenance";
  ModelConfig c;
  CacheModel m(c);
  const uint64_t a = set_line(m, 1), b = set_line(m, 2), d = m.line_at(2, 9, 4);
  const LineData b_before = m.memory().line(b);
  wr(m, a, 0x11, 0xF, 3);
  wr(m, b, 0x22, 0xF0, 3);
  rd(m, d, 4);
  m.take_down_ops();
  CHECK(m.counters(3).occ == 2 && m.counters(4).occ == 1);
  // clean by range: a written back and kept, b outside the range
  m.maint_range(CacheModel::kClean, a << 6, (a << 6) + 63);
  auto ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].kind == DownOp::kWriteBack && ops[0].line == a);
  CHECK(m.find_way(a) >= 0 && !m.way(1, 5, m.find_way(a)).dirty && m.counters(3).wb == 1);
  CHECK(m.memory().byte(a << 6) == 0x11);
  m.maint_range(CacheModel::kClean, a << 6, (a << 6) + 63);
  CHECK(m.take_down_ops().empty());
  // an end below the start acts on nothing
  m.maint_range(CacheModel::kInvalidate, (b << 6) + 64, b << 6);
  CHECK(m.find_way(b) >= 0);
  // invalidate by set and way drops b's dirty data
  const int wb = m.find_way(b);
  m.maint_set_way(CacheModel::kInvalidate, 1, 5, wb);
  CHECK(m.find_way(b) < 0 && m.take_down_ops().empty() && m.counters(3).occ == 1 && m.counters(3).wb == 1);
  CHECK(m.memory().line(b) == b_before);
  // set and way outside the build: nothing
  ModelConfig c1;
  c1.num_banks = 1;
  c1.num_ways = 8;
  CacheModel m1(c1);
  rd(m1, 0x100, 0);
  m1.maint_set_way(CacheModel::kInvalidate, 1, 0, 0);
  m1.maint_set_way(CacheModel::kInvalidate, 0, 0, 8);
  CHECK(m1.counters(0).occ == 1);
  // clean-invalidate by partition: every line of partition 4, none of 3
  wr(m, d, 0x44, 0xF00, 4);
  m.take_down_ops();
  m.maint_partition(CacheModel::kCleanInvalidate, 4);
  ops = m.take_down_ops();
  CHECK(ops.size() == 1 && ops[0].line == d && m.find_way(d) < 0 && m.counters(4).wb == 1);
  CHECK(m.counters(4).occ == 0 && m.find_way(a) >= 0);
  // a locked line is invalidated and unlocked
  m.preload_line(3, a);
  CHECK(m.way(1, 5, m.find_way(a)).locked);
  m.maint_partition(CacheModel::kInvalidate, 3);
  CHECK(m.find_way(a) < 0 && m.counters(3).occ == 0);
  CHECK((m.error_log().irq_status >> CacheModel::kIrqMaintDone) & 1);
  CHECK(m.check_invariants().empty());
}

// HIT, MISS, WB and OCC per partition, and the error log fields
static void test_counters() {
  g_case = "counters";
  ModelConfig c;
  CacheModel m(c);
  m.write_shadow_mask(5, 0x0001);
  m.write_shadow_mask(6, 0x0000);
  m.commit_masks();
  const uint64_t a = set_line(m, 1), b = set_line(m, 2);
  wr(m, a, 1, 0xF, 5);
  rd(m, a, 5);
  rd(m, a, 6);
  // a failed exclusive write counts as a hit
  CHECK(wr(m, a, 2, 0xF, 6, 2, 7, true).outcome == Outcome::kExclFail);
  // a bypass write counts as a miss, a dirty eviction as a write-back of the owner
  wr(m, b, 3, 0xF, 6);
  rd(m, b, 5);
  CHECK(m.counters(5).hit == 1 && m.counters(5).miss == 2 && m.counters(5).wb == 1 && m.counters(5).occ == 1);
  CHECK(m.counters(6).hit == 2 && m.counters(6).miss == 1 && m.counters(6).occ == 0);
  m.clear_counters();
  CHECK(m.counters(5).hit == 0 && m.counters(5).miss == 0 && m.counters(5).wb == 0 && m.counters(5).occ == 1);
  // error log: the first event is captured with its bank and set, later ones counted
  CacheModel e(c);
  const uint64_t f = e.line_at(3, 0x41, 0x99);
  e.set_downstream([f](uint64_t line, bool write) { return (!write && line == f) ? kSlvErr : kOkay; });
  rd(e, f);
  rd(e, f);
  CHECK(e.error_log().info() == (0x80000000u | 6u | (3u << 8) | (0x41u << 12)));
  CHECK(e.error_log().addr_lo() == uint32_t(f << 6) && e.error_log().addr_hi() == uint32_t((f << 6) >> 32));
  CHECK(e.error_log().uncorr_count == 2 && e.counters(0).miss == 2);
  e.clear_errors();
  CHECK(e.error_log().info() == 0 && e.error_log().uncorr_count == 0 && (e.error_log().irq_status & 4));
  ModelConfig c12;
  c12.num_partitions = 12;
  CacheModel p(c12);
  p.read(0, 0, 12, burst_at_model(0x1234 << 6 | 0x18, 0, 2, kIncr), false);
  CHECK(p.error_log().info() == (0x80000000u | 8u | ((0x1234u & 3) << 8) | (((0x1234u >> 2) & 0xFF) << 12)));
  CHECK(p.error_log().addr_lo() == 0x1234u << 6);
  CHECK(p.error_log().uncorr_count == 0 && p.error_log().irq_status == 0x10 && p.counters(12).miss == 0);
}

static std::vector<uint64_t> lines_of_page(uint64_t page, std::initializer_list<int> index) {
  std::vector<uint64_t> v;
  for (int i : index) v.push_back(page * 64 + uint64_t(i));
  return v;
}

// stream training, lines sent and the throttle, worked from the rules by hand
static void test_prefetch() {
  g_case = "prefetch registers";
  PrefetchModel pf(8, 12);
  CHECK(pf.ctrl() == 0x04080201u && pf.enabled() && pf.reserve() == 2 && pf.high() == 8 && pf.low() == 4);
  CHECK(pf.cfg(0) == 0x400u && pf.cfg(11) == 0x400u && pf.cfg(12) == 0 && pf.max_level(0) == 0);
  pf.write_cfg(3, 0x77);
  CHECK(pf.cfg(3) == 0x77 && pf.min_level(3) == 4 && pf.max_level(3) == 4 && pf.level(3) == 4);
  CHECK(pf.level_reg(0) == 0x4000u && pf.level_reg(1) == 0);
  pf.write_cfg(3, 0x13);
  CHECK(pf.min_level(3) == 1 && pf.max_level(3) == 1 && pf.level(3) == 1);
  pf.write_cfg(12, 0x44);
  CHECK(pf.cfg(12) == 0 && pf.level(12) == 0 && pf.level_reg(1) == 0);
  pf.write_ctrl(0xFFFFFFFFu);
  CHECK(pf.ctrl() == 0x1F1F1F01u && pf.reserve() == 31 && pf.high() == 16 && pf.low() == 16);

  g_case = "prefetch stride 1 at level 4";
  PrefetchModel s(8, 16);
  s.write_cfg(0, 0x444);
  const uint64_t page = 0x1234;
  CHECK(!s.train(0, 0, page * 64 + 10).trigger);
  CHECK(!s.train(0, 0, page * 64 + 11).trigger);
  CHECK(!s.train(0, 0, page * 64 + 12).trigger);
  PrefetchModel::Training t = s.train(0, 0, page * 64 + 13);
  CHECK(t.trigger && t.sent == lines_of_page(page, {14, 15, 16, 17}));
  CHECK(s.train(0, 0, page * 64 + 14).sent == lines_of_page(page, {18, 19, 20, 21}));
  CHECK(s.train(0, 0, page * 64 + 15).sent == lines_of_page(page, {22, 23, 24, 25}));
  CHECK(s.train(0, 0, page * 64 + 16).sent == lines_of_page(page, {26, 27, 28, 29}));
  CHECK(s.train(0, 0, page * 64 + 17).sent == lines_of_page(page, {30, 31, 32, 33}));
  CHECK(s.train(0, 0, page * 64 + 18).sent == lines_of_page(page, {34, 35, 36, 37}));
  CHECK(s.train(0, 0, page * 64 + 19).sent == lines_of_page(page, {38}));
  CHECK(s.train(0, 0, page * 64 + 19).sent.empty() && s.triggers(0) == 8);
  for (int i = 20; i < 64; i++) s.train(0, 0, page * 64 + uint64_t(i));
  CHECK(s.entry(0, 0).furthest == 63 && s.entry(0, 0).confidence == 3);
  t = s.train(0, 0, (page + 1) * 64);
  CHECK(t.trigger && t.entry == 0 && t.sent == lines_of_page(page + 1, {1, 2, 3, 4}));
  CHECK(s.train(0, 0, (page + 1) * 64 + 1).sent == lines_of_page(page + 1, {5, 6, 7, 8}));
  CHECK(!s.train(1, 0, page * 64 + 5).trigger && !s.train(0, 1, (page + 1) * 64 + 2).trigger);

  g_case = "prefetch stride -1 and 3, other levels";
  PrefetchModel d(4, 16);
  d.write_cfg(0, 0x444);
  for (int i : {8, 7, 6}) CHECK(!d.train(2, 0, page * 64 + uint64_t(i)).trigger);
  CHECK(d.train(2, 0, page * 64 + 5).sent == lines_of_page(page, {4, 3, 2, 1}));
  CHECK(d.train(2, 0, page * 64 + 4).sent == lines_of_page(page, {0}));
  for (int i : {3, 2, 1}) CHECK(d.train(2, 0, page * 64 + uint64_t(i)).sent.empty());
  t = d.train(2, 0, page * 64);
  CHECK(t.trigger && t.sent.empty());
  t = d.train(2, 0, (page - 1) * 64 + 63);
  CHECK(t.trigger && t.sent == lines_of_page(page - 1, {62, 61, 60, 59}));
  d.write_cfg(1, 0x011);
  for (int i : {0, 3, 6}) CHECK(!d.train(3, 1, page * 64 + uint64_t(i)).trigger);
  CHECK(d.train(3, 1, page * 64 + 9).sent == lines_of_page(page, {12}));
  CHECK(d.train(3, 1, page * 64 + 12).sent == lines_of_page(page, {15}));
  d.write_cfg(1, 0x033);
  CHECK(d.train(3, 1, page * 64 + 15).sent == lines_of_page(page, {18, 21}));
  d.write_cfg(1, 0x000);
  t = d.train(3, 1, page * 64 + 18);
  CHECK(t.trigger && t.sent.empty() && d.triggers(1) == 4);

  g_case = "prefetch entries and takeover";
  PrefetchModel e(4, 16);
  e.write_cfg(0, 0x040);
  for (int n = 0; n < 5; n++) e.train(0, 0, uint64_t(0x100 + n) * 64);
  CHECK(e.entry(0, 0).page == 0x104 && e.entry(0, 1).page == 0x101 && e.entry(0, 3).page == 0x103);
  e.train(0, 0, 0x101 * 64 + 45);
  e.train(0, 0, 0x200 * 64);
  CHECK(e.entry(0, 2).page == 0x200 && e.entry(0, 1).page == 0x101 && e.entry(0, 1).stride == 45);
  e.train(0, 0, 0x101 * 64 + 50);
  CHECK(e.entry(0, 1).stride == 5 && e.entry(0, 1).confidence == 0 && e.entry(0, 1).furthest == 50);
  t = e.train(0, 0, 0x101 * 64 + 55);
  CHECK(!t.trigger && e.entry(0, 1).confidence == 1);
  e.train(0, 0, 0x101 * 64 + 60);
  CHECK(e.entry(0, 1).confidence == 2 && e.triggers(0) == 1);
  t = e.train(0, 0, 0x102 * 64 + 1);
  CHECK(t.trigger && t.entry == 1 && e.entry(0, 1).page == 0x102 && e.entry(0, 1).confidence == 3);
  e.write_ctrl(0x04080200u);
  t = e.train(0, 0, 0x102 * 64 + 11);
  CHECK(!t.trigger && e.entry(0, 1).last == 1 && e.triggers(0) == 2);

  g_case = "prefetch throttle rules";
  CHECK(PrefetchModel::next_level(0, 15, 0, 0, 8, 4) == 0);
  CHECK(PrefetchModel::next_level(0, 16, 0, 0, 8, 4) == 1);
  CHECK(PrefetchModel::next_level(2, 15, 100, 100, 8, 4) == 1);
  CHECK(PrefetchModel::next_level(2, 100, 100, 24, 8, 4) == 1);
  CHECK(PrefetchModel::next_level(2, 100, 100, 25, 8, 4) == 2);
  CHECK(PrefetchModel::next_level(2, 100, 100, 50, 8, 4) == 3);
  CHECK(PrefetchModel::next_level(4, 100, 100, 100, 8, 4) == 4);
  CHECK(PrefetchModel::next_level(3, 100, 15, 15, 8, 4) == 3);
  CHECK(PrefetchModel::next_level(1, 16, 0, 0, 8, 4) == 1);
  PrefetchModel th(8, 16);
  th.write_cfg(5, 0x031);
  CHECK(th.level(5) == 1);
  for (int n = 0; n < 30; n++) th.train(1, 5, 0x300 * 64 + uint64_t(n));
  CHECK(th.triggers(5) == 16);
  std::array<uint32_t, 16> issued{}, useful{};
  issued[5] = 40;
  useful[5] = 40;
  th.epoch_end(issued, useful);
  CHECK(th.level(5) == 2 && th.triggers(5) == 0);
  th.epoch_end(issued, useful);
  CHECK(th.level(5) == 1);
  th.epoch_end(issued, useful);
  CHECK(th.level(5) == 1);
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
  test_partial_tag();
  test_monitor_directory();
  test_monitor_slots();
  test_allocation();
  test_lock();
  test_zero_strobe();
  test_maintenance();
  test_counters();
  test_prefetch();
  printf("model unit checks: %d run\n", g_checks);
  printf("%d passed, %d failed\n", g_checks - g_fails, g_fails);
  return g_fails ? 1 : 0;
}
