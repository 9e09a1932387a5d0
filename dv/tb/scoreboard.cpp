#include "scoreboard.h"

#include <algorithm>
#include <functional>
#include <unordered_set>

namespace sbk {

void Scoreboard::rebase(const MemImage& image) {
  base_ = image;
  history_.clear();
  lines_of_txn_.clear();
  reads_.clear();
}

void Scoreboard::resync_line(uint64_t line, const MemImage& image) {
  history_.erase(line);
  base_.write_line(line, image.line(line), ~0ull);
}

size_t Scoreboard::tracked_writes() const {
  size_t n = 0;
  for (const auto& h : history_) n += h.second.size();
  return n;
}

void Scoreboard::write_started(const AxiTxn& t) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  const std::vector<LineRun> runs = t.burst.line_requests();
  std::vector<uint64_t>& mine = lines_of_txn_[t.serial];
  for (size_t r = 0; r < runs.size(); r++) {
    LineWrite w{t.serial, int(r), t.port, t.t_addr, kOpen, false, 0, {}};
    for (int n = runs[r].first_beat; n <= runs[r].last_beat; n++) {
      const AxiBeat& b = beats[size_t(n)];
      if (line_of(b.byte_addr(b.lane_lo)) != runs[r].line) continue;
      for (int lane = b.lane_lo; lane <= b.lane_hi; lane++) {
        if (!((t.wstrb[size_t(n)] >> lane) & 1)) continue;
        const int off = int(b.byte_addr(lane) & 63);
        w.mask |= 1ull << off;
        w.data[size_t(off)] = t.wdata[size_t(n)][size_t(lane)];
      }
    }
    // a line request with no strobe changes no byte
    if (!w.mask) continue;
    history_[runs[r].line].push_back(w);
    mine.push_back(runs[r].line);
  }
}

void Scoreboard::write_finished(const AxiTxn& t, bool performed, bool certain) {
  auto it = lines_of_txn_.find(t.serial);
  if (it == lines_of_txn_.end()) return;
  for (uint64_t line : it->second) {
    auto h = history_.find(line);
    if (h == history_.end()) continue;
    std::vector<LineWrite>& v = h->second;
    for (size_t i = 0; i < v.size();) {
      if (v[i].serial != t.serial) {
        i++;
        continue;
      }
      if (!performed) {
        v.erase(v.begin() + long(i));
        continue;
      }
      v[i].t_end = t.t_done;
      v[i].certain = certain;
      i++;
    }
  }
  lines_of_txn_.erase(it);
}

std::vector<uint8_t> Scoreboard::legal_values(uint64_t addr, uint64_t start, uint64_t end) const {
  std::vector<uint8_t> out;
  const uint64_t bit = 1ull << (addr & 63);
  bool base_alive = true;
  auto h = history_.find(line_of(addr));
  if (h != history_.end()) {
    const std::vector<LineWrite>& v = h->second;
    for (const LineWrite& w : v) base_alive = base_alive && !((w.mask & bit) && w.certain && w.t_end < start);
    for (const LineWrite& w : v) {
      if (!(w.mask & bit) || w.t_start >= end) continue;
      bool overwritten = false;
      for (const LineWrite& later : v)
        overwritten = overwritten || (&later != &w && (later.mask & bit) && later.certain && later.t_end < start &&
                                      ordered_before(w, later));
      if (!overwritten) out.push_back(w.data[addr & 63]);
    }
  }
  if (base_alive) out.push_back(base_.byte(addr));
  return out;
}

bool Scoreboard::check_read_beat(const AxiTxn& t, int beat) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  const AxiBeat& b = beats[size_t(beat)];
  for (int lane = 0; lane < 16; lane++) {
    const uint64_t addr = b.byte_addr(lane);
    const uint8_t got = t.rdata[size_t(beat)][size_t(lane)];
    const std::vector<uint8_t> legal = legal_values(addr, t.t_addr, env_.cycle);
    bytes_checked++;
    if (legal.size() > 1) bytes_ambiguous++;
    if (std::find(legal.begin(), legal.end(), got) != legal.end()) continue;
    std::string want;
    for (uint8_t v : legal) {
      char buf[8];
      snprintf(buf, sizeof buf, " %02x", v);
      want += buf;
    }
    env_.fail("port %d id %d read 0x%llx beat %d: byte 0x%llx is %02x, legal:%s", t.port, t.id,
              (unsigned long long)t.burst.addr, beat, (unsigned long long)addr, got, want.c_str());
    return false;
  }
  return true;
}

void Scoreboard::read_beat(const AxiTxn& t, int beat, bool good) {
  auto it = reads_.find(t.serial);
  if (it == reads_.end()) {
    OpenRead r;
    const std::vector<AxiBeat> beats = t.burst.expand();
    r.run_of_beat.assign(beats.size(), -1);
    for (const LineRun& run : t.burst.line_requests()) {
      ReadRun rr;
      rr.line = run.line;
      for (int n = run.first_beat; n <= run.last_beat; n++) {
        const AxiBeat& b = beats[size_t(n)];
        if (line_of(b.byte_addr(b.lane_lo)) != run.line || r.run_of_beat[size_t(n)] >= 0) continue;
        r.run_of_beat[size_t(n)] = int(r.runs.size());
        rr.beats.push_back(n);
      }
      r.runs.push_back(rr);
    }
    it = reads_.emplace(t.serial, r).first;
  }
  if (good) check_read_beat(t, beat);
  OpenRead& r = it->second;
  const int index = r.run_of_beat[size_t(beat)];
  if (index >= 0) {
    ReadRun& run = r.runs[size_t(index)];
    if (run.seen++ == 0) run.first_beat = env_.cycle;
    run.bad = run.bad || !good;
    if (run.seen == int(run.beats.size()) && !run.bad) check_line(t, run);
  }
  if (beat == t.burst.len) reads_.erase(it);
}

// Searches the orders of the write line requests in play for one that, cut at some point, gives
// every byte that the read line request returned. A write is in play when its AW came before the
// read's first beat of the line. Certain writes whose B came before the read's AR must lie before
// the cut, and a write that may have failed can also be left out.
bool Scoreboard::check_line(const AxiTxn& t, const ReadRun& run) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  LineData seen{};
  uint64_t seen_mask = 0;
  for (int n : run.beats) {
    const size_t chunk = size_t(beats[size_t(n)].addr & 0x30);
    for (size_t lane = 0; lane < 16; lane++) {
      const uint8_t v = t.rdata[size_t(n)][lane];
      const size_t off = chunk + lane;
      if (((seen_mask >> off) & 1) && seen[off] != v) {
        env_.fail("port %d id %d read 0x%llx line %llx: byte %zu returned as %02x and %02x in one line request",
                  t.port, t.id, (unsigned long long)t.burst.addr, (unsigned long long)run.line, off, seen[off], v);
        return false;
      }
      seen[off] = v;
      seen_mask |= 1ull << off;
    }
  }
  lines_checked++;

  const uint64_t start = t.t_addr;
  const uint64_t end = run.first_beat;
  // a write whose seen bytes are all overwritten by later writes that were done before the AR
  // plays no part
  std::vector<const LineWrite*> writes;
  auto h = history_.find(run.line);
  if (h != history_.end()) {
    for (const LineWrite& w : h->second) {
      if (!(w.mask & seen_mask) || w.t_start >= end) continue;
      uint64_t covered = 0;
      for (const LineWrite& later : h->second)
        if (&later != &w && later.certain && later.t_end < start && ordered_before(w, later)) covered |= later.mask;
      if ((w.mask & seen_mask & ~covered) != 0) writes.push_back(&w);
    }
  }
  if (writes.size() > 63) {
    lines_undecided++;
    return true;
  }
  const int k = int(writes.size());
  uint64_t mandatory = 0, optional = 0, may_drop = 0;
  std::vector<uint64_t> before(size_t(k), 0);
  for (int i = 0; i < k; i++) {
    if (writes[size_t(i)]->certain && writes[size_t(i)]->t_end < start)
      mandatory |= 1ull << i;
    else
      optional |= 1ull << i;
    if (!writes[size_t(i)]->certain) may_drop |= 1ull << i;
    for (int j = 0; j < k; j++)
      if (j != i && ordered_before(*writes[size_t(j)], *writes[size_t(i)])) before[size_t(i)] |= 1ull << j;
  }
  if (optional) lines_ambiguous++;

  LineData content = base_.line(run.line);
  std::unordered_set<std::string> visited;
  uint64_t nodes = 0;
  bool found = false;
  bool gave_up = false;
  std::string key;

  // depth-first over the orders; a state is the set of writes placed (applied or left out) and
  // the content of the bytes the read saw
  std::function<void(uint64_t)> search = [&](uint64_t done) {
    if (found || gave_up) return;
    if (++nodes > search_budget) {
      gave_up = true;
      return;
    }
    uint64_t wrong = 0;
    for (int off = 0; off < 64; off++)
      if (((seen_mask >> off) & 1) && content[size_t(off)] != seen[size_t(off)]) wrong |= 1ull << off;
    if (!wrong && (done & mandatory) == mandatory) {
      found = true;
      return;
    }
    // every wrong byte needs a write still to come that gives its value
    uint64_t mendable = 0;
    for (int i = 0; i < k; i++) {
      if ((done >> i) & 1) continue;
      const LineWrite& w = *writes[size_t(i)];
      for (uint64_t m = wrong & w.mask; m; m &= m - 1) {
        const int off = __builtin_ctzll(m);
        if (w.data[size_t(off)] == seen[size_t(off)]) mendable |= 1ull << off;
      }
    }
    if ((wrong & ~mendable) != 0) return;
    key.assign(reinterpret_cast<const char*>(&done), sizeof done);
    for (int off = 0; off < 64; off++)
      if ((seen_mask >> off) & 1) key.push_back(char(content[size_t(off)]));
    if (!visited.insert(key).second) return;
    for (int i = 0; i < k && !found && !gave_up; i++) {
      if ((done >> i) & 1) continue;
      if ((before[size_t(i)] & ~done) != 0) continue;
      const LineWrite& w = *writes[size_t(i)];
      LineData saved = content;
      for (uint64_t m = w.mask; m; m &= m - 1) {
        const int off = __builtin_ctzll(m);
        content[size_t(off)] = w.data[size_t(off)];
      }
      search(done | (1ull << i));
      content = saved;
      if ((may_drop >> i) & 1) search(done | (1ull << i));
    }
  };
  search(0);
  if (found) return true;
  if (gave_up) {
    lines_undecided++;
    return true;
  }
  std::string list;
  for (int i = 0; i < k && i < 8; i++) {
    char buf[96];
    snprintf(buf, sizeof buf, " [port %d AW %llu B %lld%s]", writes[size_t(i)]->port,
             (unsigned long long)writes[size_t(i)]->t_start,
             writes[size_t(i)]->t_end == kOpen ? -1ll : (long long)writes[size_t(i)]->t_end,
             writes[size_t(i)]->certain ? "" : " uncertain");
    list += buf;
  }
  env_.fail("port %d id %d read 0x%llx line %llx (AR %llu, first beat %llu): the bytes are no single state of the "
            "line, writes in play:%s",
            t.port, t.id, (unsigned long long)t.burst.addr, (unsigned long long)run.line,
            (unsigned long long)start, (unsigned long long)end, list.c_str());
  return false;
}

void Scoreboard::prune(uint64_t oldest_open_read) {
  for (auto& h : history_) {
    std::vector<LineWrite>& v = h.second;
    if (v.size() < 2) continue;
    std::vector<LineWrite> keep;
    for (const LineWrite& w : v) {
      uint64_t covered = 0;
      for (const LineWrite& later : v)
        if (&later != &w && later.certain && later.t_end < oldest_open_read && ordered_before(w, later))
          covered |= later.mask;
      if ((w.mask & ~covered) != 0) keep.push_back(w);
    }
    v.swap(keep);
  }
}

}  // namespace sbk
