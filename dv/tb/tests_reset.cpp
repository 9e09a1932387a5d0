#include <algorithm>
#include <cinttypes>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "sbk_llc_regs.h"
#include "test_util.h"
#include "traffic.h"

namespace sbk {

namespace {

enum class State {
  kPreload,
  kRelease,
  kMaintRange,
  kMaintSetWay,
  kMaintPartition,
  kScrub,
  kCommit,
  kErrorLog,
  kApbTaken,
  kApbAccess,
  kEvictions,
  kFills,
  kExclusive,
  kHalfBursts,
  kEpochEnd,
  kAllocBusy,
  kAllocCommit,
};

const char* state_name(State s) {
  switch (s) {
    case State::kPreload: return "preload running";
    case State::kRelease: return "release running";
    case State::kMaintRange: return "maintenance walk by range";
    case State::kMaintSetWay: return "maintenance by set and way";
    case State::kMaintPartition: return "maintenance walk by partition";
    case State::kScrub: return "scrub running";
    case State::kCommit: return "mask COMMIT pending";
    case State::kErrorLog: return "error log captured, interrupts pending";
    case State::kApbTaken: return "APB write taking effect";
    case State::kApbAccess: return "APB write in its access phase";
    case State::kEvictions: return "eviction buffer full of write-backs";
    case State::kFills: return "fills outstanding";
    case State::kExclusive: return "exclusive reservations held";
    case State::kHalfBursts: return "write bursts half accepted";
    case State::kEpochEnd: return "epoch end";
    case State::kAllocBusy: return "allocation engine busy";
    case State::kAllocCommit: return "allocation engine commit";
  }
  return "unknown";
}

constexpr int kEvictEntries = int((SBK_BUILD1_RESET & SBK_BUILD1_EB_ENTRIES_MASK) >> SBK_BUILD1_EB_ENTRIES_SHIFT);
constexpr uint64_t kEpochMin = 65536;

// IDs 0 to 12 carry the background traffic
constexpr int kHeldId = 13;
constexpr int kExclusiveId = 14;

// how rst_n falls: in a chosen cycle, in the cycle in which an APB write takes effect, or in the
// access phase of an APB write
struct ResetPoint {
  enum Kind { kNow, kWriteTaken, kWriteInAccess } kind = kNow;
  uint32_t addr = 0;
  uint32_t data = 0;
};

class ResetRun {
 public:
  explicit ResetRun(Harness& h) : h_(h) {
    std::vector<int> sets;
    for (int s = 0; s < 6; s++) sets.push_back(1 + 4 * s);
    pool_ = lines_in_sets(h, sets, 0x40, h.build.num_ways + 4);
  }

  void round(State s);
  int rounds() const { return round_; }
  // cycles for which rst_n is low
  void low_cycles(int lo, int hi) {
    min_low_ = lo;
    max_low_ = hi;
  }

 private:
  uint32_t ways() const { return (1u << h_.build.num_ways) - 1u; }
  int parts() const { return std::min(4, h_.build.num_partitions); }
  void memory_knobs();
  void start_background(double write_share, const std::vector<uint64_t>* lines = nullptr);
  void stop_background();
  void require(bool cond, const char* what);
  void dirty_registers();
  ResetPoint bring(State s);
  ResetPoint engine_command(uint32_t addr, uint32_t cmd, uint32_t status_addr, uint32_t busy_mask,
                            uint64_t max_delay);
  void wait_epoch_end(int64_t offset);
  void do_reset(const ResetPoint& at);
  void issue_first();
  void check_first();
  void check_registers();
  void short_run();

  Harness& h_;
  std::vector<uint64_t> pool_;
  std::unique_ptr<TrafficRunner> runner_;
  int round_ = 0;
  int min_low_ = 2;
  int max_low_ = 12;
  State state_ = State::kPreload;
  std::string seen_;
  bool hold_ = false;
  size_t mark_ = 0;
  std::vector<TxnPtr> reserved_;  // exclusive reads holding a reservation when rst_n falls
  std::vector<TxnPtr> held_;      // write bursts stopped part way when rst_n falls
  std::vector<TxnPtr> first_;     // presented from the first cycle after the reset
};

void ResetRun::memory_knobs() {
  MemKnobs& k = h_.mem->knobs;
  k = MemKnobs{};
  k.ar_ready = 0.8;
  k.aw_ready = 0.8;
  k.w_ready = 0.8;
  k.r_idle = 0.1;
  k.read_latency_min = 10;
  k.read_latency_max = 80;
  k.write_latency_min = 5;
  k.write_latency_max = 60;
  k.interleave = true;
}

void ResetRun::start_background(double write_share, const std::vector<uint64_t>* lines) {
  std::vector<TrafficMix> mixes;
  for (int p = 0; p < kNumPorts; p++) {
    busy_port_knobs(*h_.ports[size_t(p)]);
    TrafficMix m;
    m.lines = lines ? *lines : pool_;
    m.partitions = {p % parts()};
    m.write_share = write_share;
    mixes.push_back(m);
  }
  runner_ = std::make_unique<TrafficRunner>(h_, mixes);
  runner_->start(1 << 30);
  h_.on_cycle = [this] { runner_->step(); };
}

void ResetRun::stop_background() {
  h_.on_cycle = nullptr;
  runner_.reset();
  for (auto& p : h_.ports) busy_port_knobs(*p);
}

void ResetRun::require(bool cond, const char* what) {
  if (!cond) h_.env.fail("reset round %d (%s): state not reached before the reset: %s", round_, state_name(state_), what);
}

// registers away from their reset values, so that the reset has something to undo
void ResetRun::dirty_registers() {
  Env& e = h_.env;
  const int p = int(e.rand_range(0, uint64_t(parts() - 1)));
  h_.reg_write(SBK_WEIGHT_OFFSET, uint32_t(e.rng()) & 0x00FFFFFFu);
  h_.reg_write(SBK_EPOCH_LEN_OFFSET, 0x00200000u | (uint32_t(e.rng()) & 0xFFFFu));
  h_.reg_write(SBK_ALLOC_POOL_OFFSET, uint32_t(e.rng()) & 0xFFFFu);
  h_.reg_write(SBK_ALLOC_PIN_OFFSET, (uint32_t(e.rng()) & 0xFFFFu) | 1u);
  h_.reg_write(SBK_MASK_SHADOW_OFFSET(p), (uint32_t(e.rng()) & ways()) | 1u);
  h_.reg_write(SBK_PART_CFG_OFFSET(p), uint32_t(h_.build.mshrs_per_bank) | (2u << SBK_PART_CFG_MIN_WAYS_SHIFT) |
                                            SBK_PART_CFG_AUTO_MASK);
  h_.reg_write(SBK_UMON_BIND_OFFSET(int(e.rand_range(0, 7))), SBK_UMON_BIND_ENABLE_MASK | uint32_t(p));
  h_.reg_write(SBK_LOCK_START_HI_OFFSET, uint32_t(e.rand_range(1, 255)));
  h_.reg_write(SBK_MAINT_END_LO_OFFSET, uint32_t(e.rng()) | 0x40u);
}

// A command either is taken in the cycle in which rst_n falls, or runs for a while and is read
// busy just before the reset.
ResetPoint ResetRun::engine_command(uint32_t addr, uint32_t cmd, uint32_t status_addr, uint32_t busy_mask,
                                    uint64_t max_delay) {
  if (h_.env.chance(0.3)) {
    seen_ = "command taken in the reset cycle";
    return ResetPoint{ResetPoint::kWriteTaken, addr, cmd};
  }
  h_.reg_write(addr, cmd);
  h_.run(h_.env.rand_range(0, max_delay));
  const uint32_t status = h_.reg_read(status_addr);
  char buf[64];
  snprintf(buf, sizeof buf, "status 0x%x read just before the reset", status);
  seen_ = buf;
  require(status & busy_mask, "the engine busy");
  return ResetPoint{};
}

ResetPoint ResetRun::bring(State s) {
  Harness& h = h_;
  Env& e = h.env;
  const int part = int(e.rand_range(0, uint64_t(parts() - 1)));
  const int banks = h.build.num_banks;
  memory_knobs();
  seen_.clear();
  hold_ = e.chance(0.5);
  switch (s) {
    case State::kPreload: {
      h.mem->knobs.read_latency_min = 150;
      h.mem->knobs.read_latency_max = 300;
      start_background(0.5);
      dirty_registers();
      h.run(e.rand_range(100, 600));
      const uint64_t first = h.line_in(0, 0, 0x5000 + uint64_t(round_));
      const uint64_t last = first + uint64_t(32 * banks) - 1;
      h.reg_write(SBK_LOCK_START_LO_OFFSET, uint32_t(byte_addr(first)));
      h.reg_write(SBK_LOCK_START_HI_OFFSET, uint32_t(byte_addr(first) >> 32));
      h.reg_write(SBK_LOCK_END_LO_OFFSET, uint32_t(line_end(last)));
      h.reg_write(SBK_LOCK_END_HI_OFFSET, uint32_t(line_end(last) >> 32));
      return engine_command(SBK_LOCK_CMD_OFFSET, uint32_t(kPreload) | uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT,
                            SBK_LOCK_STATUS_OFFSET, SBK_LOCK_STATUS_BUSY_MASK, 300);
    }
    case State::kRelease: {
      start_background(0.5);
      const uint64_t first = h.line_in(0, 0, 0x5000 + uint64_t(round_));
      h.lock_command(kPreload, part, byte_addr(first), line_end(first + uint64_t(8 * banks) - 1));
      dirty_registers();
      h.run(e.rand_range(50, 300));
      return engine_command(SBK_LOCK_CMD_OFFSET, uint32_t(kRelease) | uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT,
                            SBK_LOCK_STATUS_OFFSET, SBK_LOCK_STATUS_BUSY_MASK, 4);
    }
    case State::kMaintRange:
    case State::kMaintSetWay:
    case State::kMaintPartition: {
      h.mem->knobs.write_latency_min = 100;
      h.mem->knobs.write_latency_max = 300;
      start_background(0.7);
      dirty_registers();
      h.run(e.rand_range(300, 1000));
      const uint32_t op = uint32_t(e.rand_range(1, 3));
      if (s == State::kMaintRange) {
        h.reg_write(SBK_MAINT_START_LO_OFFSET, 0);
        h.reg_write(SBK_MAINT_START_HI_OFFSET, 0);
        h.reg_write(SBK_MAINT_END_LO_OFFSET, 0x3FFFFFFFu);
        h.reg_write(SBK_MAINT_END_HI_OFFSET, 0);
        return engine_command(SBK_MAINT_CMD_OFFSET, op | uint32_t(kRange) << SBK_MAINT_CMD_SCOPE_SHIFT,
                              SBK_MAINT_STATUS_OFFSET, SBK_MAINT_STATUS_BUSY_MASK, 400);
      }
      if (s == State::kMaintSetWay) {
        const uint64_t line = pool_[e.rng() % pool_.size()];
        const uint32_t target = Harness::maint_target(0, h.model->bank_of(line), h.model->set_of(line),
                                                      int(e.rand_range(0, uint64_t(h.build.num_ways - 1))));
        return engine_command(SBK_MAINT_CMD_OFFSET, op | uint32_t(kSetWay) << SBK_MAINT_CMD_SCOPE_SHIFT | target,
                              SBK_MAINT_STATUS_OFFSET, SBK_MAINT_STATUS_BUSY_MASK, 0);
      }
      // The walk by partition makes one request per set and way in each bank, so the wait before
      // the busy read stays within half of that at small builds.
      const uint64_t walk = uint64_t(h.build.sets_per_bank) * uint64_t(h.build.num_ways);
      return engine_command(SBK_MAINT_CMD_OFFSET,
                            op | uint32_t(kPartition) << SBK_MAINT_CMD_SCOPE_SHIFT |
                                Harness::maint_target(part, 0, 0, 0),
                            SBK_MAINT_STATUS_OFFSET, SBK_MAINT_STATUS_BUSY_MASK, std::min<uint64_t>(300, walk / 2));
    }
    case State::kScrub: {
      start_background(0.5);
      dirty_registers();
      h.reg_write(SBK_SCRUB_INTERVAL_OFFSET, 1);
      h.run(e.rand_range(100, 400));
      return engine_command(SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK, SBK_STATUS_OFFSET, SBK_STATUS_SCRUB_BUSY_MASK, 200);
    }
    case State::kCommit: {
      start_background(0.5);
      dirty_registers();
      h.run(e.rand_range(100, 600));
      if (e.chance(0.5)) {
        for (int p = 0; p < parts(); p++) h.reg_write(SBK_MASK_SHADOW_OFFSET(p), (uint32_t(e.rng()) & ways()) | 2u);
        h.reg_write(SBK_COMMIT_OFFSET, 1);
        h.run(e.rand_range(20, 200));
      }
      for (int p = 0; p < parts(); p++) h.reg_write(SBK_MASK_SHADOW_OFFSET(p), (uint32_t(e.rng()) & ways()) | 1u);
      seen_ = hold_ ? "COMMIT in its access phase" : "COMMIT taken in the reset cycle";
      return ResetPoint{hold_ ? ResetPoint::kWriteInAccess : ResetPoint::kWriteTaken, SBK_COMMIT_OFFSET, 1};
    }
    case State::kErrorLog: {
      for (int i = 0; i < 6; i++) h.errors.set_read_error(pool_[size_t(i * 31) % pool_.size()], i % 2 ? kDecErr : kSlvErr);
      start_background(0.3);
      dirty_registers();
      h.reg_write(SBK_IRQ_ENABLE_OFFSET, 0xFF);
      h.run_until([&] { return bool(h.dut()->irq_err); }, 20000, "irq_err before the reset");
      const uint32_t info = h.reg_read(SBK_ERR_INFO_OFFSET);
      h.run(e.rand_range(0, 200));
      char buf[96];
      snprintf(buf, sizeof buf, "ERR_INFO 0x%08x, irq_err %d", info, int(h.dut()->irq_err));
      seen_ = buf;
      require(info & SBK_ERR_INFO_VALID_MASK, "ERR_INFO.VALID");
      require(h.dut()->irq_err, "irq_err high");
      return ResetPoint{};
    }
    case State::kApbTaken:
    case State::kApbAccess: {
      start_background(0.5);
      dirty_registers();
      h.reg_write(SBK_LOCK_START_LO_OFFSET, uint32_t(byte_addr(pool_[0])));
      h.reg_write(SBK_LOCK_END_LO_OFFSET, uint32_t(line_end(pool_[0] + 64)));
      h.reg_write(SBK_MASK_SHADOW_OFFSET(part), 1);
      h.run(e.rand_range(50, 400));
      const ResetPoint::Kind kind = s == State::kApbTaken ? ResetPoint::kWriteTaken : ResetPoint::kWriteInAccess;
      const ResetPoint writes[] = {
          {kind, SBK_IRQ_ENABLE_OFFSET, 0xFF},
          {kind, SBK_CTRL_OFFSET, SBK_CTRL_SCRUB_EN_MASK | SBK_CTRL_AUTO_ALLOC_EN_MASK},
          {kind, SBK_WEIGHT_OFFSET, 0x00A5C3F1u},
          {kind, SBK_SCRUB_INTERVAL_OFFSET, 3},
          {kind, SBK_MASK_SHADOW_OFFSET(part), 2},
          {kind, SBK_PART_CFG_OFFSET(part), 1u | SBK_PART_CFG_AUTO_MASK},
          {kind, SBK_UMON_BIND_OFFSET(7), SBK_UMON_BIND_ENABLE_MASK | uint32_t(part)},
          {kind, SBK_MAINT_START_HI_OFFSET, 0x7},
          {kind, SBK_COMMIT_OFFSET, 1},
          {kind, SBK_LOCK_CMD_OFFSET, uint32_t(kPreload) | uint32_t(part) << SBK_LOCK_CMD_PARTITION_SHIFT},
          {kind, SBK_MAINT_CMD_OFFSET,
           uint32_t(kClean) | uint32_t(kPartition) << SBK_MAINT_CMD_SCOPE_SHIFT | Harness::maint_target(part, 0, 0, 0)},
          {kind, SBK_CNT_CLEAR_OFFSET, 1},
          {kind, SBK_ERR_CLEAR_OFFSET, 1},
      };
      const ResetPoint& w = writes[e.rng() % (sizeof writes / sizeof writes[0])];
      char buf[64];
      snprintf(buf, sizeof buf, "write of 0x%08x to 0x%03x", w.data, w.addr);
      seen_ = buf;
      return w;
    }
    case State::kEvictions: {
      h.mem->knobs.write_latency_min = 1500;
      h.mem->knobs.write_latency_max = 2500;
      h.mem->knobs.aw_ready = 1.0;
      h.mem->knobs.w_ready = 1.0;
      // two sets per bank, so that dirty victims come soon
      const std::vector<uint64_t> lines = lines_in_sets(h, {5, 9}, 0x80, h.build.num_ways + 8);
      start_background(0.8, &lines);
      dirty_registers();
      h.run_until([&] { return h.mem->writes_open() >= kEvictEntries; }, 30000, "write-backs outstanding");
      h.run(e.rand_range(0, 100));
      char buf[64];
      snprintf(buf, sizeof buf, "%d downstream writes without B", h.mem->writes_open());
      seen_ = buf;
      require(h.mem->writes_open() >= kEvictEntries, "every eviction buffer entry waiting for its B");
      return ResetPoint{};
    }
    case State::kFills: {
      h.mem->knobs.read_latency_min = 1000;
      h.mem->knobs.read_latency_max = 1500;
      start_background(0.2);
      dirty_registers();
      const int want = std::min(12, banks * h.build.mshrs_per_bank);
      h.run_until([&] { return h.mem->reads_open() >= want; }, 20000, "fills outstanding");
      h.run(e.rand_range(0, 300));
      char buf[64];
      snprintf(buf, sizeof buf, "%d fills outstanding", h.mem->reads_open());
      seen_ = buf;
      require(h.mem->reads_open() >= want / 2, "fills outstanding");
      return ResetPoint{};
    }
    case State::kExclusive: {
      start_background(0.5);
      dirty_registers();
      reserved_.clear();
      for (int p = 0; p < kNumPorts; p++) {
        const uint64_t line = h.line_in(p % banks, 150 + p, 0x6000 + uint64_t(round_));
        AxiBurst b = burst_at(byte_addr(line) + 8 * e.rand_range(0, 7), 0, 3, kIncr);
        reserved_.push_back(h.make_read(p, kExclusiveId, p % parts(), b, true));
        h.issue(reserved_.back());
      }
      h.run_until([&] { return all_done(reserved_); }, 20000, "exclusive reads");
      int ok = 0;
      for (const TxnPtr& t : reserved_) ok += t->done && t->rresp[0] == kExOkay;
      h.run(e.rand_range(0, 300));
      char buf[64];
      snprintf(buf, sizeof buf, "%d reservations", ok);
      seen_ = buf;
      require(ok == kNumPorts, "an EXOKAY exclusive read on every port");
      return ResetPoint{};
    }
    case State::kHalfBursts: {
      start_background(0.6);
      for (auto& p : h.ports) p->knobs.w_lead = 20;
      dirty_registers();
      held_.clear();
      for (int p = 0; p < kNumPorts; p++) {
        const uint64_t line = h.line_in(p % banks, 160 + p, 0x6800 + uint64_t(round_));
        TxnPtr t = h.make_write(p, kHeldId, p % parts(), line_burst(line));
        t->w_hold_at = p % 2 ? int(e.rand_range(1, 3)) : 0;
        held_.push_back(t);
        h.issue(t);
      }
      h.run_until(
          [&] {
            for (const TxnPtr& t : held_)
              if (!t->addr_done || t->w_sent != t->w_hold_at) return false;
            return true;
          },
          20000, "write bursts held");
      h.run(e.rand_range(0, 100));
      int no_data = 0, part_data = 0;
      for (const TxnPtr& t : held_) {
        no_data += t->addr_done && t->w_sent == 0;
        part_data += t->addr_done && t->w_sent > 0 && t->w_sent < t->burst.beats();
      }
      char buf[96];
      snprintf(buf, sizeof buf, "%d bursts with AW and no W, %d with some W beats", no_data, part_data);
      seen_ = buf;
      require(no_data > 0, "AW accepted without W");
      require(part_data > 0, "W beats partly accepted");
      return ResetPoint{};
    }
    case State::kEpochEnd:
    case State::kAllocBusy:
    case State::kAllocCommit: {
      // two participants, so that the engine moves ways at the epoch end, and the shortest epoch
      h.reg_write(SBK_EPOCH_LEN_OFFSET, 0);
      h.reg_write(SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_EPOCH_MASK);
      h.reg_write(SBK_CTRL_OFFSET, SBK_CTRL_AUTO_ALLOC_EN_MASK);
      for (int p = 0; p < 2; p++) {
        h.reg_write(SBK_UMON_BIND_OFFSET(p), SBK_UMON_BIND_ENABLE_MASK | uint32_t(p));
        h.reg_write(SBK_PART_CFG_OFFSET(p), uint32_t(h.build.mshrs_per_bank) | SBK_PART_CFG_AUTO_MASK);
      }
      start_background(0.5);
      h.run(1500);
      stop_background();
      h.drain();
      // the epoch count restarted at the last INIT_DONE, so the epoch has not ended yet
      wait_epoch_end(-24);
      const uint32_t irq = h.reg_read(SBK_IRQ_STATUS_OFFSET), status = h.reg_read(SBK_STATUS_OFFSET);
      if ((irq & SBK_IRQ_STATUS_EPOCH_MASK) || (status & SBK_STATUS_ALLOC_BUSY_MASK))
        h.env.fail("reset round %d: IRQ_STATUS 0x%x and STATUS 0x%x 24 cycles before the epoch end", round_, irq, status);
      if (s == State::kEpochEnd) {
        const int64_t offset = int64_t(e.rand_range(0, 4)) - 2;
        wait_epoch_end(offset);
        char buf[64];
        snprintf(buf, sizeof buf, "%+d cycles from the epoch end", int(offset));
        seen_ = buf;
        return ResetPoint{};
      }
      if (s == State::kAllocBusy) {
        // STATUS is read back to back from the epoch end, and rst_n falls after the first to third
        // read of ALLOC_BUSY, since the engine's work is short at small builds
        wait_epoch_end(0);
        const uint64_t end = h.env.cycle;
        const int reads = int(e.rand_range(1, 3));
        int busy = 0;
        uint32_t status = 0;
        while (busy < reads && h.env.cycle - end < 1000 && !h.hung()) {
          status = h.reg_read(SBK_STATUS_OFFSET);
          if (status & SBK_STATUS_ALLOC_BUSY_MASK)
            busy++;
          else if (busy)
            break;
        }
        char buf[96];
        snprintf(buf, sizeof buf, "STATUS 0x%x read %" PRIu64 " cycles after the epoch end", status, h.env.cycle - end);
        seen_ = buf;
        require(status & SBK_STATUS_ALLOC_BUSY_MASK, "STATUS.ALLOC_BUSY");
        return ResetPoint{};
      }
      const uint64_t end = h.init_done_cycle() + kEpochMin;
      h.run_until([&] { return bool(h.dut()->irq_epoch); }, 4000, "irq_epoch after the epoch end");
      char buf[64];
      snprintf(buf, sizeof buf, "irq_epoch rose %+" PRId64 " cycles from the epoch end", int64_t(h.env.cycle) - int64_t(end));
      seen_ = buf;
      require(h.dut()->irq_epoch, "irq_epoch");
      return ResetPoint{};
    }
  }
  return ResetPoint{};
}

// runs to the given cycle counted from the epoch end, which the specification puts 65,536 cycles
// after the first cycle in which INIT_DONE is 1 when EPOCH_LEN is below 65,536
void ResetRun::wait_epoch_end(int64_t offset) {
  const int64_t target = int64_t(h_.init_done_cycle()) + int64_t(kEpochMin) + offset;
  if (int64_t(h_.env.cycle) > target) {
    h_.env.fail("reset round %d: the setup ran past the epoch end", round_);
    return;
  }
  h_.run(uint64_t(target - int64_t(h_.env.cycle)));
}

void ResetRun::do_reset(const ResetPoint& at) {
  Harness& h = h_;
  const int cycles = int(h.env.rand_range(uint64_t(min_low_), uint64_t(max_low_)));
  if (at.kind == ResetPoint::kWriteTaken) {
    bool done = false;
    h.apb->push(ApbOp{true, at.addr, at.data, 0xF, [&](uint32_t, bool, uint64_t) { done = true; }});
    h.run_until([&] { return done; }, 1000, "APB write ahead of the reset");
  } else if (at.kind == ResetPoint::kWriteInAccess) {
    h.apb->push(ApbOp{true, at.addr, at.data, 0xF, [&h](uint32_t, bool, uint64_t) {
                        h.env.fail("APB write completed although rst_n fell in its access phase");
                      }});
    h.run_until([&] { return h.apb->in_setup(); }, 1000, "APB setup phase ahead of the reset");
    hold_ = true;
  }
  stop_background();
  h.errors.clear();
  memory_knobs();
  printf("reset round %d: %s (%s), rst_n low from cycle %" PRIu64 " for %d cycles%s\n", round_, state_name(state_),
         seen_.c_str(), h.env.cycle, cycles, hold_ ? ", masters hold their outputs in its first cycle" : "");
  h.hold_first_reset_cycle = hold_;
  h.set_reset_hook([this] {
    mark_ = h_.mem->log.size();
    issue_first();
  });
  h.reset(cycles);
  h.set_reset_hook(nullptr);
}

// one access on every port and, after an exclusive state, the exclusive writes of the pairs that
// held reservations, all to distinct lines, presented from the first cycle after the reset
void ResetRun::issue_first() {
  Harness& h = h_;
  Env& e = h.env;
  first_.clear();
  for (int p = 0; p < kNumPorts; p++) {
    const uint64_t line = h.line_in(p % h.build.num_banks, 120 + 2 * p, 0x7000 + uint64_t(round_));
    TrafficMix m;
    m.lines = {line};
    m.within_line = true;
    const AxiBurst b = p < 2 ? line_burst(line) : random_burst(e, m);
    const bool write = p == 1 || (p > 1 && e.chance(0.5)) || (state_ == State::kHalfBursts && p > 0);
    const int id = state_ == State::kHalfBursts && write ? kHeldId : int(e.rand_range(0, 15));
    const int user = int(e.rand_range(0, uint64_t(parts() - 1)));
    TxnPtr t = write ? h.make_write(p, id, user, b) : h.make_read(p, id, user, b);
    if (write) h.fill_write(*t, e.chance(0.5));
    first_.push_back(t);
  }
  if (state_ == State::kExclusive)
    for (const TxnPtr& r : reserved_) first_.push_back(h.make_write(r->port, r->id, r->user, r->burst, true));
  for (const TxnPtr& t : first_) h.issue(t);
}

void ResetRun::check_first() {
  Harness& h = h_;
  h.run_until([&] { return all_done(first_); }, 20000, "accesses presented from the first cycle after the reset");
  if (h.hung()) return;
  uint64_t first = ~0ull;
  for (const TxnPtr& t : first_) first = std::min(first, t->t_addr);
  if (first != h.first_addr_ready_cycle())
    h.env.fail("reset round %d: first address handshake at cycle %" PRIu64 ", an address ready first high at %" PRIu64,
               round_, first, h.first_addr_ready_cycle());
  if (first > h.init_done_cycle() + 1)
    h.env.fail("reset round %d: STATUS.INIT_DONE read 1 at cycle %" PRIu64 " but the first access was taken at %" PRIu64,
               round_, h.init_done_cycle(), first);

  // the lines are distinct, so the model may take the accesses in any order
  for (const TxnPtr& t : first_) {
    char what[160];
    snprintf(what, sizeof what, "reset round %d: first access on port %d id %d %s 0x%llx len %d size %d burst %d%s",
             round_, t->port, t->id, t->write ? "write" : "read", (unsigned long long)t->burst.addr, t->burst.len,
             t->burst.size, t->burst.burst, t->lock ? " exclusive" : "");
    if (t->write) {
      const WriteResult want = h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
      if (t->bresp != want.bresp) h.env.fail("%s: BRESP %d, model %d", what, t->bresp, want.bresp);
      continue;
    }
    const ReadResult want = h.model->read(t->port, t->id, t->user, t->burst, t->lock);
    for (size_t n = 0; n < t->rdata.size(); n++) {
      if (t->rresp[n] != want.beat_resp[n]) {
        h.env.fail("%s beat %zu: RRESP %d, model %d", what, n, t->rresp[n], want.beat_resp[n]);
        break;
      }
      if (t->rdata[n] != want.beat_data[n]) {
        h.env.fail("%s beat %zu: data differs from the model", what, n);
        break;
      }
    }
  }
  // after a reset only these accesses may reach memory: no write-back or fill left over
  h.quiesce();
  char what[64];
  snprintf(what, sizeof what, "reset round %d: downstream after the reset", round_);
  h.compare_downstream(mark_, what);
}

// every register of the map at its reset value, with the counters as the model has them after
// the first accesses
void ResetRun::check_registers() {
  Harness& h = h_;
  const Build& b = h.build;
  const int np = b.num_partitions;
  struct Want {
    uint32_t addr;
    uint32_t value;
  };
  std::vector<Want> wants = {
      {SBK_ID_OFFSET, SBK_ID_RESET},
      {SBK_BUILD0_OFFSET, uint32_t(b.num_ways) | uint32_t(b.num_banks) << 8 | uint32_t(b.mshrs_per_bank) << 16 |
                              uint32_t(np) << 24},
      {SBK_BUILD1_OFFSET, uint32_t(b.umon_sampled_sets) | (SBK_BUILD1_RESET & 0xFFFFFF00u)},
      {SBK_BUILD2_OFFSET, uint32_t(b.sets_per_bank) | uint32_t(b.pf_streams) << SBK_BUILD2_PF_STREAMS_SHIFT},
      {SBK_STATUS_OFFSET, SBK_STATUS_INIT_DONE_MASK},
      {SBK_CTRL_OFFSET, SBK_CTRL_RESET},
      {SBK_COMMIT_OFFSET, 0},
      {SBK_IRQ_STATUS_OFFSET, SBK_IRQ_STATUS_RESET},
      {SBK_IRQ_ENABLE_OFFSET, SBK_IRQ_ENABLE_RESET},
      {SBK_WEIGHT_OFFSET, SBK_WEIGHT_RESET},
      {SBK_ERR_INFO_OFFSET, SBK_ERR_INFO_RESET},
      {SBK_ERR_ADDR_LO_OFFSET, SBK_ERR_ADDR_LO_RESET},
      {SBK_ERR_ADDR_HI_OFFSET, SBK_ERR_ADDR_HI_RESET},
      {SBK_ERR_CORR_CNT_OFFSET, SBK_ERR_CORR_CNT_RESET},
      {SBK_ERR_UNCORR_CNT_OFFSET, SBK_ERR_UNCORR_CNT_RESET},
      {SBK_ERR_CLEAR_OFFSET, 0},
      {SBK_EPOCH_LEN_OFFSET, SBK_EPOCH_LEN_RESET},
      {SBK_ALLOC_POOL_OFFSET, SBK_ALLOC_POOL_RESET & ways()},
      {SBK_ALLOC_PIN_OFFSET, SBK_ALLOC_PIN_RESET},
      {SBK_SCRUB_INTERVAL_OFFSET, SBK_SCRUB_INTERVAL_RESET},
      {SBK_LOCK_CMD_OFFSET, 0},
      {SBK_LOCK_START_LO_OFFSET, SBK_LOCK_START_LO_RESET},
      {SBK_LOCK_START_HI_OFFSET, SBK_LOCK_START_HI_RESET},
      {SBK_LOCK_END_LO_OFFSET, SBK_LOCK_END_LO_RESET},
      {SBK_LOCK_END_HI_OFFSET, SBK_LOCK_END_HI_RESET},
      {SBK_LOCK_STATUS_OFFSET, SBK_LOCK_STATUS_RESET},
      {SBK_LOCK_FAIL_CNT_OFFSET, SBK_LOCK_FAIL_CNT_RESET},
      {SBK_MAINT_CMD_OFFSET, 0},
      {SBK_MAINT_START_LO_OFFSET, SBK_MAINT_START_LO_RESET},
      {SBK_MAINT_START_HI_OFFSET, SBK_MAINT_START_HI_RESET},
      {SBK_MAINT_END_LO_OFFSET, SBK_MAINT_END_LO_RESET},
      {SBK_MAINT_END_HI_OFFSET, SBK_MAINT_END_HI_RESET},
      {SBK_MAINT_STATUS_OFFSET, SBK_MAINT_STATUS_RESET},
      {SBK_CNT_CLEAR_OFFSET, 0},
  };
  for (int p = 0; p < 16; p++) {
    const bool here = p < np;
    const CacheModel::PartCounters& c = h.model->counters(p);
    wants.push_back({SBK_MASK_SHADOW_OFFSET(p), here ? SBK_MASK_SHADOW_RESET & ways() : 0});
    wants.push_back({SBK_MASK_ACTIVE_OFFSET(p), here ? SBK_MASK_ACTIVE_RESET & ways() : 0});
    wants.push_back({SBK_PART_CFG_OFFSET(p), here ? uint32_t(b.mshrs_per_bank) : 0});
    wants.push_back({SBK_OCC_OFFSET(p), here ? c.occ : 0});
    wants.push_back({SBK_WB_OFFSET(p), here ? c.wb : 0});
  }
  for (int s = 0; s < 8; s++) {
    wants.push_back({SBK_UMON_BIND_OFFSET(s), SBK_UMON_BIND_RESET});
    for (int k = 0; k < 17; k++) wants.push_back({SBK_UMON_CNT_OFFSET(s, k), 0});
  }
  // counters settle a few cycles after their requests
  h.run(32);
  int wrong = 0;
  for (const Want& w : wants) {
    const uint32_t got = h.reg_read(w.addr);
    if (got == w.value) continue;
    wrong++;
    h.env.fail("reset round %d (%s): register 0x%03x reads 0x%08x after the reset, expected 0x%08x", round_,
               state_name(state_), w.addr, got, w.value);
  }
  // The model takes the first accesses one at a time, so a later request to a line that another one
  // is still fetching (the beats of a FIXED burst) is a hit there, while the block counts it as a
  // miss merged into the entry. Each request counts once, and the first one on a line misses.
  for (int p = 0; p < 16; p++) {
    const bool here = p < np;
    const CacheModel::PartCounters& c = h.model->counters(p);
    const uint32_t hit = h.reg_read(SBK_HIT_OFFSET(p)), miss = h.reg_read(SBK_MISS_OFFSET(p));
    const uint32_t total = here ? c.hit + c.miss : 0;
    if (hit + miss == total && miss >= (here ? c.miss : 0)) continue;
    wrong++;
    h.env.fail("reset round %d (%s): HIT[%d] %u and MISS[%d] %u after the reset, the model has %u requests and %u misses",
               round_, state_name(state_), p, hit, p, miss, total, here ? c.miss : 0);
  }
  if (h.dut()->irq_err || h.dut()->irq_epoch || h.dut()->irq_done)
    h.env.fail("reset round %d: interrupt outputs %d %d %d after the reset", round_, int(h.dut()->irq_err),
               int(h.dut()->irq_epoch), int(h.dut()->irq_done));
  if (!wrong) printf("reset round %d: %zu registers at their reset values\n", round_, wants.size() + 32);
}

// the lines of the first accesses read back together against the model, then a short random run
void ResetRun::short_run() {
  Harness& h = h_;
  h.model->take_down_ops();
  const size_t mark = h.mem->log.size();
  std::vector<TxnPtr> reads;
  for (const TxnPtr& t : first_) {
    const uint64_t line = line_of(t->burst.addr);
    bool seen = false;
    for (const TxnPtr& r : reads) seen = seen || line_of(r->burst.addr) == line;
    if (!seen) reads.push_back(h.make_read(int(reads.size() % kNumPorts), 15, 0, line_burst(line)));
  }
  if (!run_concurrent(h, reads, 20000)) return;
  for (const TxnPtr& t : reads) {
    const ReadResult want = h.model->read(t->port, t->id, t->user, t->burst, false);
    for (size_t n = 0; n < t->rdata.size(); n++) {
      if (t->rresp[n] == want.beat_resp[n] && t->rdata[n] == want.beat_data[n]) continue;
      h.env.fail("reset round %d: line %llx read back after the first accesses beat %zu: RRESP %d, model %d%s", round_,
                 (unsigned long long)line_of(t->burst.addr), n, t->rresp[n], want.beat_resp[n],
                 t->rdata[n] == want.beat_data[n] ? "" : ", data differs from the model");
      break;
    }
  }
  h.quiesce();
  char what[64];
  snprintf(what, sizeof what, "reset round %d: read back", round_);
  h.compare_downstream(mark, what);
  std::vector<TrafficMix> mixes;
  for (int p = 0; p < kNumPorts; p++) {
    TrafficMix m;
    m.lines = pool_;
    m.partitions = {p % parts()};
    mixes.push_back(m);
  }
  TrafficRunner run(h, mixes);
  run.start(24);
  run.run(200000);
  h.quiesce();
}

void ResetRun::round(State s) {
  if (h_.hung()) return;
  state_ = s;
  const ResetPoint at = bring(s);
  if (h_.hung()) return;
  do_reset(at);
  check_first();
  check_registers();
  short_run();
  round_++;
}

void run_states(Harness& h, const std::vector<State>& states, int min_low = 2, int max_low = 12) {
  ResetRun run(h);
  run.low_cycles(min_low, max_low);
  for (State s : states) run.round(s);
  printf("reset states: %d resets\n", run.rounds());
}

void reset_engine_states(Harness& h) {
  run_states(h, {State::kPreload, State::kRelease, State::kMaintRange, State::kMaintSetWay, State::kMaintPartition,
                 State::kScrub});
}

void reset_port_states(Harness& h) {
  run_states(h, {State::kEvictions, State::kFills, State::kExclusive, State::kHalfBursts});
}

void reset_register_states(Harness& h) {
  run_states(h, {State::kCommit, State::kErrorLog, State::kApbTaken, State::kApbAccess});
}

// the same states with rst_n low for a single cycle, which the specification allows
void reset_one_cycle_engines(Harness& h) {
  run_states(h,
             {State::kPreload, State::kRelease, State::kMaintRange, State::kMaintSetWay, State::kMaintPartition,
              State::kScrub},
             1, 1);
}

void reset_one_cycle_ports(Harness& h) {
  run_states(h,
             {State::kCommit, State::kErrorLog, State::kApbTaken, State::kApbAccess, State::kEvictions, State::kFills,
              State::kExclusive, State::kHalfBursts},
             1, 1);
}

// resets at the first epoch end of three runs, in the engine's work and at its commit
void reset_epoch(Harness& h) { run_states(h, {State::kEpochEnd, State::kAllocBusy, State::kAllocCommit}); }

}  // namespace

SBK_TEST("top_reset_engine_states", reset_engine_states);
SBK_TEST("top_reset_port_states", reset_port_states);
SBK_TEST("top_reset_register_states", reset_register_states);
SBK_TEST("top_reset_epoch", reset_epoch);
SBK_TEST("top_reset_one_cycle_engines", reset_one_cycle_engines);
SBK_TEST("top_reset_one_cycle_ports", reset_one_cycle_ports);

}  // namespace sbk
