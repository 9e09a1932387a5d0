#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "tb_env.h"

class Vsbk_llc;

namespace sbk {

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  std::function<void(uint32_t rdata, bool slverr, uint64_t cycle)> done;
};

class ApbMaster {
 public:
  explicit ApbMaster(Env& env) : env_(env) {}
  void push(const ApbOp& op) { queue_.push_back(op); }
  void drive(Vsbk_llc* dut);
  void sample(Vsbk_llc* dut);
  void drop_all() {
    queue_.clear();
    phase_ = kIdle;
  }
  bool idle() const { return queue_.empty() && phase_ == kIdle; }
  bool in_setup() const { return phase_ == kSetup; }
  uint64_t wait_cycles = 0;

 private:
  enum Phase { kIdle, kSetup, kAccess };
  Env& env_;
  std::deque<ApbOp> queue_;
  Phase phase_ = kIdle;
  ApbOp cur_;
};

}  // namespace sbk
