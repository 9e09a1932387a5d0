#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "axi_burst.h"
#include "tb_env.h"

class Vsbk_llc;

namespace sbk {

struct AxiTxn {
  uint64_t serial = 0;
  bool write = false;
  int port = 0;
  int id = 0;
  int user = 0;
  bool lock = false;
  AxiBurst burst;
  std::vector<std::array<uint8_t, 16>> wdata;
  std::vector<uint16_t> wstrb;
  uint64_t not_before = 0;
  // W stops before this beat until the test sets the field back to -1
  int w_hold_at = -1;

  bool queued = false;
  uint64_t t_queue = 0;
  uint64_t t_addr = 0;
  uint64_t t_first = 0;
  uint64_t t_done = 0;
  bool addr_done = false;
  bool done = false;
  int w_sent = 0;
  int r_recv = 0;
  std::vector<std::array<uint8_t, 16>> rdata;
  std::vector<int> rresp;
  int bresp = 0;
  std::function<void(AxiTxn&)> on_done;
};
using TxnPtr = std::shared_ptr<AxiTxn>;

struct MasterKnobs {
  double ar_idle = 0.0;  // chance to leave AR idle in a cycle with work
  double aw_idle = 0.0;
  double w_idle = 0.0;
  double r_ready = 1.0;
  double b_ready = 1.0;
  int w_lead = 0;  // cycles W may run ahead of AWVALID
  int max_reads = 64;
  int max_writes = 64;
};

class AxiMaster {
 public:
  AxiMaster(Env& env, int port) : env_(env), port_(port) {}

  MasterKnobs knobs;
  std::function<void(AxiTxn&)> on_read_addr;
  std::function<void(AxiTxn&)> on_write_addr;
  std::function<void(AxiTxn&, int beat)> on_read_beat;
  std::function<void(AxiTxn&)> on_write_resp;

  void push(const TxnPtr& t);
  void drive(Vsbk_llc* dut);
  void sample(Vsbk_llc* dut);
  void drop_all();

  int queued() const { return int(rq_.size() + wq_.size()) + (ar_cur_ ? 1 : 0) + (aw_cur_ ? 1 : 0); }
  int reads_out() const { return reads_out_; }
  int writes_out() const { return writes_out_; }
  int busy() const { return queued() + reads_out_ + writes_out_; }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t oldest_read_start() const;
  std::string describe() const;

 private:
  Env& env_;
  int port_;
  std::deque<TxnPtr> rq_, wq_;
  TxnPtr ar_cur_, aw_cur_;
  int aw_hold_ = 0;
  std::deque<TxnPtr> w_order_;
  bool w_valid_ = false;
  std::array<std::deque<TxnPtr>, 16> rd_out_, wr_out_;
  TxnPtr r_burst_;
  bool ar_valid_ = false, aw_valid_ = false, r_ready_ = false, b_ready_ = false;
  int reads_out_ = 0, writes_out_ = 0;
  uint64_t r_beats_ = 0;
};

}  // namespace sbk
