#include "scoreboard.h"

#include <algorithm>

namespace sbk {

void Scoreboard::rebase(const MemImage& image) {
  base_ = image;
  history_.clear();
  bytes_of_txn_.clear();
}

void Scoreboard::resync_line(uint64_t line, const MemImage& image) {
  for (uint64_t a = line << 6; a < (line + 1) << 6; a++) history_.erase(a);
  base_.write_line(line, image.line(line), ~0ull);
}

void Scoreboard::write_started(const AxiTxn& t) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  std::vector<uint64_t>& mine = bytes_of_txn_[t.serial];
  for (size_t n = 0; n < beats.size(); n++) {
    for (int lane = beats[n].lane_lo; lane <= beats[n].lane_hi; lane++) {
      if (!((t.wstrb[n] >> lane) & 1)) continue;
      const uint64_t addr = beats[n].byte_addr(lane);
      history_[addr].push_back(Record{t.wdata[n][size_t(lane)], t.t_addr, kOpen, t.serial, int(n), t.port, false});
      mine.push_back(addr);
    }
  }
}

void Scoreboard::write_finished(const AxiTxn& t, bool performed, bool certain) {
  auto it = bytes_of_txn_.find(t.serial);
  if (it == bytes_of_txn_.end()) return;
  for (uint64_t addr : it->second) {
    auto h = history_.find(addr);
    if (h == history_.end()) continue;
    std::vector<Record>& v = h->second;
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
  bytes_of_txn_.erase(it);
}

std::vector<uint8_t> Scoreboard::legal_values(uint64_t addr, uint64_t start, uint64_t end) const {
  std::vector<uint8_t> out;
  auto h = history_.find(addr);
  bool base_alive = true;
  if (h != history_.end()) {
    const std::vector<Record>& v = h->second;
    for (const Record& w : v) base_alive = base_alive && !(w.certain && w.t_end < start);
    for (const Record& w : v) {
      if (w.t_start >= end) continue;
      bool overwritten = false;
      for (const Record& later : v)
        overwritten = overwritten || (&later != &w && later.certain && later.t_end < start && ordered_before(w, later));
      if (!overwritten) out.push_back(w.value);
    }
  }
  if (base_alive) out.push_back(base_.byte(addr));
  return out;
}

bool Scoreboard::check_read_beat(const AxiTxn& t, int beat) {
  const std::vector<AxiBeat> beats = t.burst.expand();
  const AxiBeat& b = beats[size_t(beat)];
  bool ok = true;
  for (int lane = 0; lane < 16; lane++) {
    const uint64_t addr = b.byte_addr(lane);
    const uint8_t got = t.rdata[size_t(beat)][size_t(lane)];
    const std::vector<uint8_t> legal = legal_values(addr, t.t_addr, env_.cycle);
    bytes_checked++;
    if (legal.size() > 1) bytes_ambiguous++;
    if (std::find(legal.begin(), legal.end(), got) != legal.end()) continue;
    ok = false;
    std::string want;
    for (uint8_t v : legal) {
      char buf[8];
      snprintf(buf, sizeof buf, " %02x", v);
      want += buf;
    }
    env_.fail("port %d id %d read 0x%llx beat %d: byte 0x%llx is %02x, legal:%s", t.port, t.id,
              (unsigned long long)t.burst.addr, beat, (unsigned long long)addr, got, want.c_str());
    break;
  }
  return ok;
}

void Scoreboard::prune(uint64_t oldest_open_read) {
  for (auto h = history_.begin(); h != history_.end();) {
    std::vector<Record>& v = h->second;
    if (v.size() > 1) {
      std::vector<Record> keep;
      for (const Record& w : v) {
        bool overwritten = false;
        for (const Record& later : v)
          overwritten = overwritten ||
                        (&later != &w && later.certain && later.t_end < oldest_open_read && ordered_before(w, later));
        if (!overwritten) keep.push_back(w);
      }
      v.swap(keep);
    }
    ++h;
  }
}

}  // namespace sbk
