#pragma once

#include <array>
#include <cstdint>
#include <functional>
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
  uint32_t uncorr_count = 0;
  uint32_t irq_status = 0;
};

class CacheModel {
 public:
  enum ErrType { kErrDnWriteBack = 5, kErrDnFill = 6, kErrPart = 8 };
  enum IrqBit { kIrqDnErr = 2, kIrqPartErr = 4 };

  struct Way {
    bool valid = false;
    bool dirty = false;
    bool locked = false;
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

  // registers
  void write_shadow_mask(int partition, uint32_t mask);
  uint32_t shadow_mask(int partition) const { return shadow_[partition]; }
  uint32_t active_mask(int partition) const { return active_[partition]; }
  void commit_masks();
  void set_quota(int partition, int quota) { quota_[partition] = quota; }
  int quota(int partition) const { return quota_[partition]; }
  ErrorLog& error_log() { return errors_; }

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
  void install(int bank, int set, int w, uint64_t line, const LineData& data, bool dirty, int owner);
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
};

}  // namespace sbk
