#include "sbk_model.h"

#include <cstdio>

namespace sbk {

const char* outcome_name(Outcome o) {
  switch (o) {
    case Outcome::kHit: return "hit";
    case Outcome::kMiss: return "miss";
    case Outcome::kBypass: return "bypass";
    case Outcome::kFillError: return "fill-error";
    case Outcome::kExclFail: return "exclusive-fail";
    case Outcome::kPartError: return "partition-error";
  }
  return "?";
}

static int log2_exact(int v) {
  int b = 0;
  while ((1 << b) < v) b++;
  return b;
}

// exclusive monitor

void ExclusiveMonitor::reset() {
  entries_ = {};
  clock_ = 0;
}

void ExclusiveMonitor::set(int port, int id, uint64_t line) {
  clock_++;
  for (Entry& e : entries_) {
    if (e.valid && e.port == port && e.id == id) {
      e.line = line;
      e.stamp = clock_;
      return;
    }
  }
  Entry* slot = nullptr;
  for (Entry& e : entries_) {
    if (!e.valid) {
      slot = &e;
      break;
    }
  }
  if (!slot) {
    slot = &entries_[0];
    for (Entry& e : entries_)
      if (e.stamp < slot->stamp) slot = &e;
  }
  *slot = Entry{true, port, id, line, clock_};
}

bool ExclusiveMonitor::holds(int port, int id, uint64_t line) const {
  for (const Entry& e : entries_)
    if (e.valid && e.port == port && e.id == id && e.line == line) return true;
  return false;
}

void ExclusiveMonitor::clear_pair(int port, int id) {
  for (Entry& e : entries_)
    if (e.valid && e.port == port && e.id == id) e.valid = false;
}

void ExclusiveMonitor::clear_others(int port, int id, uint64_t line) {
  for (Entry& e : entries_)
    if (e.valid && e.line == line && !(e.port == port && e.id == id)) e.valid = false;
}

int ExclusiveMonitor::valid_count() const {
  int n = 0;
  for (const Entry& e : entries_) n += e.valid;
  return n;
}

// cache

CacheModel::CacheModel(const ModelConfig& config) : config_(config) {
  bank_bits_ = log2_exact(config_.num_banks);
  set_bits_ = log2_exact(config_.sets_per_bank);
  sets_.resize(size_t(config_.num_banks) * size_t(config_.sets_per_bank));
  reset();
}

void CacheModel::reset() {
  for (Set& s : sets_) {
    for (int w = 0; w < 16; w++) {
      s.ways[w] = Way{};
      s.rank[w] = uint8_t(w);
    }
  }
  for (int p = 0; p < 16; p++) {
    shadow_[p] = 0xFFFFu & way_bits();
    active_[p] = 0xFFFFu & way_bits();
    quota_[p] = config_.mshrs_per_bank;
  }
  monitor_.reset();
  errors_ = ErrorLog{};
  down_ops_.clear();
}

void CacheModel::write_shadow_mask(int partition, uint32_t mask) { shadow_[partition] = mask & way_bits(); }

void CacheModel::commit_masks() {
  for (int p = 0; p < 16; p++) active_[p] = shadow_[p];
}

void CacheModel::touch(Set& s, int w) {
  const int r = s.rank[w];
  for (int i = 0; i < config_.num_ways; i++)
    if (s.rank[i] < r) s.rank[i]++;
  s.rank[w] = 0;
}

int CacheModel::find_way(uint64_t line) const {
  const Set& s = sets_[index(bank_of(line), set_of(line))];
  int found = -1;
  for (int w = 0; w < config_.num_ways; w++)
    if (s.ways[w].valid && s.ways[w].tag == tag_of(line)) found = w;
  return found;
}

void CacheModel::set_locked(uint64_t line, bool locked) {
  const int w = find_way(line);
  if (w >= 0) sets_[index(bank_of(line), set_of(line))].ways[w].locked = locked;
}

int CacheModel::choose_victim(int bank, int set, int partition) const {
  const Set& s = sets_[index(bank, set)];
  const uint32_t mask = active_[partition] & way_bits();
  for (int w = 0; w < config_.num_ways; w++)
    if (((mask >> w) & 1) && !s.ways[w].valid) return w;
  int victim = -1;
  for (int w = 0; w < config_.num_ways; w++) {
    if (!((mask >> w) & 1) || s.ways[w].locked) continue;
    if (victim < 0 || s.rank[w] > s.rank[victim]) victim = w;
  }
  return victim;
}

void CacheModel::log_error(int type, uint64_t line, bool count) {
  if (!errors_.valid) {
    errors_.valid = true;
    errors_.type = type;
    errors_.line = line;
  }
  if (count && errors_.uncorr_count != 0xFFFFFFFFu) errors_.uncorr_count++;
  errors_.irq_status |= 1u << (type == kErrPart ? kIrqPartErr : kIrqDnErr);
}

void CacheModel::install(int bank, int set, int w, uint64_t line, const LineData& data, bool dirty, int owner) {
  Set& s = sets_[index(bank, set)];
  Way& v = s.ways[w];
  const uint32_t mask = active_[owner] & way_bits();
  if (!((mask >> w) & 1)) violation("fill into a way outside the requester's mask");
  if (v.valid && v.locked) violation("fill evicts a locked line");
  if (v.valid) {
    const uint64_t old_line = line_at(bank, set, v.tag);
    for (ModelListener* l : listeners_) l->on_evict(bank, set, w, old_line, v.dirty);
    if (v.dirty) {
      DownOp op{DownOp::kWriteBack, old_line, v.data, ~0ull};
      down_ops_.push_back(op);
      stats_.write_backs++;
      if (downstream(old_line, true) == kOkay)
        memory_.write_line(old_line, v.data, ~0ull);
      else
        log_error(kErrDnWriteBack, old_line, true);
    }
  }
  v = Way{};
  v.valid = true;
  v.dirty = dirty;
  v.tag = tag_of(line);
  v.owner = owner;
  v.data = data;
  touch(s, w);
  for (ModelListener* l : listeners_) l->on_install(bank, set, w, line, owner);
}

LineResult CacheModel::access_line(const LineRequest& req) {
  LineResult res;
  res.line = req.line;
  const int bank = bank_of(req.line);
  const int set = set_of(req.line);
  Set& s = sets_[index(bank, set)];

  int hits = 0;
  int hit_way = -1;
  for (int w = 0; w < config_.num_ways; w++) {
    if (s.ways[w].valid && s.ways[w].tag == tag_of(req.line)) {
      hits++;
      hit_way = w;
    }
  }
  if (hits > 1) violation("line present in more than one way");

  // exclusive check at the serialization point
  if (req.write && req.exclusive && !monitor_.holds(req.port, req.id, req.line)) {
    res.outcome = Outcome::kExclFail;
    res.resp = kOkay;
    res.way = hit_way;
    return res;
  }
  if (req.write) {
    monitor_.clear_others(req.port, req.id, req.line);
    if (req.exclusive) monitor_.clear_pair(req.port, req.id);
  } else if (req.exclusive) {
    monitor_.set(req.port, req.id, req.line);
  }
  const int ok = req.exclusive ? kExOkay : kOkay;

  LookupEvent ev{req.port, req.partition, bank, set, req.line, req.write, hit_way};
  for (ModelListener* l : listeners_) l->on_lookup(ev);

  if (hit_way >= 0) {
    Way& w = s.ways[hit_way];
    if (req.write) {
      for (int i = 0; i < 64; i++)
        if ((req.strobe >> i) & 1) w.data[i] = req.data[i];
      w.dirty = true;
    }
    touch(s, hit_way);
    stats_.hits++;
    res.outcome = Outcome::kHit;
    res.resp = ok;
    res.performed = true;
    res.way = hit_way;
    res.data = w.data;
    return res;
  }

  stats_.misses++;
  const uint32_t mask = active_[req.partition] & way_bits();
  const bool full_line = req.write && req.strobe == ~0ull;

  // write miss with an empty mask goes straight downstream
  if (req.write && mask == 0) {
    down_ops_.push_back(DownOp{DownOp::kBypassWrite, req.line, req.data, req.strobe});
    stats_.bypasses++;
    res.outcome = Outcome::kBypass;
    res.performed = true;
    if (downstream(req.line, true) == kOkay) {
      memory_.write_line(req.line, req.data, req.strobe);
      res.resp = ok;
    } else {
      log_error(kErrDnWriteBack, req.line, true);
      res.resp = kSlvErr;
    }
    return res;
  }

  LineData line_data{};
  if (!full_line) {
    down_ops_.push_back(DownOp{DownOp::kFill, req.line, {}, 0});
    if (downstream(req.line, false) != kOkay) {
      log_error(kErrDnFill, req.line, true);
      stats_.fill_errors++;
      res.outcome = Outcome::kFillError;
      res.resp = kSlvErr;
      res.performed = false;
      return res;
    }
    line_data = memory_.line(req.line);
  }
  if (req.write) {
    for (int i = 0; i < 64; i++)
      if ((req.strobe >> i) & 1) line_data[i] = req.data[i];
  }
  res.data = line_data;
  res.resp = ok;
  res.performed = true;

  const int victim = choose_victim(bank, set, req.partition);
  if (victim < 0) {
    stats_.bypasses++;
    res.outcome = Outcome::kBypass;
    if (req.write) {
      down_ops_.push_back(DownOp{DownOp::kBypassWrite, req.line, req.data, req.strobe});
      if (downstream(req.line, true) == kOkay) {
        memory_.write_line(req.line, req.data, req.strobe);
      } else {
        log_error(kErrDnWriteBack, req.line, true);
        res.resp = kSlvErr;
      }
    }
    return res;
  }
  install(bank, set, victim, req.line, line_data, req.write, req.partition);
  res.outcome = Outcome::kMiss;
  res.way = victim;
  return res;
}

ReadResult CacheModel::read(int port, int id, int partition, const AxiBurst& burst, bool lock) {
  ReadResult out;
  const std::vector<AxiBeat> beats = burst.expand();
  out.beat_data.resize(beats.size());
  out.beat_resp.assign(beats.size(), kSlvErr);
  for (auto& d : out.beat_data) d.fill(0);
  if (partition >= config_.num_partitions) {
    log_error(kErrPart, line_of(burst.addr), false);
    return out;
  }
  const bool exclusive = lock && burst.within_one_line();
  for (const LineRun& run : burst.line_requests()) {
    LineRequest q{port, id, partition, run.line, false, exclusive, {}, 0};
    const LineResult r = access_line(q);
    out.lines.push_back(r);
    // every lane carries the line's bytes at the beat's 16-byte position
    for (int n = run.first_beat; n <= run.last_beat; n++) {
      if (line_of(beats[size_t(n)].byte_addr(beats[size_t(n)].lane_lo)) != run.line) continue;
      out.beat_resp[size_t(n)] = r.resp;
      const size_t chunk = size_t(beats[size_t(n)].addr & 0x30);
      for (size_t lane = 0; lane < 16; lane++) out.beat_data[size_t(n)][lane] = r.data[chunk + lane];
    }
  }
  return out;
}

WriteResult CacheModel::write(int port, int id, int partition, const AxiBurst& burst, bool lock,
                              const std::vector<std::array<uint8_t, 16>>& wdata,
                              const std::vector<uint16_t>& wstrb) {
  WriteResult out;
  if (partition >= config_.num_partitions) {
    log_error(kErrPart, line_of(burst.addr), false);
    out.bresp = kSlvErr;
    return out;
  }
  const std::vector<AxiBeat> beats = burst.expand();
  const bool exclusive = lock && burst.within_one_line();
  bool failed = false;
  bool exclusive_ok = exclusive;
  for (const LineRun& run : burst.line_requests()) {
    LineRequest q{port, id, partition, run.line, true, exclusive, {}, 0};
    for (int n = run.first_beat; n <= run.last_beat; n++) {
      const AxiBeat& b = beats[size_t(n)];
      if (line_of(b.byte_addr(b.lane_lo)) != run.line) continue;
      for (int lane = b.lane_lo; lane <= b.lane_hi; lane++) {
        if (!((wstrb[size_t(n)] >> lane) & 1)) continue;
        const int off = int(b.byte_addr(lane) & 63);
        q.data[size_t(off)] = wdata[size_t(n)][size_t(lane)];
        q.strobe |= 1ull << off;
      }
    }
    const LineResult r = access_line(q);
    failed = failed || r.resp == kSlvErr || r.resp == kDecErr;
    exclusive_ok = exclusive_ok && r.performed;
    out.lines.push_back(r);
  }
  out.bresp = failed ? kSlvErr : (exclusive_ok ? kExOkay : kOkay);
  return out;
}

std::vector<DownOp> CacheModel::take_down_ops() {
  std::vector<DownOp> out;
  out.swap(down_ops_);
  return out;
}

std::string CacheModel::check_invariants() const {
  if (!violations_.empty()) return violations_.front();
  char buf[160];
  for (int b = 0; b < config_.num_banks; b++) {
    for (int st = 0; st < config_.sets_per_bank; st++) {
      const Set& s = sets_[index(b, st)];
      uint32_t seen_ranks = 0;
      for (int w = 0; w < config_.num_ways; w++) {
        seen_ranks |= 1u << s.rank[w];
        if (!s.ways[w].valid) continue;
        for (int v = w + 1; v < config_.num_ways; v++) {
          if (s.ways[v].valid && s.ways[v].tag == s.ways[w].tag) {
            snprintf(buf, sizeof buf, "bank %d set %d: tag %llx in ways %d and %d", b, st,
                     (unsigned long long)s.ways[w].tag, w, v);
            return buf;
          }
        }
      }
      if (seen_ranks != way_bits()) {
        snprintf(buf, sizeof buf, "bank %d set %d: LRU ranks are not a permutation", b, st);
        return buf;
      }
    }
  }
  return "";
}

}  // namespace sbk
