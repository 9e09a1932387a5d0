#pragma once

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "axi_burst.h"
#include "mem_image.h"

namespace sbk {

struct ModelConfig {
  int num_banks = 4;
  int num_ways = 16;
  int mshrs_per_bank = 16;
  int num_partitions = 16;
  int sets_per_bank = 256;
  int umon_sampled_sets = 32;
};

enum class Outcome { kHit, kMiss, kBypass, kFillError, kExclFail, kPartError };
const char* outcome_name(Outcome o);

// one downstream operation the model expects, in the order the model performs them
struct DownOp {
  enum Kind { kFill, kWriteBack, kBypassWrite } kind;
  uint64_t line;
  LineData data{};
  uint64_t strobe = 0;
};

struct LineRequest {
  int port = 0;
  int id = 0;
  int partition = 0;
  uint64_t line = 0;
  bool write = false;
  bool exclusive = false;
  LineData data{};
  uint64_t strobe = 0;
};

struct LineResult {
  uint64_t line = 0;
  Outcome outcome = Outcome::kHit;
  int resp = kOkay;
  bool performed = false;
  int way = -1;
  LineData data{};
  // poisoned words that a read returns, SLVERR on every beat with an active byte in them
  uint8_t poison = 0;
};

struct ReadResult {
  std::vector<std::array<uint8_t, 16>> beat_data;
  std::vector<int> beat_resp;
  std::vector<LineResult> lines;
};

struct WriteResult {
  int bresp = kOkay;
  std::vector<LineResult> lines;
};

// demand lookup seen at the serialization point, for units that watch the
// request stream (utility monitors, counters)
struct LookupEvent {
  int port;
  int partition;
  int bank;
  int set;
  uint64_t line;
  bool write;
  int hit_way;  // -1 on a miss
};

class ModelListener {
 public:
  virtual ~ModelListener() = default;
  virtual void on_lookup(const LookupEvent&) {}
  virtual void on_install(int /*bank*/, int /*set*/, int /*way*/, uint64_t /*line*/, int /*owner*/) {}
  virtual void on_evict(int /*bank*/, int /*set*/, int /*way*/, uint64_t /*line*/, bool /*dirty*/) {}
};

class ExclusiveMonitor {
 public:
  static constexpr int kEntries = 16;
  void reset();
  void set(int port, int id, uint64_t line);
  bool holds(int port, int id, uint64_t line) const;
  void clear_pair(int port, int id);
  void clear_others(int port, int id, uint64_t line);
  int valid_count() const;

 private:
  struct Entry {
    bool valid = false;
    int port = 0;
    int id = 0;
    uint64_t line = 0;
    uint64_t stamp = 0;
  };
  std::array<Entry, kEntries> entries_{};
  uint64_t clock_ = 0;
};

struct ErrorLog {
  bool valid = false;
  int type = 0;
  uint64_t line = 0;
  int bank = 0;
  int set = 0;
  int way = 0;
  uint32_t corr_count = 0;
  uint32_t uncorr_count = 0;
  uint32_t irq_status = 0;
  // ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI as software reads them
  uint32_t info() const;
  uint32_t addr_lo() const { return valid ? uint32_t(line << 6) : 0u; }
  uint32_t addr_hi() const { return valid ? uint32_t((line << 6) >> 32) & 0xFFu : 0u; }
};

// utility monitors: per slot and sampled set a 16-entry directory of partial
// tags with true-LRU ranks, and 17 saturating counters per slot
class UtilityMonitors {
 public:
  static constexpr int kSlots = 8;
  static constexpr int kEntries = 16;
  static constexpr int kCounters = 17;
  static constexpr int kMissIndex = 16;
  static constexpr uint32_t kCounterMax = 0xFFFFFFu;
  using Counters = std::array<std::array<uint32_t, kCounters>, kSlots>;

  struct Entry {
    bool valid = false;
    uint16_t ptag = 0;
    uint8_t rank = 0;
  };
  using Directory = std::array<Entry, kEntries>;

  explicit UtilityMonitors(const ModelConfig& config);
  void reset();

  // UMON_BIND[slot] write; clears the slot's counters and keeps its directory
  void bind(int slot, bool enable, int partition);
  bool enabled(int slot) const { return enable_[size_t(slot)]; }
  int partition(int slot) const { return part_[size_t(slot)]; }
  // the slot a request of this partition updates: the lowest enabled slot bound
  // to it, or -1 (none, or a partition at or above NUM_PARTITIONS)
  int slot_for(int partition) const;

  int set_step() const;
  bool sampled(int set_within_bank) const { return set_within_bank % set_step() == 0; }
  uint16_t partial_tag(uint64_t line) const;

  // one port line request that counts in HIT or MISS, in serialization order;
  // returns the counter index it incremented (0 to 16) or -1 for no update
  int observe(int partition, uint64_t line);

  uint32_t counter(int slot, int k) const { return counts_[size_t(slot)][size_t(k)]; }
  const Counters& counters() const { return counts_; }
  // epoch end: returns the counters as copied to the allocation engine, then halves them
  Counters epoch_end();

  const Directory& directory(int slot, int bank, int set) const;

 private:
  size_t dir_index(int slot, int bank, int set) const;
  ModelConfig config_;
  int bank_bits_ = 2;
  std::array<bool, kSlots> enable_{};
  std::array<int, kSlots> part_{};
  Counters counts_{};
  std::vector<Directory> dirs_;
};

// allocation engine input, as taken at the epoch end
struct AllocSnapshot {
  UtilityMonitors::Counters counts{};
  std::array<uint32_t, 16> active{};
  uint32_t pool = 0xFFFF;
  uint32_t pin = 0;
  std::array<int, 16> min_ways{};
  uint32_t part_auto = 0;  // PART_CFG[p].AUTO, bit p
  std::array<bool, UtilityMonitors::kSlots> bind_enable{};
  std::array<int, UtilityMonitors::kSlots> bind_part{};
};

struct AllocResult {
  std::vector<int> slots;         // participating slots in slot order
  std::vector<int> partitions;    // their partitions
  std::vector<int> ways;          // final way count a(q) of each participant
  std::vector<uint32_t> pinned;   // pinned ways given to each participant
  uint32_t orphan_pins = 0;       // pinned ways held by no participant
  bool error = false;             // minima exceed the pool: ALLOC_ERR, no mask changed
  bool commit = false;            // masks written (false with no participant or on error)
  uint32_t part_sel = 0;          // partitions whose active masks are written, bit p
  std::array<uint32_t, 16> masks{};  // every partition's active mask after the commit
};

// the search and way assignment of the allocation engine on one snapshot
AllocResult allocate_ways(const AllocSnapshot& snap, int num_ways, int num_partitions);
// utility comparison by cross-multiplication: sa / ja > sb / jb
inline bool utility_greater(uint64_t sa, int ja, uint64_t sb, int jb) {
  return sa * uint64_t(jb) > sb * uint64_t(ja);
}

// The prefetcher's settings and levels, the throttle, and the stream tables of the ports. The
// tables give the triggers and the lines each trigger sends in the order of the training accesses,
// with every line owed sent before the next training, as in traffic that lets the candidate
// buffers drain. Which of those lines the bank then takes depends on timing, so the model gives
// the lines a prefetch may fetch, never the ones it must.
class PrefetchModel {
 public:
  static constexpr int kPorts = 5;
  static constexpr int kMaxLevel = 4;
  static constexpr uint32_t kCountMax = 0xFFFFFFu;
  static constexpr uint32_t kTriggerMax = 16;

  struct Entry {
    bool valid = false;
    uint64_t page = 0;
    int partition = 0;
    int last = 0;
    int stride = 0;
    int confidence = 0;
    int furthest = 0;
    uint64_t stamp = 0;
  };
  struct Training {
    bool trigger = false;
    int entry = -1;
    int stride = 0;
    std::vector<uint64_t> sent;
  };

  PrefetchModel(int streams, int num_partitions);
  void reset();

  // registers as software reads them back, and the values the fields act as
  void write_ctrl(uint32_t value) { ctrl_ = value & kCtrlBits; }
  uint32_t ctrl() const { return ctrl_; }
  bool enabled() const { return ctrl_ & 1u; }
  int reserve() const { return int((ctrl_ >> 8) & 0x1F); }
  int high() const { return std::min(int((ctrl_ >> 16) & 0x1F), 16); }
  int low() const { return std::min(int((ctrl_ >> 24) & 0x1F), 16); }
  void write_cfg(int partition, uint32_t value);
  uint32_t cfg(int partition) const;
  int min_level(int partition) const;
  int max_level(int partition) const;
  int mshr_max(int partition) const;
  int level(int partition) const;
  // PF_LEVEL[index]
  uint32_t level_reg(int index) const;

  static int distance(int level);
  static int degree(int level);

  // one training access of a port's line request, in the order of the pushes
  Training train(int port, int partition, uint64_t line);
  uint32_t triggers(int partition) const { return triggers_[size_t(partition)]; }
  const Entry& entry(int port, int index) const { return tables_[size_t(port)][size_t(index)]; }
  int streams() const { return streams_; }

  // the next level by the throttle's rules, before the range of PF_CFG is applied
  static int next_level(int level, uint32_t triggers, uint32_t issued, uint32_t useful, int high, int low);
  // epoch end with the issued and useful counts of the epoch; the trigger counts restart
  void epoch_end(const std::array<uint32_t, 16>& issued, const std::array<uint32_t, 16>& useful);

 private:
  static constexpr uint32_t kCtrlBits = 0x1F1F1F01u;
  int streams_;
  int num_partitions_;
  uint32_t ctrl_ = 0;
  std::array<uint32_t, 16> cfg_{};
  std::array<int, 16> level_{};
  std::array<uint32_t, 16> triggers_{};
  std::array<std::vector<Entry>, kPorts> tables_;
  uint64_t clock_ = 0;
};

class CacheModel {
 public:
  enum ErrType {
    kErrCorrData = 1,
    kErrUncorrData = 2,
    kErrCorrTag = 3,
    kErrUncorrTag = 4,
    kErrDnWriteBack = 5,
    kErrDnFill = 6,
    kErrPoisonFull = 7,
    kErrPart = 8
  };
  enum IrqBit {
    kIrqEccCorr = 0,
    kIrqEccUncorr = 1,
    kIrqDnErr = 2,
    kIrqFatal = 3,
    kIrqPartErr = 4,
    kIrqEpoch = 5,
    kIrqLockDone = 6,
    kIrqMaintDone = 7
  };
  enum MaintOp { kClean = 1, kInvalidate = 2, kCleanInvalidate = 3 };
  enum PreloadOutcome { kLocked, kRelocated, kFilledLocked, kLockedElsewhere, kNoWay, kPreloadFillError };

  struct PartCounters {
    uint32_t occ = 0, hit = 0, miss = 0, wb = 0;
  };

  struct Way {
    bool valid = false;
    bool dirty = false;
    bool locked = false;
    uint8_t poison = 0;
    uint64_t tag = 0;
    int owner = 0;
    LineData data{};
  };

  explicit CacheModel(const ModelConfig& config);

  const ModelConfig& config() const { return config_; }
  void reset();

  // downstream answer for a fill read (write = false) or a write of the line
  void set_downstream(std::function<int(uint64_t line, bool write)> fn) { downstream_ = fn; }
  void add_listener(ModelListener* l) { listeners_.push_back(l); }

  ReadResult read(int port, int id, int partition, const AxiBurst& burst, bool lock);
  WriteResult write(int port, int id, int partition, const AxiBurst& burst, bool lock,
                    const std::vector<std::array<uint8_t, 16>>& wdata,
                    const std::vector<uint16_t>& wstrb);
  LineResult access_line(const LineRequest& req);
  // The next burst installs the misses pending before its line request `index`, for a burst whose
  // later lookups come after the fill passes of its earlier misses.
  void fill_before_request(size_t index) { fill_before_ = index; }
  // While held, the misses of every burst stay pending until release_installs(), as their fill
  // passes do when later bursts are looked up during the fills. A request to a pending line merges
  // into it, except a write behind a read, which installs the line first.
  void hold_installs() { hold_ = true; }
  void release_installs();

  // Poisoned words, which only a test that marks them brings in: the poison table of the
  // downstream master, filled by write-backs of poisoned words and read by fills, and the poisoned
  // words of each cached line. Reads and partial writes of a poisoned word answer SLVERR. A
  // detection in the cache is logged, and a merge into a miss or a fill's own answer is not.
  void mark_memory_poison(uint64_t line, uint8_t words);
  // an uncorrectable error put into a word of a cached line, which then acts as a poisoned word
  void poison_cached_word(uint64_t line, int word);
  // The next miss of the line finds a full eviction buffer entry with this data, which a test has
  // timed, so the data is forwarded and no fill is sent. The model keeps no buffer of its own.
  void forward_next_miss(uint64_t line, const LineData& data) { forwards_[line] = data; }
  uint8_t memory_poison(uint64_t line) const;

  // registers
  void write_shadow_mask(int partition, uint32_t mask);
  uint32_t shadow_mask(int partition) const { return shadow_[partition]; }
  uint32_t active_mask(int partition) const { return active_[partition]; }
  void commit_masks();
  void set_quota(int partition, int quota) { quota_[partition] = quota; }
  int quota(int partition) const { return quota_[partition]; }
  ErrorLog& error_log() { return errors_; }
  void clear_errors();  // ERR_CLEAR
  // any error event; bank, set and way as ERR_INFO reports them
  void log_event(int type, uint64_t line, int bank, int set, int way);

  // utility monitors and epochs
  // rebuilds the monitors for another sampled-set count, which resets them
  void set_sampled_sets(int sets);
  UtilityMonitors& monitors() { return umon_; }
  const UtilityMonitors& monitors() const { return umon_; }
  void umon_bind(int slot, bool enable, int partition) { umon_.bind(slot, enable, partition); }
  void set_auto_alloc(bool on) { auto_alloc_ = on; }
  void set_pool(uint32_t ways) { pool_ = ways & 0xFFFFu; }
  void set_pin(uint32_t ways) { pin_ = ways & 0xFFFFu; }
  void set_min_ways(int partition, int ways) { min_ways_[size_t(partition)] = ways & 31; }
  void set_part_auto(int partition, bool on);
  // PART_CFG[p] as one register write
  void write_part_cfg(int partition, uint32_t value);
  AllocSnapshot alloc_snapshot(const UtilityMonitors::Counters& counts) const;
  // epoch end: copy and halve the counters, run the engine when CTRL.AUTO_ALLOC_EN
  // is set and commit its masks; IRQ_STATUS.EPOCH and STATUS.ALLOC_ERR follow
  AllocResult epoch_end();
  bool alloc_err() const { return alloc_err_; }
  int epochs() const { return epochs_; }

  // per-partition counters
  const PartCounters& counters(int partition) const { return counters_[size_t(partition)]; }
  void clear_counters();  // CNT_CLEAR: HIT, MISS and WB
  uint32_t occupancy_scan(int partition) const;

  // lock engine; addresses are byte addresses, the end inclusive
  PreloadOutcome preload_line(int partition, uint64_t line);
  uint32_t preload(int partition, uint64_t start, uint64_t end);  // returns LOCK_FAIL_CNT
  void release_set(int partition, int bank, int set);
  void release(int partition);
  uint32_t lock_fail_count() const { return lock_fail_; }

  // maintenance engine
  void maint_way(MaintOp op, int bank, int set, int way);
  void maint_range(MaintOp op, uint64_t start, uint64_t end);
  void maint_set_way(MaintOp op, int bank, int set, int way);
  void maint_partition(MaintOp op, int partition);

  // address split
  int bank_of(uint64_t line) const { return int(line & uint64_t(config_.num_banks - 1)); }
  int set_of(uint64_t line) const { return int((line >> bank_bits_) & uint64_t(config_.sets_per_bank - 1)); }
  uint64_t tag_of(uint64_t line) const { return line >> (bank_bits_ + set_bits_); }
  uint64_t line_at(int bank, int set, uint64_t tag) const {
    return (tag << (bank_bits_ + set_bits_)) | (uint64_t(set) << bank_bits_) | uint64_t(bank);
  }

  // state for checks and for tests
  const Way& way(int bank, int set, int w) const { return sets_[index(bank, set)].ways[w]; }
  int rank(int bank, int set, int w) const { return sets_[index(bank, set)].rank[w]; }
  int find_way(uint64_t line) const;
  // the line's data as the cache holds it, or as memory holds it when it is not cached
  LineData line_value(uint64_t line) const;
  void set_locked(uint64_t line, bool locked);
  int choose_victim(int bank, int set, int partition) const;
  const MemImage& memory() const { return memory_; }
  MemImage& memory() { return memory_; }
  std::vector<DownOp> take_down_ops();
  ExclusiveMonitor& monitor() { return monitor_; }
  std::string check_invariants() const;
  const std::vector<std::string>& violations() const { return violations_; }

  struct Stats {
    uint64_t hits = 0, misses = 0, bypasses = 0, write_backs = 0, fill_errors = 0;
  };
  const Stats& stats() const { return stats_; }

 private:
  struct Set {
    std::array<Way, 16> ways{};
    std::array<uint8_t, 16> rank{};
  };
  size_t index(int bank, int set) const { return size_t(bank) * size_t(config_.sets_per_bank) + size_t(set); }
  uint32_t way_bits() const { return (1u << config_.num_ways) - 1u; }
  void touch(Set& s, int w);
  void write_back(int bank, int set, int w, bool count);
  void count_request(int partition, uint64_t line, bool hit);
  void install(int bank, int set, int w, uint64_t line, const LineData& data, bool dirty, int owner,
               uint8_t poison = 0);
  // a write's strobes against poisoned words: whole words are made good, and a partial word
  // answers SLVERR and stays poisoned; returns the words written in part
  static uint8_t merge_poison(uint8_t& poison, uint64_t strobe);
  // the strobes that a downstream write of the line carries, with the table updated
  uint64_t downstream_strobe(uint64_t line, uint64_t strobe, uint8_t poison, bool* partial);
  bool bypass_downstream(uint64_t line, const LineData& data, uint64_t strobe, bool* partial);
  void finish_installs();
  void end_burst(std::vector<LineResult>& lines);
  void log_error(int type, uint64_t line, bool count);
  int downstream(uint64_t line, bool write) const { return downstream_ ? downstream_(line, write) : kOkay; }
  void violation(const std::string& what) { violations_.push_back(what); }

  ModelConfig config_;
  int bank_bits_ = 2;
  int set_bits_ = 8;
  std::vector<Set> sets_;
  std::array<uint32_t, 16> shadow_{};
  std::array<uint32_t, 16> active_{};
  std::array<int, 16> quota_{};
  MemImage memory_;
  ExclusiveMonitor monitor_;
  ErrorLog errors_;
  std::function<int(uint64_t, bool)> downstream_;
  std::vector<ModelListener*> listeners_;
  std::vector<DownOp> down_ops_;
  std::vector<std::string> violations_;
  Stats stats_;
  UtilityMonitors umon_;
  bool auto_alloc_ = false;
  uint32_t pool_ = 0xFFFF;
  uint32_t pin_ = 0;
  std::array<int, 16> min_ways_{};
  uint32_t part_auto_ = 0;
  bool alloc_err_ = false;
  int epochs_ = 0;
  std::array<PartCounters, 16> counters_{};
  uint32_t lock_fail_ = 0;

  // misses of a burst of several lines, installed after its last line request
  struct PendingInstall {
    int bank, set;
    uint64_t line;
    LineData data;
    bool dirty;  // any write merged, whatever its strobes
    int owner;
    uint8_t poison;
    bool has_read;
    uint64_t strobe;  // bytes of the merged writes
  };
  void bypass_fill(const PendingInstall& p);
  std::map<uint64_t, uint8_t> poison_table_;
  std::map<uint64_t, LineData> forwards_;
  bool defer_installs_ = false;
  bool hold_ = false;
  size_t fill_before_ = SIZE_MAX;
  std::vector<PendingInstall> pending_;
  std::vector<std::pair<uint64_t, int>> installed_;
};

}  // namespace sbk
