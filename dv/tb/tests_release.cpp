#include <algorithm>
#include <array>
#include <cinttypes>
#include <set>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

// partitions 0 to 3 carry the shared traffic
constexpr int kTrafficParts = 4;
constexpr int kLockPart = 4;
constexpr int kReadPart = 5;
constexpr int kBypassPart = 6;

constexpr uint64_t kSharedTag = 0x20;
constexpr uint64_t kReadTag = 0x60;
constexpr uint64_t kExclusiveTag = 0x300;
constexpr uint64_t kErrorTag = 0x500;
constexpr uint64_t kExactTag = 0x900;
constexpr uint64_t kEpoch = 65536;

struct ReleaseSize {
  int shared_per_port;
  int read_per_port;
  int error_per_port;
  int exact_rounds;
  // commits leave every traffic partition a way, so that no exclusive write is a bypass write
  bool keep_ways;
};

// Shared lines take every kind of write from five ports, so only operations that keep data
// (clean, clean and invalidate, correctable errors) touch them. Read lines sit in sets of their
// own that no write reaches, so they also take invalidates and uncorrectable errors, whose loss
// of a clean copy is invisible to the data check. Error lines are reached only through a
// partition with an empty mask and are never cached, so a failed downstream write loses nothing
// that a port was told was written.
class ReleaseMix {
 public:
  ReleaseMix(Harness& h, const ReleaseSize& size) : h_(h), size_(size) {
    const int ways = h.build.num_ways;
    small_ = h.build.num_banks * h.build.sets_per_bank < 64;
    all_ = (1u << ways) - 1;
    lock_ways_ = ways >= 8 ? (0x3u << (ways - 2)) : (0x1u << (ways - 1));
    pool_ = all_ & ~lock_ways_;
    participants_ = ways >= 8 ? 4 : 2;

    if (small_) {
      shared_sets_ = {0, 1, 2};
      read_sets_ = {h.build.sets_per_bank - 1};
    } else {
      shared_sets_ = {1, 4, 7, 10};
      read_sets_ = {40, 43};
      exact_sets_ = {100, 101};
    }
    shared_ = lines_in_sets(h, shared_sets_, kSharedTag, ways + 6);
    read_ = lines_in_sets(h, read_sets_, kReadTag, ways + 2);
    for (int i = 0; i < 15; i++)
      exclusive_.push_back(h.line_in(i % h.build.num_banks, shared_sets_[size_t(i) % shared_sets_.size()],
                                     kExclusiveTag + uint64_t(i)));
    for (int i = 0; i < 8; i++) error_.push_back(h.line_in(i % h.build.num_banks, 2 * i, kErrorTag));
    for (int i = 0; i < 6; i++) {
      if (i % 3 != 2) h.errors.set_read_error(error_[size_t(i)], i % 2 ? kDecErr : kSlvErr);
      if (i % 3 != 0) h.errors.set_write_error(error_[size_t(i)], i % 2 ? kSlvErr : kDecErr);
    }
    for (int i = 0; i < 3; i++) h.errors.set_read_error(shared_[size_t(i * 41) % shared_.size()], kSlvErr);
  }

  void run() {
    configure();
    stress();
    if (h_.hung() || h_.failed()) return;
    finish_engines();
    mark("engines idle");
    final_patrol();
    mark("patrol");
    clean_and_compare();
    mark("clean");
    read_back();
    mark("read back");
    report_registers();
    exact_phase();
    mark("model order");
  }

 private:
  void mark(const char* step) { printf("release stress: %s at cycle %" PRIu64 "\n", step, h_.env.cycle); }

  void configure() {
    for (int p = 0; p < kTrafficParts; p++) h_.write_mask(p, pool_);
    h_.write_mask(kLockPart, lock_ways_);
    h_.write_mask(kReadPart, all_);
    h_.write_mask(kBypassPart, 0);
    h_.commit_masks();
    for (int p = 0; p < kTrafficParts; p++) h_.reg_write(SBK_PART_CFG_OFFSET(p), part_cfg(p, h_.build.mshrs_per_bank));
    for (int s = 0; s < participants_; s++)
      h_.reg_write(SBK_UMON_BIND_OFFSET(s), SBK_UMON_BIND_ENABLE_MASK | uint32_t(s));
    h_.reg_write(SBK_ALLOC_POOL_OFFSET, pool_);
    h_.reg_write(SBK_ALLOC_PIN_OFFSET, 0);
    h_.reg_write(SBK_EPOCH_LEN_OFFSET, 0);
    scrub_interval_ = small_ ? 3 : 2;
    h_.reg_write(SBK_SCRUB_INTERVAL_OFFSET, scrub_interval_);
    h_.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_AUTO_ALLOC_EN_MASK | SBK_CTRL_SCRUB_EN_MASK);
    ctrl_ = SBK_CTRL_AUTO_ALLOC_EN_MASK | SBK_CTRL_SCRUB_EN_MASK;

    for (int p = 0; p < kNumPorts; p++) busy_port_knobs(*h_.ports[size_t(p)]);
    MemKnobs& k = h_.mem->knobs;
    busy_memory_knobs(k, 120);
    k.error_one_beat = true;
    k.exokay = true;
  }

  uint32_t part_cfg(int p, int quota) const {
    const bool auto_on = p < participants_;
    return (uint32_t(quota) & SBK_PART_CFG_MSHR_QUOTA_MASK) | (auto_on ? (1u << SBK_PART_CFG_MIN_WAYS_SHIFT) : 0u) |
           (auto_on ? SBK_PART_CFG_AUTO_MASK : 0u);
  }

  // every line a port write can reach: whole 4 KiB pages of the written lines, or the lines
  // themselves where every burst stays in its line
  bool writable(uint64_t line) const {
    auto reach = [&](const std::vector<uint64_t>& lines) {
      for (uint64_t l : lines)
        if (small_ ? l == line : (l >> 6) == (line >> 6)) return true;
      return false;
    };
    return reach(shared_) || reach(exclusive_) || reach(error_);
  }

  bool is_error_line(uint64_t line) const { return std::find(error_.begin(), error_.end(), line) != error_.end(); }

  std::vector<TrafficMix> shared_mixes() const {
    std::vector<TrafficMix> mixes(kNumPorts);
    for (int p = 0; p < kNumPorts; p++) {
      TrafficMix& m = mixes[size_t(p)];
      m.lines = shared_;
      m.partitions = {p % kTrafficParts, (p + 1) % kTrafficParts};
      m.within_line = small_;
      m.exclusive_pair = 0.03;
      m.exclusive_shared = 0.01;
      m.exclusive_lines = exclusive_;
    }
    return mixes;
  }

  std::vector<TrafficMix> read_mixes() const {
    std::vector<TrafficMix> mixes(kNumPorts);
    for (TrafficMix& m : mixes) {
      m.lines = read_;
      m.partitions = {kReadPart};
      m.write_share = 0.0;
      m.within_line = small_;
    }
    return mixes;
  }

  // the I/O port and port 3 reach the error lines; a partition outside the build joins where one
  // exists
  std::vector<TrafficMix> error_mixes() const {
    std::vector<TrafficMix> mixes(kNumPorts);
    for (int p = 3; p < kNumPorts; p++) {
      TrafficMix& m = mixes[size_t(p)];
      m.lines = error_;
      m.partitions = {kBypassPart};
      if (h_.build.num_partitions < 16) m.partitions.push_back(h_.build.num_partitions);
      m.within_line = small_;
    }
    return mixes;
  }

  // Stress

  void stress() {
    TrafficRunner shared(h_, shared_mixes());
    TrafficRunner reads(h_, read_mixes());
    TrafficRunner errors(h_, error_mixes());
    shared.start(size_.shared_per_port);
    reads.start(size_.read_per_port);
    errors.start(size_.error_per_port);
    const uint64_t start = h_.env.cycle;
    next_action_ = start + 200;
    next_flip_ = start + 50;
    while (!(shared.finished() && reads.finished() && errors.finished())) {
      if (h_.hung()) return;
      if (h_.env.cycle - start > 8000000) {
        h_.env.fail("release stress: traffic not finished after 8000000 cycles");
        return;
      }
      shared.step();
      reads.step();
      errors.step();
      background();
      h_.tick();
    }
    if (!h_.drain()) return;
    issued_ = shared.issued + reads.issued + errors.issued;
    exclusive_ok_ = shared.exclusive_ok;
    error_issued_ = errors.issued;
    printf("release stress: %" PRIu64 " transactions (%" PRIu64 " shared, %" PRIu64 " read lines, %" PRIu64
           " error lines), %" PRIu64 " exclusive pairs succeeded, %" PRIu64 " cycles\n",
           issued_, shared.issued, reads.issued, errors.issued, exclusive_ok_, h_.env.cycle - start);
    if (size_.shared_per_port >= 200 && exclusive_ok_ == 0) h_.env.fail("release stress: no exclusive pair completed");
  }

  void background() {
    if (h_.env.cycle >= next_flip_) {
      next_flip_ = h_.env.cycle + (small_ ? 61 : 97);
      inject();
    }
    epoch_watch();
    if (h_.env.cycle < next_action_ || !h_.apb->idle() || apb_waiting_) return;
    next_action_ = h_.env.cycle + 150 + h_.env.rng() % 250;
    apb_waiting_ = true;
    h_.reg_read_async(SBK_STATUS_OFFSET, [this](uint32_t v, bool, uint64_t) {
      apb_waiting_ = false;
      act(v);
    });
  }

  // one register action, chosen with the engine state just read
  void act(uint32_t status) {
    const bool lock_busy = status & SBK_STATUS_LOCK_BUSY_MASK;
    const bool maint_busy = status & SBK_STATUS_MAINT_BUSY_MASK;
    const uint64_t pick = h_.env.rng() % 20;
    if (pick < 3) {
      if (in_blackout()) return;
      for (int p = 0; p < kTrafficParts; p++) {
        uint32_t m = uint32_t(h_.env.rng()) & pool_;
        if (h_.env.chance(0.1)) m = 0;
        if (size_.keep_ways && !m) m = pool_;
        h_.reg_write_async(SBK_MASK_SHADOW_OFFSET(p), m);
      }
      h_.reg_write_async(SBK_COMMIT_OFFSET, 1);
      last_commit_ = h_.env.cycle;
      commits_++;
    } else if (pick < 5) {
      const int p = int(h_.env.rng() % kTrafficParts);
      // 0 acts as 1, and a value above MSHRS_PER_BANK as MSHRS_PER_BANK
      const int quota = int(h_.env.rng() % uint64_t(h_.build.mshrs_per_bank + 2));
      h_.reg_write_async(SBK_PART_CFG_OFFSET(p), part_cfg(p, quota));
      quota_writes_++;
    } else if (pick < 8) {
      if (lock_busy) return;
      const uint64_t first = shared_[h_.env.rng() % shared_.size()];
      const uint64_t last = first + h_.env.rng() % 16;
      for (uint64_t l = first; l <= last; l++)
        if (is_error_line(l)) return;
      write_range(SBK_LOCK_START_LO_OFFSET, byte_addr(first) + h_.env.rng() % 64, line_end(last) - h_.env.rng() % 64);
      h_.reg_write_async(SBK_LOCK_CMD_OFFSET, uint32_t(kPreload) | (uint32_t(kLockPart) << SBK_LOCK_CMD_PARTITION_SHIFT));
      preloads_++;
      lock_sent_ = true;
    } else if (pick < 10) {
      // a SUSPEND is accepted while the engine is busy, a RELEASE only when it is idle
      const bool suspend = lock_busy || h_.env.chance(0.3);
      h_.reg_write_async(SBK_LOCK_CMD_OFFSET, uint32_t(suspend ? kSuspend : kRelease) |
                                                  (uint32_t(kLockPart) << SBK_LOCK_CMD_PARTITION_SHIFT));
      (suspend ? suspends_ : releases_)++;
      lock_sent_ = true;
    } else if (pick < 13) {
      if (maint_busy) return;
      const bool drop = h_.env.chance(0.35);
      const std::vector<uint64_t>& from = drop ? read_ : shared_;
      const uint64_t first = from[h_.env.rng() % from.size()];
      const uint64_t last = first + h_.env.rng() % 24;
      for (uint64_t l = first; l <= last && drop; l++)
        if (writable(l)) return;
      write_range(SBK_MAINT_START_LO_OFFSET, byte_addr(first) + h_.env.rng() % 64, line_end(last) - h_.env.rng() % 64);
      const int op = drop ? kInvalidate : (h_.env.chance(0.5) ? kClean : kCleanInvalidate);
      h_.reg_write_async(SBK_MAINT_CMD_OFFSET, (uint32_t(op) << SBK_MAINT_CMD_OP_SHIFT) |
                                                   (uint32_t(kRange) << SBK_MAINT_CMD_SCOPE_SHIFT));
      maint_range_[size_t(op)]++;
      maint_sent_ = true;
    } else if (pick < 16) {
      if (maint_busy) return;
      const bool drop = h_.env.chance(0.35);
      const uint64_t line = drop ? read_[h_.env.rng() % read_.size()] : shared_[h_.env.rng() % shared_.size()];
      const int bank = h_.model->bank_of(line), set = h_.model->set_of(line);
      const int way = int(h_.env.rng() % uint64_t(h_.build.num_ways));
      const int op = drop ? kInvalidate : (h_.env.chance(0.5) ? kClean : kCleanInvalidate);
      h_.reg_write_async(SBK_MAINT_CMD_OFFSET, (uint32_t(op) << SBK_MAINT_CMD_OP_SHIFT) |
                                                   (uint32_t(kSetWay) << SBK_MAINT_CMD_SCOPE_SHIFT) |
                                                   Harness::maint_target(0, bank, set, way));
      maint_set_way_[size_t(op)]++;
      maint_sent_ = true;
    } else if (pick == 16) {
      if (maint_busy) return;
      const int p = int(h_.env.rng() % (kTrafficParts + 1));
      h_.reg_write_async(SBK_MAINT_CMD_OFFSET, (uint32_t(kClean) << SBK_MAINT_CMD_OP_SHIFT) |
                                                   (uint32_t(kPartition) << SBK_MAINT_CMD_SCOPE_SHIFT) |
                                                   Harness::maint_target(p, 0, 0, 0));
      maint_partition_++;
      maint_sent_ = true;
    } else if (pick == 17) {
      uint32_t w = 0;
      for (int s = 0; s < 6; s++) w |= uint32_t(h_.env.rng() % 16) << (4 * s);
      h_.reg_write_async(SBK_WEIGHT_OFFSET, w);
      weight_writes_++;
    } else if (pick == 18) {
      scrub_interval_ = 1 + uint32_t(h_.env.rng() % 4);
      h_.reg_write_async(SBK_SCRUB_INTERVAL_OFFSET, scrub_interval_);
    } else {
      // scrubbing pauses for a while and resumes where it stopped
      ctrl_ ^= SBK_CTRL_SCRUB_EN_MASK;
      h_.reg_write_async(SBK_CTRL_OFFSET, ctrl_);
      scrub_toggles_++;
    }
    actions_++;
  }

  void write_range(uint32_t lo, uint64_t start, uint64_t end) {
    h_.reg_write_async(lo, uint32_t(start));
    h_.reg_write_async(lo + 4, uint32_t(start >> 32) & 0xFFu);
    h_.reg_write_async(lo + 8, uint32_t(end));
    h_.reg_write_async(lo + 12, uint32_t(end >> 32) & 0xFFu);
  }

  // Error injection. A tag entry or data word is flipped once at most, so that single errors
  // never add up to a double one. Double errors go to read sets only, and every read line of
  // that set may then answer SLVERR.
  void inject() {
    const bool dbl = doubles_ < 8 && h_.env.chance(0.15);
    const bool to_read = dbl || h_.env.chance(0.3);
    const std::vector<uint64_t>& from = to_read ? read_ : shared_;
    const uint64_t line = from[h_.env.rng() % from.size()];
    const int bank = h_.model->bank_of(line), set = h_.model->set_of(line);
    const int way = int(h_.env.rng() % uint64_t(h_.build.num_ways));
    const bool tag = h_.env.chance(0.4);
    const int word = tag ? 8 : int(h_.env.rng() % 8);
    const uint64_t key = (uint64_t(bank) << 16) | (uint64_t(set) << 8) | (uint64_t(way) << 4) | uint64_t(word);
    if (!flipped_.insert(key).second) return;
    const int width = tag ? h_.tag_entry_bits() : 72;
    const int first = int(h_.env.rng() % uint64_t(width));
    auto flip = [&](int bit) { tag ? h_.flip_tag_bit(bank, set, way, bit) : h_.flip_data_bit(bank, set, way, word, bit); };
    flip(first);
    if (!dbl) {
      (tag ? tag_singles_ : data_singles_)++;
      return;
    }
    flip((first + 1 + int(h_.env.rng() % uint64_t(width - 1))) % width);
    doubles_++;
    (tag ? tag_doubles_ : data_doubles_)++;
    poisoned_.insert(key);
    for (uint64_t l : read_)
      if (h_.model->bank_of(l) == bank && h_.model->set_of(l) == set) h_.errors.set_ecc_line(l);
  }

  // Allocation engine. Software commits stop 2,000 cycles ahead of each epoch end, so that the
  // masks read after the engine has finished are its own: the pool shared out among the
  // participants, each way to exactly one, and every participant at its minimum of one way.
  uint64_t next_epoch_end() const {
    const uint64_t base = h_.init_done_cycle();
    return base + ((h_.env.cycle - base) / kEpoch + 1) * kEpoch;
  }

  bool in_blackout() const {
    const uint64_t end = next_epoch_end();
    return end - h_.env.cycle < 2000 || checking_epoch_;
  }

  void epoch_watch() {
    if (checking_epoch_ || h_.env.cycle < h_.init_done_cycle() + kEpoch) return;
    const uint64_t since = (h_.env.cycle - h_.init_done_cycle()) % kEpoch;
    if (since != 400) return;
    if (h_.env.cycle - last_commit_ < 2000 + 400) return;
    checking_epoch_ = true;
    poll_alloc();
  }

  void poll_alloc() {
    h_.reg_read_async(SBK_STATUS_OFFSET, [this](uint32_t v, bool, uint64_t) {
      if (v & SBK_STATUS_ALLOC_BUSY_MASK) {
        poll_alloc();
        return;
      }
      if (v & SBK_STATUS_ALLOC_ERR_MASK) h_.env.fail("epoch %d: STATUS.ALLOC_ERR with minima that fit the pool", epochs_checked_);
      auto masks = std::make_shared<std::vector<uint32_t>>();
      for (int p = 0; p < participants_; p++)
        h_.reg_read_async(SBK_MASK_ACTIVE_OFFSET(p), [this, masks](uint32_t m, bool, uint64_t) {
          masks->push_back(m);
          if (int(masks->size()) == participants_) check_alloc(*masks);
        });
    });
  }

  void check_alloc(const std::vector<uint32_t>& masks) {
    uint32_t seen = 0;
    bool ok = true;
    for (int p = 0; p < participants_; p++) {
      const uint32_t mine = masks[size_t(p)] & pool_;
      if (mine & seen) ok = false;
      if (__builtin_popcount(mine) < 1) ok = false;
      seen |= mine;
    }
    if (seen != pool_) ok = false;
    if (!ok) {
      std::string s;
      char buf[16];
      for (uint32_t m : masks) snprintf(buf, sizeof buf, " %04x", m), s += buf;
      h_.env.fail("epoch %d: active masks%s do not share out the pool %04x one way to one participant", epochs_checked_,
                  s.c_str(), pool_);
    }
    h_.reg_write_async(SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_EPOCH_MASK);
    epochs_checked_++;
    checking_epoch_ = false;
  }

  // Closing checks

  void finish_engines() {
    if (lock_sent_) h_.wait_done(SBK_LOCK_STATUS_OFFSET, 400000, "last lock command");
    if (maint_sent_) h_.wait_done(SBK_MAINT_STATUS_OFFSET, 400000, "last maintenance command");
    h_.run_until([&] { return !checking_epoch_; }, 20000, "epoch check");
    ctrl_ = SBK_CTRL_SCRUB_EN_MASK;
    h_.reg_write(SBK_CTRL_OFFSET, ctrl_);
    h_.run_until([&] { return !(h_.reg_read(SBK_STATUS_OFFSET) & SBK_STATUS_ALLOC_BUSY_MASK); }, 20000,
                 "allocation engine idle");
    printf("release stress: %d register actions: %d commits, %d quota writes, %d preloads, %d releases, %d suspends, "
           "range maintenance %d/%d/%d, set-way maintenance %d/%d/%d (clean/invalidate/clean-invalidate), %d by "
           "partition, %d weight writes, %d scrub toggles; %d epochs checked\n",
           actions_, commits_, quota_writes_, preloads_, releases_, suspends_, maint_range_[1], maint_range_[2],
           maint_range_[3], maint_set_way_[1], maint_set_way_[2], maint_set_way_[3], maint_partition_, weight_writes_,
           scrub_toggles_, epochs_checked_);
    printf("release stress: injected %d single tag, %d single data, %d double tag, %d double data errors\n",
           tag_singles_, data_singles_, tag_doubles_, data_doubles_);
  }

  // A patrol with the ports idle corrects every single error left in a tag entry or in a valid
  // way, and invalidates the uncorrectable entries.
  void final_patrol() {
    if (h_.hung()) return;
    h_.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
    const uint64_t patrol = uint64_t(h_.build.sets_per_bank) * uint64_t(h_.build.num_ways);
    h_.run(patrol + patrol / 4 + 200);
    ctrl_ = 0;
    if (!stop_scrubber(h_)) return;
    std::vector<std::pair<int, int>> places;
    for (const auto* lines : {&shared_, &read_})
      for (uint64_t l : *lines) places.push_back({h_.model->bank_of(l), h_.model->set_of(l)});
    std::sort(places.begin(), places.end());
    places.erase(std::unique(places.begin(), places.end()), places.end());
    const int valid_bit = h_.tag_data_bits() - 7;
    int rows = 0, words = 0;
    for (const auto& bs : places) {
      const std::string row = h_.check_tag_row(bs.first, bs.second);
      if (!row.empty()) h_.env.fail("after a patrol with the ports idle: %s", row.c_str());
      rows++;
      for (int way = 0; way < h_.build.num_ways; way++) {
        if (!((h_.tag_entry(bs.first, bs.second, way) >> valid_bit) & 1)) continue;
        for (int word = 0; word < 8; word++) {
          const uint64_t key = (uint64_t(bs.first) << 16) | (uint64_t(bs.second) << 8) | (uint64_t(way) << 4) | uint64_t(word);
          if (poisoned_.count(key)) continue;
          int check = 0;
          const uint64_t data = h_.data_word(bs.first, bs.second, way, word, &check);
          words++;
          if (check != secded64_check(data))
            h_.env.fail("after a patrol with the ports idle: bank %d set %d way %d word %d holds %016llx/%02x, not a "
                        "codeword", bs.first, bs.second, way, word, (unsigned long long)data, check);
        }
      }
    }
    printf("release stress: %d tag rows and %d data words of valid ways checked after the patrol\n", rows, words);
  }

  // Every line a port wrote is cleaned, and memory must then hold, byte for byte, a value that
  // the scoreboard allows for a read at this point.
  void clean_and_compare() {
    if (h_.hung()) return;
    std::set<uint64_t> tags;
    for (const auto* lines : {&shared_, &exclusive_})
      for (uint64_t l : *lines) tags.insert(l >> 6);
    for (uint64_t page : tags)
      if (!h_.maint_command(kClean, kRange, 0, page << 12, (page << 12) + 4095, 400000)) return;
    if (!h_.quiesce()) return;
    uint64_t bytes = 0;
    for (const auto* lines : {&shared_, &exclusive_, &error_}) {
      for (uint64_t l : *lines) {
        for (int b = 0; b < 64; b++) {
          const uint64_t addr = byte_addr(l) + uint64_t(b);
          const std::vector<uint8_t> legal = h_.sb->legal_values(addr, h_.env.cycle, h_.env.cycle);
          bytes++;
          if (std::find(legal.begin(), legal.end(), h_.mem->image.byte(addr)) != legal.end()) continue;
          h_.env.fail("after a clean of every written line: memory byte 0x%llx is %02x, not a value the writes allow",
                      (unsigned long long)addr, h_.mem->image.byte(addr));
          return;
        }
      }
    }
    printf("release stress: %" PRIu64 " memory bytes checked after the clean\n", bytes);
  }

  void read_back() {
    if (h_.hung()) return;
    std::vector<TxnPtr> reads;
    int n = 0;
    for (const auto* lines : {&shared_, &exclusive_, &read_})
      for (uint64_t l : *lines) reads.push_back(h_.make_read(n++ % kNumPorts, 3, kReadPart, line_burst(l)));
    run_concurrent(h_, reads, 2000000);
  }

  void report_registers() {
    if (h_.hung()) return;
    h_.run(32);
    const uint32_t irq = h_.reg_read(SBK_IRQ_STATUS_OFFSET);
    const uint32_t corrected = h_.reg_read(SBK_ERR_CORR_CNT_OFFSET);
    const uint32_t uncorrected = h_.reg_read(SBK_ERR_UNCORR_CNT_OFFSET);
    printf("release stress: IRQ_STATUS 0x%02x, ERR_CORR_CNT %u, ERR_UNCORR_CNT %u\n", irq, corrected, uncorrected);
    // no poisoned word is ever written back, so the poison table is never full
    if (irq & SBK_IRQ_STATUS_FATAL_MASK) h_.env.fail("IRQ_STATUS.FATAL is set");
    if (tag_singles_ >= 3 && corrected == 0) h_.env.fail("ERR_CORR_CNT is 0 after %d single tag errors", tag_singles_);
    if (doubles_ >= 2 && uncorrected == 0) h_.env.fail("ERR_UNCORR_CNT is 0 after %d double errors", doubles_);
    if (error_issued_ >= 40 && !(irq & SBK_IRQ_STATUS_DN_ERR_MASK))
      h_.env.fail("IRQ_STATUS.DN_ERR is 0 after %" PRIu64 " bursts to lines with downstream errors", error_issued_);
    const bool part_errors = h_.build.num_partitions < 16 && error_issued_ >= 40;
    if (part_errors && !(irq & SBK_IRQ_STATUS_PART_ERR_MASK))
      h_.env.fail("IRQ_STATUS.PART_ERR is 0 after bursts with a partition outside the build");
    if (h_.build.num_partitions == 16 && (irq & SBK_IRQ_STATUS_PART_ERR_MASK))
      h_.env.fail("IRQ_STATUS.PART_ERR is set with no partition outside the build");
  }

  // After the stress the model is reset, and sets that the stress left empty take requests one
  // at a time in model order, with their downstream traffic compared: a leaked miss entry,
  // buffer entry, poison mark or lock shows here.
  void exact_phase() {
    if (h_.hung() || h_.failed()) return;
    h_.errors.clear();
    const int ways = h_.build.num_ways;
    std::vector<std::pair<int, int>> places;
    if (exact_sets_.empty()) {
      for (int b = 0; b < h_.build.num_banks; b++)
        for (int s = 0; s < h_.build.sets_per_bank; s++) {
          places.push_back({b, s});
          for (int w = 0; w < ways; w++)
            if (!h_.maint_command(kCleanInvalidate, kSetWay, Harness::maint_target(0, b, s, w))) return;
        }
    } else {
      for (int b = 0; b < h_.build.num_banks; b++)
        for (int s : exact_sets_) places.push_back({b, s});
    }
    if (!h_.quiesce()) return;
    h_.model->reset();
    h_.model->memory() = h_.mem->image;
    for (int p = 0; p < kTrafficParts; p++) {
      h_.reg_write(SBK_PART_CFG_OFFSET(p), uint32_t(h_.build.mshrs_per_bank));
      h_.model->write_part_cfg(p, uint32_t(h_.build.mshrs_per_bank));
    }
    set_masks(h_, {{0, all_}, {1, pool_}, {kLockPart, lock_ways_}});
    h_.reg_write(SBK_WEIGHT_OFFSET, SBK_WEIGHT_RESET);
    int ops = 0;
    for (int round = 0; round < size_.exact_rounds && !h_.hung(); round++) {
      const auto& bs = places[h_.env.rng() % places.size()];
      // at most ways - 1 lines per set, so that every victim is an invalid way and the ranks the
      // stress left play no part
      const uint64_t line = h_.line_in(bs.first, bs.second, kExactTag + h_.env.rng() % uint64_t(ways - 1));
      const int port = int(h_.env.rng() % kNumPorts);
      const int part = int(h_.env.rng() % 2);
      const uint64_t pick = h_.env.rng() % 8;
      if (pick < 2) {
        h_.exact_line_write(port, 1, part, line, h_.env.rng() | 1);
      } else if (pick < 4) {
        h_.exact_line_read(port, 2, part, line);
      } else if (pick == 4) {
        AxiBurst b = burst_at(byte_addr(line) + (h_.env.rng() % 4) * 16, 0, 4, kIncr);
        h_.exact_read(port, 5, part, b, true);
        exact_write_random(h_, port, 5, part, b, false, true);
      } else if (pick == 5) {
        exact_preload(h_, kLockPart, byte_addr(line), line_end(line));
      } else if (pick == 6) {
        exact_release(h_, kLockPart);
      } else {
        exact_maint(h_, h_.env.chance(0.5) ? kClean : kCleanInvalidate, kRange, 0, 0, 0, 0, byte_addr(line),
                    line_end(line));
      }
      ops++;
    }
    printf("release stress: %d operations in model order after the stress\n", ops);
  }

  Harness& h_;
  ReleaseSize size_;
  bool small_ = false;
  uint32_t all_ = 0, lock_ways_ = 0, pool_ = 0;
  int participants_ = 0;
  std::vector<int> shared_sets_, read_sets_, exact_sets_;
  std::vector<uint64_t> shared_, read_, exclusive_, error_;
  std::set<uint64_t> flipped_, poisoned_;

  uint64_t next_action_ = 0, next_flip_ = 0, last_commit_ = 0;
  bool apb_waiting_ = false;
  bool lock_sent_ = false, maint_sent_ = false;
  bool checking_epoch_ = false;
  uint32_t ctrl_ = 0, scrub_interval_ = 1;
  int actions_ = 0, commits_ = 0, quota_writes_ = 0, preloads_ = 0, releases_ = 0, suspends_ = 0;
  std::array<int, 4> maint_range_{}, maint_set_way_{};
  int maint_partition_ = 0, weight_writes_ = 0, scrub_toggles_ = 0, epochs_checked_ = 0;
  int tag_singles_ = 0, data_singles_ = 0, tag_doubles_ = 0, data_doubles_ = 0, doubles_ = 0;
  uint64_t issued_ = 0, exclusive_ok_ = 0, error_issued_ = 0;
};

}  // namespace

// the short forms for CI, and the long ones for make test-long, which pass at least one epoch
// end of the allocation engine
static void run_release_mix(Harness& h, bool keep_ways, bool long_form) {
  const bool small = h.build.num_banks * h.build.sets_per_bank < 64;
  ReleaseSize size = long_form ? (small ? ReleaseSize{6000, 2000, 400, 150, keep_ways} : ReleaseSize{8000, 2000, 400, 150, keep_ways})
                               : (small ? ReleaseSize{450, 150, 45, 30, keep_ways} : ReleaseSize{200, 60, 20, 8, keep_ways});
  ReleaseMix mix(h, size);
  mix.run();
}

static void release_mix(Harness& h) { run_release_mix(h, false, false); }
SBK_TEST("top_release_mix", release_mix);

// the same mix without exclusive writes that become bypass writes
static void release_mix_kept(Harness& h) { run_release_mix(h, true, false); }
SBK_TEST("top_release_mix_kept", release_mix_kept);

static void release_mix_long(Harness& h) { run_release_mix(h, false, true); }
SBK_TEST("top_release_mix_long", release_mix_long);

static void release_mix_kept_long(Harness& h) { run_release_mix(h, true, true); }
SBK_TEST("top_release_mix_kept_long", release_mix_kept_long);

// Exclusive pairs of a partition whose active mask is empty, one at a time in model order. The
// write misses, so it is a bypass write, which is performed when its downstream B returns
// (interface specification, sections Lookup and allocation and Exclusive accesses). A second
// exclusive write of the pair then finds no reservation.
static void release_exclusive_bypass(Harness& h) {
  set_masks(h, {{0, 0}});
  std::vector<uint64_t> lines;
  for (int n = 0; n < 4 && !h.hung(); n++) {
    const uint64_t line = h.line_in(n % h.build.num_banks, 3 + n, 0x700);
    lines.push_back(line);
    const AxiBurst b = burst_at(byte_addr(line) + 16 * uint64_t(n), 0, 4, kIncr);
    ReadResult r;
    WriteResult first, second;
    h.exact_read(n, 13, 0, b, true, &r);
    exact_write_random(h, n, 13, 0, b, false, true, &first);
    exact_write_random(h, n, 13, 0, b, false, true, &second);
    printf("exclusive pair %d with an empty mask: RRESP %d, BRESP %d, then %d (model)\n", n, r.beat_resp[0],
           first.bresp, second.bresp);
  }
  for (uint64_t line : lines) h.exact_line_read(4, 1, 1, line);
}
SBK_TEST("top_release_exclusive_bypass", release_exclusive_bypass);

// An uncorrectable tag entry whose stored valid bit reads 0 is invalidated without a decrement of
// OCC (interface specification, section Ownership and counters), so OCC then counts one line
// more than is held. Partition 0 fills every way of every set, the entry of one line gets its
// valid bit and one tag bit flipped, a read of that line is answered SLVERR, and a second read
// brings the line back, after which OCC[0] must read the capacity plus one.
static void release_occ_after_tag_error(Harness& h) {
  const int banks = h.build.num_banks, sets = h.build.sets_per_bank, ways = h.build.num_ways;
  const uint32_t capacity = uint32_t(banks * sets * ways);
  if (capacity > 256) {
    h.env.fail("top_release_occ_after_tag_error fills the whole cache and needs a build of at most 256 lines");
    return;
  }
  std::vector<TxnPtr> fill;
  int n = 0;
  for (int b = 0; b < banks; b++)
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < ways; t++) fill.push_back(h.make_read(n++ % kNumPorts, 1, 0, line_burst(h.line_in(b, s, 0x40 + uint64_t(t)))));
  if (!run_concurrent(h, fill) || !h.quiesce()) return;
  h.run(32);
  h.expect_reg(SBK_OCC_OFFSET(0), capacity, "OCC[0] with every way filled");

  const uint64_t x = h.line_in(0, 0, 0x40);
  const int tag_bits = h.tag_data_bits() - 7;
  const uint64_t tag_mask = (1ull << tag_bits) - 1;
  int way = -1;
  for (int w = 0; w < ways && way < 0; w++) {
    const uint64_t e = h.tag_entry(0, 0, w);
    if (((e >> tag_bits) & 1) && (e & tag_mask) == h.model->tag_of(x)) way = w;
  }
  if (way < 0) {
    h.env.fail("no valid tag entry holds line %llx", (unsigned long long)x);
    return;
  }
  h.flip_tag_bit(0, 0, way, tag_bits);
  h.flip_tag_bit(0, 0, way, 0);
  for (int t = 0; t < ways; t++) h.errors.set_ecc_line(h.line_in(0, 0, 0x40 + uint64_t(t)));

  TxnPtr first = h.make_read(0, 2, 0, line_burst(x));
  h.issue(first);
  if (!h.run_until([&] { return first->done; }, 10000, "read that meets the entry")) return;
  if (first->rresp[0] != kSlvErr) h.env.fail("read of line %llx that meets its double tag error: RRESP %d, expected SLVERR",
                                              (unsigned long long)x, first->rresp[0]);
  TxnPtr second = h.make_read(0, 2, 0, line_burst(x));
  h.issue(second);
  if (!h.run_until([&] { return second->done; }, 10000, "read that brings the line back")) return;
  if (!h.quiesce()) return;
  h.run(32);
  h.expect_reg(SBK_OCC_OFFSET(0), capacity + 1, "OCC[0] after the entry was invalidated without a decrement and refilled");
  h.expect_reg(SBK_ERR_UNCORR_CNT_OFFSET, 1, "one uncorrectable tag entry");
}
SBK_TEST("top_release_occ_after_tag_error", release_occ_after_tag_error);

}  // namespace sbk
