#include "sbk_model.h"

#include <algorithm>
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

// error log

uint32_t ErrorLog::info() const {
  if (!valid) return 0;
  return (uint32_t(type) & 0xFu) | ((uint32_t(bank) & 3u) << 8) | ((uint32_t(set) & 0xFFu) << 12) |
         ((uint32_t(way) & 0xFu) << 20) | (1u << 31);
}

// utility monitors

UtilityMonitors::UtilityMonitors(const ModelConfig& config) : config_(config) {
  bank_bits_ = log2_exact(config_.num_banks);
  dirs_.resize(size_t(kSlots) * size_t(config_.num_banks) * size_t(config_.sets_per_bank));
  reset();
}

void UtilityMonitors::reset() {
  enable_.fill(false);
  part_.fill(0);
  for (auto& c : counts_) c.fill(0);
  for (Directory& d : dirs_) {
    for (int i = 0; i < kEntries; i++) d[size_t(i)] = Entry{false, 0, uint8_t(i)};
  }
}

void UtilityMonitors::bind(int slot, bool enable, int partition) {
  enable_[size_t(slot)] = enable;
  part_[size_t(slot)] = partition & 15;
  counts_[size_t(slot)].fill(0);
}

int UtilityMonitors::slot_for(int partition) const {
  if (partition < 0 || partition >= config_.num_partitions) return -1;
  for (int s = 0; s < kSlots; s++)
    if (enable_[size_t(s)] && part_[size_t(s)] == partition) return s;
  return -1;
}

// every set is sampled when the block has fewer sets than the monitors sample
int UtilityMonitors::set_step() const {
  const int step = config_.num_banks * config_.sets_per_bank / config_.umon_sampled_sets;
  return step > 1 ? step : 1;
}

uint16_t UtilityMonitors::partial_tag(uint64_t line) const {
  const uint64_t tag = line >> (bank_bits_ + log2_exact(config_.sets_per_bank));
  return uint16_t((tag & 0xFFFFu) ^ (tag >> 16));
}

size_t UtilityMonitors::dir_index(int slot, int bank, int set) const {
  return (size_t(slot) * size_t(config_.num_banks) + size_t(bank)) * size_t(config_.sets_per_bank) + size_t(set);
}

const UtilityMonitors::Directory& UtilityMonitors::directory(int slot, int bank, int set) const {
  return dirs_[dir_index(slot, bank, set)];
}

int UtilityMonitors::observe(int partition, uint64_t line) {
  const int slot = slot_for(partition);
  if (slot < 0) return -1;
  const int bank = int(line & uint64_t(config_.num_banks - 1));
  const int set = int((line >> bank_bits_) & uint64_t(config_.sets_per_bank - 1));
  if (!sampled(set)) return -1;
  Directory& d = dirs_[dir_index(slot, bank, set)];
  const uint16_t ptag = partial_tag(line);
  int hit = -1;
  for (int i = 0; i < kEntries; i++)
    if (d[size_t(i)].valid && d[size_t(i)].ptag == ptag) hit = i;
  int index;
  if (hit >= 0) {
    index = d[size_t(hit)].rank;
  } else {
    index = kMissIndex;
    for (int i = 0; i < kEntries; i++)
      if (d[size_t(i)].rank == kEntries - 1) hit = i;
    d[size_t(hit)].valid = true;
    d[size_t(hit)].ptag = ptag;
  }
  const int r = d[size_t(hit)].rank;
  for (Entry& e : d)
    if (e.rank < r) e.rank++;
  d[size_t(hit)].rank = 0;
  uint32_t& c = counts_[size_t(slot)][size_t(index)];
  if (c < kCounterMax) c++;
  return index;
}

UtilityMonitors::Counters UtilityMonitors::epoch_end() {
  const Counters copy = counts_;
  for (auto& slot : counts_)
    for (uint32_t& c : slot) c >>= 1;
  return copy;
}

// allocation engine

static int popcount16(uint32_t v) { return __builtin_popcount(v & 0xFFFFu); }

AllocResult allocate_ways(const AllocSnapshot& snap, int num_ways, int num_partitions) {
  AllocResult r;
  r.masks = snap.active;
  const uint32_t way_bits = (1u << num_ways) - 1u;
  const uint32_t pool = snap.pool & way_bits;
  const uint32_t pins = snap.pin & pool;

  // participants in slot order, the lowest slot of a partition only
  uint32_t seen = 0;
  for (int s = 0; s < UtilityMonitors::kSlots; s++) {
    if (!snap.bind_enable[size_t(s)]) continue;
    const int q = snap.bind_part[size_t(s)] & 15;
    if ((seen >> q) & 1) continue;
    seen |= 1u << q;
    if (q >= num_partitions || !((snap.part_auto >> q) & 1)) continue;
    r.slots.push_back(s);
    r.partitions.push_back(q);
  }
  const size_t n = r.slots.size();
  if (n == 0) return r;

  std::vector<uint32_t> cur(n);
  for (size_t i = 0; i < n; i++) cur[i] = snap.active[size_t(r.partitions[i])] & pool;

  // pinned ways to the first participant holding them
  r.pinned.assign(n, 0);
  for (int w = 0; w < num_ways; w++) {
    if (!((pins >> w) & 1)) continue;
    bool given = false;
    for (size_t i = 0; i < n && !given; i++) {
      if ((cur[i] >> w) & 1) {
        r.pinned[i] |= 1u << w;
        given = true;
      }
    }
    if (!given) r.orphan_pins |= 1u << w;
  }
  const uint32_t usable = pool & ~r.orphan_pins;
  const int total = popcount16(usable);

  r.ways.assign(n, 0);
  int sum = 0;
  for (size_t i = 0; i < n; i++) {
    r.ways[i] = std::max(snap.min_ways[size_t(r.partitions[i])] & 31, popcount16(r.pinned[i]));
    sum += r.ways[i];
  }
  if (sum > total) {
    r.error = true;
    return r;
  }

  // greedy search on marginal utility
  int left = total - sum;
  auto counter = [&](size_t i, int k) -> uint64_t {
    return k >= 1 && k <= 16 ? uint64_t(snap.counts[size_t(r.slots[i])][size_t(k - 1)]) : 0;
  };
  while (left > 0) {
    size_t winner = 0;
    uint64_t win_sum = 0;
    int win_j = 1;
    for (size_t i = 0; i < n; i++) {
      uint64_t best_sum = 0, run = 0;
      int best_j = 1;
      for (int j = 1; j <= left; j++) {
        run += counter(i, r.ways[i] + j);
        if (j == 1 || utility_greater(run, j, best_sum, best_j)) {
          best_sum = run;
          best_j = j;
        }
      }
      if (i == 0 || utility_greater(best_sum, best_j, win_sum, win_j)) {
        winner = i;
        win_sum = best_sum;
        win_j = best_j;
      }
    }
    if (win_sum > 0) {
      r.ways[winner] += win_j;
      left -= win_j;
      continue;
    }
    for (size_t i = 0; left > 0; i = (i + 1) % n) {
      r.ways[i]++;
      left--;
    }
  }

  // way assignment: pins, then kept current ways, then free pool ways
  std::vector<uint32_t> got = r.pinned;
  uint32_t claimed = pins & ~r.orphan_pins;
  for (int pass = 0; pass < 2; pass++) {
    for (size_t i = 0; i < n; i++) {
      const uint32_t from = pass == 0 ? cur[i] : usable;
      for (int w = 0; w < num_ways && popcount16(got[i]) < r.ways[i]; w++) {
        if (((from >> w) & 1) && !((claimed >> w) & 1)) {
          got[i] |= 1u << w;
          claimed |= 1u << w;
        }
      }
    }
  }
  for (size_t i = 0; i < n; i++) {
    const int q = r.partitions[i];
    r.masks[size_t(q)] = (snap.active[size_t(q)] & ~pool) | got[i];
    r.part_sel |= 1u << q;
  }
  r.commit = true;
  return r;
}

// cache

CacheModel::CacheModel(const ModelConfig& config) : config_(config), umon_(config) {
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
  umon_.reset();
  auto_alloc_ = false;
  pool_ = 0xFFFF;
  pin_ = 0;
  min_ways_.fill(0);
  part_auto_ = 0;
  alloc_err_ = false;
  epochs_ = 0;
  counters_.fill(PartCounters{});
  lock_fail_ = 0;
  pending_.clear();
  installed_.clear();
  poison_table_.clear();
  forwards_.clear();
  defer_installs_ = false;
  hold_ = false;
  fill_before_ = SIZE_MAX;
}

void CacheModel::set_sampled_sets(int sets) {
  config_.umon_sampled_sets = sets;
  umon_ = UtilityMonitors(config_);
}

void CacheModel::clear_errors() {
  const uint32_t irq = errors_.irq_status;
  errors_ = ErrorLog{};
  errors_.irq_status = irq;
}

void CacheModel::log_event(int type, uint64_t line, int bank, int set, int way) {
  if (!errors_.valid) {
    errors_.valid = true;
    errors_.type = type;
    errors_.line = line;
    errors_.bank = bank;
    errors_.set = set;
    errors_.way = way;
  }
  int irq = kIrqPartErr;
  switch (type) {
    case kErrCorrData:
    case kErrCorrTag:
      if (errors_.corr_count != 0xFFFFFFFFu) errors_.corr_count++;
      irq = kIrqEccCorr;
      break;
    case kErrUncorrData:
    case kErrUncorrTag:
      irq = kIrqEccUncorr;
      break;
    case kErrDnWriteBack:
    case kErrDnFill:
      irq = kIrqDnErr;
      break;
    case kErrPoisonFull:
      irq = kIrqFatal;
      break;
    default:
      break;
  }
  if (type != kErrCorrData && type != kErrCorrTag && type != kErrPart && errors_.uncorr_count != 0xFFFFFFFFu)
    errors_.uncorr_count++;
  errors_.irq_status |= 1u << irq;
}

void CacheModel::set_part_auto(int partition, bool on) {
  if (on)
    part_auto_ |= 1u << partition;
  else
    part_auto_ &= ~(1u << partition);
}

void CacheModel::write_part_cfg(int partition, uint32_t value) {
  if (partition >= config_.num_partitions) return;
  int quota = int(value & 0x1F);
  quota_[size_t(partition)] = std::min(std::max(quota, 1), config_.mshrs_per_bank);
  set_min_ways(partition, int((value >> 8) & 0x1F));
  set_part_auto(partition, (value >> 16) & 1);
}

AllocSnapshot CacheModel::alloc_snapshot(const UtilityMonitors::Counters& counts) const {
  AllocSnapshot s;
  s.counts = counts;
  s.active = active_;
  s.pool = pool_;
  s.pin = pin_;
  s.min_ways = min_ways_;
  s.part_auto = part_auto_;
  for (int i = 0; i < UtilityMonitors::kSlots; i++) {
    s.bind_enable[size_t(i)] = umon_.enabled(i);
    s.bind_part[size_t(i)] = umon_.partition(i);
  }
  return s;
}

AllocResult CacheModel::epoch_end() {
  epochs_++;
  const UtilityMonitors::Counters counts = umon_.epoch_end();
  AllocResult r;
  if (auto_alloc_) {
    r = allocate_ways(alloc_snapshot(counts), config_.num_ways, config_.num_partitions);
    if (r.error) alloc_err_ = true;
    if (r.commit) {
      for (int p = 0; p < 16; p++)
        if ((r.part_sel >> p) & 1) active_[size_t(p)] = r.masks[size_t(p)];
      alloc_err_ = false;
    }
  }
  errors_.irq_status |= 1u << kIrqEpoch;
  return r;
}

void CacheModel::clear_counters() {
  for (PartCounters& c : counters_) c.hit = c.miss = c.wb = 0;
}

uint32_t CacheModel::occupancy_scan(int partition) const {
  uint32_t n = 0;
  for (int b = 0; b < config_.num_banks; b++)
    for (int st = 0; st < config_.sets_per_bank; st++)
      for (int w = 0; w < config_.num_ways; w++) {
        const Way& v = sets_[index(b, st)].ways[w];
        n += v.valid && v.owner == partition;
      }
  return n;
}

void CacheModel::count_request(int partition, uint64_t line, bool hit) {
  if (partition < 0 || partition >= config_.num_partitions) return;
  if (hit)
    counters_[size_t(partition)].hit++;
  else
    counters_[size_t(partition)].miss++;
  umon_.observe(partition, line);
}

uint8_t CacheModel::merge_poison(uint8_t& poison, uint64_t strobe) {
  uint8_t partial = 0;
  for (int w = 0; w < 8; w++) {
    if (!((poison >> w) & 1)) continue;
    const uint64_t bytes = (strobe >> (8 * w)) & 0xFF;
    if (bytes == 0xFF)
      poison = uint8_t(poison & ~(1u << w));
    else if (bytes)
      partial = uint8_t(partial | (1u << w));
  }
  return partial;
}

void CacheModel::mark_memory_poison(uint64_t line, uint8_t words) {
  if (words) poison_table_[line] |= words;
}

void CacheModel::poison_cached_word(uint64_t line, int word) {
  const int w = find_way(line);
  if (w >= 0) sets_[index(bank_of(line), set_of(line))].ways[w].poison |= uint8_t(1u << word);
}

uint8_t CacheModel::memory_poison(uint64_t line) const {
  const auto it = poison_table_.find(line);
  return it == poison_table_.end() ? 0 : it->second;
}

uint64_t CacheModel::downstream_strobe(uint64_t line, uint64_t strobe, uint8_t poison, bool* partial) {
  uint8_t marks = uint8_t(memory_poison(line) | poison);
  if (!marks) return strobe;
  uint64_t out = strobe;
  for (int w = 0; w < 8; w++) {
    if (!((marks >> w) & 1)) continue;
    const uint64_t word = 0xFFull << (8 * w);
    if ((poison >> w) & 1) {
      out &= ~word;
    } else if ((out & word) == word) {
      marks = uint8_t(marks & ~(1u << w));
    } else if (out & word) {
      out &= ~word;
      if (partial) *partial = true;
    }
  }
  if (marks)
    poison_table_[line] = marks;
  else
    poison_table_.erase(line);
  return out;
}

void CacheModel::write_back(int bank, int set, int w, bool count) {
  Way& v = sets_[index(bank, set)].ways[w];
  const uint64_t line = line_at(bank, set, v.tag);
  const uint64_t strobe = downstream_strobe(line, ~0ull, v.poison, nullptr);
  down_ops_.push_back(DownOp{DownOp::kWriteBack, line, v.data, strobe});
  stats_.write_backs++;
  if (count) counters_[size_t(v.owner)].wb++;
  if (downstream(line, true) == kOkay)
    memory_.write_line(line, v.data, strobe);
  else
    log_error(kErrDnWriteBack, line, true);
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

LineData CacheModel::line_value(uint64_t line) const {
  const int w = find_way(line);
  return w >= 0 ? sets_[index(bank_of(line), set_of(line))].ways[w].data : memory_.line(line);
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

void CacheModel::log_error(int type, uint64_t line, bool /*count*/) {
  log_event(type, line, bank_of(line), set_of(line), 0);
}

void CacheModel::install(int bank, int set, int w, uint64_t line, const LineData& data, bool dirty, int owner,
                         uint8_t poison) {
  Set& s = sets_[index(bank, set)];
  Way& v = s.ways[w];
  const uint32_t mask = active_[owner] & way_bits();
  if (!((mask >> w) & 1)) violation("fill into a way outside the requester's mask");
  if (v.valid && v.locked) violation("fill evicts a locked line");
  if (v.valid) {
    const uint64_t old_line = line_at(bank, set, v.tag);
    for (ModelListener* l : listeners_) l->on_evict(bank, set, w, old_line, v.dirty);
    if (v.dirty) write_back(bank, set, w, true);
    counters_[size_t(v.owner)].occ--;
  }
  counters_[size_t(owner)].occ++;
  v = Way{};
  v.valid = true;
  v.dirty = dirty;
  v.tag = tag_of(line);
  v.owner = owner;
  v.data = data;
  v.poison = poison;
  touch(s, w);
  for (ModelListener* l : listeners_) l->on_install(bank, set, w, line, owner);
}

LineResult CacheModel::access_line(const LineRequest& req) {
  LineResult res;
  res.line = req.line;
  // a FIXED burst requests its line once per beat, and the later requests merge into the miss,
  // which the model gives as hits on the installed line; misses pending behind it install later
  const auto merged =
      std::find_if(pending_.begin(), pending_.end(), [&](const PendingInstall& p) { return p.line == req.line; });
  // while installs are held, a request to a pending line merges into its miss entry, except a
  // write behind a read, which waits for the install, and an exclusive write
  if (merged != pending_.end() && hold_ && !(req.write && (req.exclusive || merged->has_read))) {
    count_request(req.partition, req.line, false);
    LookupEvent ev{req.port, req.partition, bank_of(req.line), set_of(req.line), req.line, req.write, -1};
    for (ModelListener* l : listeners_) l->on_lookup(ev);
    stats_.misses++;
    res.outcome = Outcome::kMiss;
    res.performed = true;
    res.resp = kOkay;
    if (req.write) {
      monitor_.clear_others(req.port, req.id, req.line);
      for (int i = 0; i < 64; i++)
        if ((req.strobe >> i) & 1) merged->data[size_t(i)] = req.data[size_t(i)];
      merged->dirty = true;
      merged->strobe |= req.strobe;
      if (merge_poison(merged->poison, req.strobe)) res.resp = kSlvErr;
    } else {
      merged->has_read = true;
      res.poison = merged->poison;
      if (req.exclusive) {
        monitor_.set(req.port, req.id, req.line);
        res.resp = kExOkay;
      }
    }
    res.data = merged->data;
    return res;
  }
  if (merged != pending_.end()) {
    std::vector<PendingInstall> later(merged + 1, pending_.end());
    pending_.erase(merged + 1, pending_.end());
    finish_installs();
    pending_ = later;
  }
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
  count_request(req.partition, req.line, hit_way >= 0);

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
    // every poisoned word that a read takes, or that a write sets in part, is a detection
    uint8_t detected = 0;
    if (req.write) {
      for (int i = 0; i < 64; i++)
        if ((req.strobe >> i) & 1) w.data[i] = req.data[i];
      w.dirty = true;
      detected = merge_poison(w.poison, req.strobe);
    } else {
      detected = w.poison;
      res.poison = w.poison;
    }
    for (int word = 0; word < 8; word++)
      if ((detected >> word) & 1) log_event(kErrUncorrData, req.line, bank, set, hit_way);
    touch(s, hit_way);
    stats_.hits++;
    res.outcome = Outcome::kHit;
    res.resp = req.write && detected ? kSlvErr : ok;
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
    bool partial = false;
    const bool written = bypass_downstream(req.line, req.data, req.strobe, &partial);
    stats_.bypasses++;
    res.outcome = Outcome::kBypass;
    res.performed = true;
    res.resp = written && !partial ? ok : kSlvErr;
    return res;
  }

  LineData line_data{};
  // a full entry of the eviction buffer is forwarded into the miss, and no fill is sent
  const auto forward = forwards_.find(req.line);
  const bool forwarded = forward != forwards_.end() && !full_line;
  if (forwarded) line_data = forward->second;
  if (forward != forwards_.end()) forwards_.erase(forward);
  if (!full_line && !forwarded) {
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
  // the fill installs the words that the poison table marks as poisoned, and its own answer
  // returns them without a detection
  uint8_t poison = full_line || forwarded ? 0 : memory_poison(req.line);
  if (req.write) {
    for (int i = 0; i < 64; i++)
      if ((req.strobe >> i) & 1) line_data[i] = req.data[i];
  }
  res.data = line_data;
  res.resp = ok;
  res.performed = true;
  if (req.write && merge_poison(poison, req.strobe)) res.resp = kSlvErr;
  if (!req.write) res.poison = poison;

  const int victim = choose_victim(bank, set, req.partition);
  if (victim < 0) {
    stats_.bypasses++;
    res.outcome = Outcome::kBypass;
    if (req.write) {
      bool partial = false;
      if (!bypass_downstream(req.line, req.data, req.strobe, &partial) || partial) res.resp = kSlvErr;
    }
    return res;
  }
  res.outcome = Outcome::kMiss;
  if (defer_installs_ && !full_line) {
    pending_.push_back(PendingInstall{bank, set, req.line, line_data, req.write, req.partition, poison, !req.write,
                                      req.write ? req.strobe : 0});
    res.way = -1;
    return res;
  }
  install(bank, set, victim, req.line, line_data, req.write, req.partition, poison);
  res.way = victim;
  return res;
}

// A missing line is installed by its fill pass, which comes after every later line request of
// the burst has been looked up, when the fill takes longer than the burst's lookups. Those
// lookups see the set as it was, and their hits are touched before the victim is chosen. A
// full-line write miss needs no fill and is installed at once, since the next line of its set
// in a burst comes at least eight lines, 32 beats, later in every build. Within a burst, whether the victim may be a
// way at all does not depend on the order, because installs change neither locks nor masks. A mask commit or a
// preload made while installs are held can leave no way, and that fill pass then bypasses.
void CacheModel::finish_installs() {
  std::vector<PendingInstall> pending;
  pending.swap(pending_);
  for (const PendingInstall& p : pending) {
    const int victim = choose_victim(p.bank, p.set, p.owner);
    if (victim < 0) {
      bypass_fill(p);
      continue;
    }
    install(p.bank, p.set, victim, p.line, p.data, p.dirty, p.owner, p.poison);
    installed_.push_back({p.line, victim});
  }
}

// The merged writes leave as one write with their strobes, also when none is set. Their answers were
// given at the merge, so a downstream error or a marked word on this write does not reach them.
void CacheModel::bypass_fill(const PendingInstall& p) {
  stats_.bypasses++;
  if (p.dirty) bypass_downstream(p.line, p.data, p.strobe, nullptr);
}

// One bypass write downstream with the strobes that the poison table leaves it. It is false when
// the downstream B is an error, which is logged.
bool CacheModel::bypass_downstream(uint64_t line, const LineData& data, uint64_t strobe, bool* partial) {
  const uint64_t sent = downstream_strobe(line, strobe, 0, partial);
  down_ops_.push_back(DownOp{DownOp::kBypassWrite, line, data, sent});
  if (downstream(line, true) != kOkay) {
    log_error(kErrDnWriteBack, line, true);
    return false;
  }
  memory_.write_line(line, data, sent);
  return true;
}

void CacheModel::end_burst(std::vector<LineResult>& lines) {
  defer_installs_ = hold_;
  fill_before_ = SIZE_MAX;
  if (!hold_) finish_installs();
  for (const auto& [line, way] : installed_)
    for (LineResult& r : lines)
      if (r.line == line && r.outcome == Outcome::kMiss && r.way < 0) r.way = way;
  installed_.clear();
}

void CacheModel::release_installs() {
  hold_ = false;
  defer_installs_ = false;
  finish_installs();
  installed_.clear();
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
  const std::vector<LineRun> runs = burst.line_requests();
  defer_installs_ = runs.size() > 1 || hold_;
  for (const LineRun& run : runs) {
    if (size_t(&run - runs.data()) == fill_before_) finish_installs();
    LineRequest q{port, id, partition, run.line, false, exclusive, {}, 0};
    const LineResult r = access_line(q);
    out.lines.push_back(r);
    // every lane carries the line's bytes at the beat's 16-byte position
    for (int n = run.first_beat; n <= run.last_beat; n++) {
      if (line_of(beats[size_t(n)].byte_addr(beats[size_t(n)].lane_lo)) != run.line) continue;
      out.beat_resp[size_t(n)] = r.resp;
      for (int lane = beats[size_t(n)].lane_lo; lane <= beats[size_t(n)].lane_hi && r.poison; lane++)
        if ((r.poison >> ((beats[size_t(n)].byte_addr(lane) & 63) / 8)) & 1) out.beat_resp[size_t(n)] = kSlvErr;
      const size_t chunk = size_t(beats[size_t(n)].addr & 0x30);
      for (size_t lane = 0; lane < 16; lane++) out.beat_data[size_t(n)][lane] = r.data[chunk + lane];
    }
  }
  end_burst(out.lines);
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
  const std::vector<LineRun> runs = burst.line_requests();
  defer_installs_ = runs.size() > 1 || hold_;
  for (const LineRun& run : runs) {
    if (size_t(&run - runs.data()) == fill_before_) finish_installs();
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
  end_burst(out.lines);
  out.bresp = failed ? kSlvErr : (exclusive_ok ? kExOkay : kOkay);
  return out;
}

// lock engine

CacheModel::PreloadOutcome CacheModel::preload_line(int partition, uint64_t line) {
  const int bank = bank_of(line);
  const int set = set_of(line);
  Set& s = sets_[index(bank, set)];
  const uint32_t mask = active_[size_t(partition)] & way_bits();
  const int hit_way = find_way(line);
  auto fail = [&](PreloadOutcome o) {
    if (lock_fail_ != 0xFFFFFFFFu) lock_fail_++;
    return o;
  };

  if (hit_way >= 0) {
    Way& w = s.ways[hit_way];
    if (w.locked && w.owner != partition) return fail(kLockedElsewhere);
    if ((mask >> hit_way) & 1) {
      counters_[size_t(w.owner)].occ--;
      counters_[size_t(partition)].occ++;
      w.locked = true;
      w.owner = partition;
      touch(s, hit_way);
      return kLocked;
    }
    // relocation into the partition's victim way
    const int victim = choose_victim(bank, set, partition);
    if (victim < 0) return fail(kNoWay);
    Way& v = s.ways[victim];
    if (v.valid) {
      for (ModelListener* l : listeners_) l->on_evict(bank, set, victim, line_at(bank, set, v.tag), v.dirty);
      if (v.dirty) write_back(bank, set, victim, true);
      counters_[size_t(v.owner)].occ--;
    }
    counters_[size_t(w.owner)].occ--;
    counters_[size_t(partition)].occ++;
    v = w;
    v.locked = true;
    v.owner = partition;
    w = Way{};
    touch(s, victim);
    return kRelocated;
  }

  // miss: a fill without a port request, locked at its fill pass
  down_ops_.push_back(DownOp{DownOp::kFill, line, {}, 0});
  if (downstream(line, false) != kOkay) {
    log_error(kErrDnFill, line, true);
    stats_.fill_errors++;
    return fail(kPreloadFillError);
  }
  const int victim = choose_victim(bank, set, partition);
  if (victim < 0) return fail(kNoWay);
  install(bank, set, victim, line, memory_.line(line), false, partition);
  s.ways[victim].locked = true;
  return kFilledLocked;
}

uint32_t CacheModel::preload(int partition, uint64_t start, uint64_t end) {
  // a partition outside the build completes at once without effect, LOCK_FAIL_CNT included
  errors_.irq_status |= 1u << kIrqLockDone;
  if (partition >= config_.num_partitions) return lock_fail_;
  lock_fail_ = 0;
  for (uint64_t line = start >> 6; line <= end >> 6 && (end >> 6) >= (start >> 6); line++)
    preload_line(partition, line);
  return lock_fail_;
}

void CacheModel::release_set(int partition, int bank, int set) {
  Set& s = sets_[index(bank, set)];
  const int ways = config_.num_ways;
  std::vector<int> order(size_t(ways), 0);
  for (int w = 0; w < ways; w++) order[s.rank[w]] = w;
  std::vector<int> kept, released;
  for (int w : order) {
    Way& v = s.ways[w];
    if (v.valid && v.locked && v.owner == partition) {
      v.locked = false;
      released.push_back(w);
    } else {
      kept.push_back(w);
    }
  }
  int r = 0;
  for (int w : kept) s.rank[w] = uint8_t(r++);
  for (int w : released) s.rank[w] = uint8_t(r++);
}

void CacheModel::release(int partition) {
  if (partition < config_.num_partitions)
    for (int b = 0; b < config_.num_banks; b++)
      for (int st = 0; st < config_.sets_per_bank; st++) release_set(partition, b, st);
  errors_.irq_status |= 1u << kIrqLockDone;
}

// maintenance engine

void CacheModel::maint_way(MaintOp op, int bank, int set, int way) {
  Way& v = sets_[index(bank, set)].ways[way];
  if (!v.valid) return;
  if ((op == kClean || op == kCleanInvalidate) && v.dirty) {
    write_back(bank, set, way, true);
    v.dirty = false;
  }
  if (op == kInvalidate || op == kCleanInvalidate) {
    for (ModelListener* l : listeners_) l->on_evict(bank, set, way, line_at(bank, set, v.tag), v.dirty);
    counters_[size_t(v.owner)].occ--;
    v = Way{};
  }
}

void CacheModel::maint_range(MaintOp op, uint64_t start, uint64_t end) {
  const uint64_t first = start >> 6, last = end >> 6;
  if (last >= first) {
    const uint64_t lines = uint64_t(config_.num_banks) * uint64_t(config_.sets_per_bank) * uint64_t(config_.num_ways);
    if (last - first < lines) {
      for (uint64_t line = first; line <= last; line++) {
        const int w = find_way(line);
        if (w >= 0) maint_way(op, bank_of(line), set_of(line), w);
      }
    } else {
      for (int b = 0; b < config_.num_banks; b++)
        for (int st = 0; st < config_.sets_per_bank; st++)
          for (int w = 0; w < config_.num_ways; w++) {
            const Way& v = sets_[index(b, st)].ways[w];
            const uint64_t line = line_at(b, st, v.tag);
            if (v.valid && line >= first && line <= last) maint_way(op, b, st, w);
          }
    }
  }
  errors_.irq_status |= 1u << kIrqMaintDone;
}

void CacheModel::maint_set_way(MaintOp op, int bank, int set, int way) {
  if (bank >= 0 && bank < config_.num_banks && way >= 0 && way < config_.num_ways && set >= 0 &&
      set < config_.sets_per_bank)
    maint_way(op, bank, set, way);
  errors_.irq_status |= 1u << kIrqMaintDone;
}

void CacheModel::maint_partition(MaintOp op, int partition) {
  if (partition >= 0 && partition < config_.num_partitions)
    for (int b = 0; b < config_.num_banks; b++)
      for (int st = 0; st < config_.sets_per_bank; st++)
        for (int w = 0; w < config_.num_ways; w++) {
          const Way& v = sets_[index(b, st)].ways[w];
          if (v.valid && v.owner == partition) maint_way(op, b, st, w);
        }
  errors_.irq_status |= 1u << kIrqMaintDone;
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
  std::array<uint32_t, 16> owned{};
  for (const Set& s : sets_)
    for (int w = 0; w < config_.num_ways; w++)
      if (s.ways[w].valid) owned[size_t(s.ways[w].owner)]++;
  for (int p = 0; p < 16; p++) {
    if (owned[size_t(p)] != counters_[size_t(p)].occ) {
      snprintf(buf, sizeof buf, "partition %d: OCC %u, but %u lines are owned", p, counters_[size_t(p)].occ,
               owned[size_t(p)]);
      return buf;
    }
  }
  return "";
}

}  // namespace sbk

namespace sbk {

// prefetcher

PrefetchModel::PrefetchModel(int streams, int num_partitions) : streams_(streams), num_partitions_(num_partitions) {
  reset();
}

void PrefetchModel::reset() {
  // PF_CTRL: ENABLE 1, RESERVE 2, HIGH 8, LOW 4; PF_CFG: MIN_LEVEL 0, MAX_LEVEL 0, MSHR_MAX 4
  ctrl_ = 1u | (2u << 8) | (8u << 16) | (4u << 24);
  for (int p = 0; p < 16; p++) cfg_[size_t(p)] = p < num_partitions_ ? 4u << 8 : 0u;
  level_.fill(0);
  triggers_.fill(0);
  for (auto& t : tables_) t.assign(size_t(streams_), Entry{});
  clock_ = 0;
}

void PrefetchModel::write_cfg(int partition, uint32_t value) {
  if (partition < 0 || partition >= num_partitions_) return;
  cfg_[size_t(partition)] = value & 0x1F77u;
  int& l = level_[size_t(partition)];
  l = std::min(std::max(l, min_level(partition)), max_level(partition));
}

uint32_t PrefetchModel::cfg(int partition) const {
  return partition >= 0 && partition < num_partitions_ ? cfg_[size_t(partition)] : 0u;
}

int PrefetchModel::max_level(int partition) const { return std::min(int((cfg(partition) >> 4) & 7), kMaxLevel); }

int PrefetchModel::min_level(int partition) const {
  return std::min(std::min(int(cfg(partition) & 7), kMaxLevel), max_level(partition));
}

int PrefetchModel::mshr_max(int partition) const { return int((cfg(partition) >> 8) & 0x1F); }

int PrefetchModel::level(int partition) const {
  return partition >= 0 && partition < num_partitions_ ? level_[size_t(partition)] : 0;
}

uint32_t PrefetchModel::level_reg(int index) const {
  uint32_t v = 0;
  for (int k = 0; k < 8; k++) v |= uint32_t(level(8 * index + k)) << (4 * k);
  return v;
}

int PrefetchModel::distance(int level) {
  static const int d[5] = {0, 2, 4, 8, 16};
  return d[std::min(std::max(level, 0), kMaxLevel)];
}

int PrefetchModel::degree(int level) {
  static const int g[5] = {0, 1, 1, 2, 4};
  return g[std::min(std::max(level, 0), kMaxLevel)];
}

PrefetchModel::Training PrefetchModel::train(int port, int partition, uint64_t line) {
  Training out;
  if (!enabled() || partition < 0 || partition >= num_partitions_) return out;
  std::vector<Entry>& table = tables_[size_t(port)];
  const uint64_t page = line >> 6;
  const int index = int(line & 63);
  int hit = -1;

  // match on page and partition
  for (int e = 0; e < streams_ && hit < 0; e++)
    if (table[size_t(e)].valid && table[size_t(e)].page == page && table[size_t(e)].partition == partition) hit = e;
  if (hit >= 0) {
    Entry& en = table[size_t(hit)];
    const int d = index - en.last;
    if (d != 0 && d == en.stride) {
      en.confidence = std::min(en.confidence + 1, 3);
    } else if (d != 0) {
      en.stride = d;
      en.confidence = 0;
      en.furthest = index;
    }
    en.last = index;
  }

  // takeover by a stream that ran off its page
  for (int e = 0; e < streams_ && hit < 0; e++) {
    Entry& en = table[size_t(e)];
    if (!en.valid || en.partition != partition || en.stride == 0) continue;
    if (int64_t(en.page * 64 + uint64_t(en.last)) + en.stride != int64_t(line)) continue;
    hit = e;
    en.page = page;
    en.confidence = std::min(en.confidence + 1, 3);
    en.last = en.furthest = index;
  }

  // new entry
  if (hit < 0) {
    for (int e = 0; e < streams_ && hit < 0; e++)
      if (!table[size_t(e)].valid) hit = e;
    if (hit < 0) {
      hit = 0;
      for (int e = 1; e < streams_; e++)
        if (table[size_t(e)].stamp < table[size_t(hit)].stamp) hit = e;
    }
    table[size_t(hit)] = Entry{true, page, partition, index, 0, 0, index, 0};
  }

  Entry& en = table[size_t(hit)];
  en.stamp = ++clock_;
  out.entry = hit;
  out.stride = en.stride;
  if (en.confidence < 2) return out;
  out.trigger = true;
  if (triggers_[size_t(partition)] < kTriggerMax) triggers_[size_t(partition)]++;

  // lines sent
  const int level = level_[size_t(partition)];
  const int s = en.stride;
  if (level == 0 || s == 0) return out;
  const int limit = index + s * (distance(level) + degree(level) - 1);
  const bool beyond = s > 0 ? en.furthest > index : en.furthest < index;
  int next = (beyond ? en.furthest : index) + s;
  for (int n = 0; n < degree(level); n++, next += s) {
    if (next < 0 || next > 63 || (s > 0 ? next > limit : next < limit)) break;
    out.sent.push_back(page * 64 + uint64_t(next));
    en.furthest = next;
  }
  return out;
}

int PrefetchModel::next_level(int level, uint32_t triggers, uint32_t issued, uint32_t useful, int high, int low) {
  const uint64_t t = triggers, i = issued, u = useful;
  if (level == 0) return t >= 16 ? 1 : 0;
  if (t < 16 || u * 16 < i * uint64_t(low)) return level - 1;
  if (i >= 16 && u * 16 >= i * uint64_t(high)) return std::min(level + 1, kMaxLevel);
  return level;
}

void PrefetchModel::epoch_end(const std::array<uint32_t, 16>& issued, const std::array<uint32_t, 16>& useful) {
  for (int p = 0; p < num_partitions_; p++) {
    const uint32_t i = std::min(issued[size_t(p)], kCountMax), u = std::min(useful[size_t(p)], kCountMax);
    const int l = next_level(level_[size_t(p)], triggers_[size_t(p)], i, u, high(), low());
    level_[size_t(p)] = std::min(std::max(l, min_level(p)), max_level(p));
  }
  triggers_.fill(0);
}

}  // namespace sbk
