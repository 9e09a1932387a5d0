#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_burst.h"
#include "mem_image.h"
#include "tb_env.h"

class Vsbk_llc;

namespace sbk {

class ErrorInjector {
 public:
  void set_read_error(uint64_t line, int resp) { read_[line] = resp; }
  // only the next fill of the line fails
  void set_read_error_once(uint64_t line, int resp) { read_once_[line] = resp; }
  // with a count, only the next count writes of the line fail, each one taken when the memory
  // completes it
  void set_write_error(uint64_t line, int resp, int count = 0) { write_[line] = WriteError{resp, count}; }
  void clear() {
    read_.clear();
    read_once_.clear();
    failed_once_.clear();
    write_.clear();
    ecc_.clear();
  }
  // a line with an injected uncorrectable array error, which may answer SLVERR on the ports
  void set_ecc_line(uint64_t line) { ecc_[line] = kSlvErr; }
  bool ecc_line(uint64_t line) const { return ecc_.count(line) != 0; }
  int read_resp(uint64_t line) const {
    auto once = read_once_.find(line);
    if (once != read_once_.end()) return once->second;
    auto it = read_.find(line);
    return it == read_.end() ? kOkay : it->second;
  }
  int take_read_resp(uint64_t line) {
    const int resp = read_resp(line);
    if (read_once_.erase(line)) failed_once_.insert(line);
    return resp;
  }
  // a line whose one failing fill has been sent
  bool failed_once(uint64_t line) const { return failed_once_.count(line) != 0; }
  int write_resp(uint64_t line) const {
    auto it = write_.find(line);
    return it == write_.end() ? kOkay : it->second.resp;
  }
  // failed writes of the line still to come, 0 for none and -1 for every one
  int writes_to_fail(uint64_t line) const {
    auto it = write_.find(line);
    return it == write_.end() ? 0 : (it->second.left > 0 ? it->second.left : -1);
  }
  int take_write_resp(uint64_t line) {
    auto it = write_.find(line);
    if (it == write_.end()) return kOkay;
    const int resp = it->second.resp;
    if (it->second.left > 0 && --it->second.left == 0) write_.erase(it);
    return resp;
  }
  bool any_error(uint64_t line) const {
    return read_.count(line) || read_once_.count(line) || failed_once_.count(line) || write_.count(line) ||
           ecc_.count(line);
  }

 private:
  struct WriteError {
    int resp;
    int left;  // 0 for every write
  };
  std::map<uint64_t, int> read_, read_once_, ecc_;
  std::set<uint64_t> failed_once_;
  std::map<uint64_t, WriteError> write_;
};

struct DownEvent {
  enum Kind { kRead, kWrite } kind;
  uint64_t line;
  LineData data{};
  uint64_t strobe = 0;
  uint64_t cycle = 0;
  int id = 0;
};

struct MemKnobs {
  int read_latency_min = 20;
  int read_latency_max = 20;
  int write_latency_min = 10;
  int write_latency_max = 10;
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_idle = 0.0;
  // reads take their data when the AR is accepted and writes land when their
  // B is sent, so a read that overtakes a write to its line sees the old data
  bool overtake = false;
  bool interleave = false;      // R beats of different IDs may interleave
  bool error_one_beat = false;  // an injected fill error shows on one beat only
  bool exokay = false;          // fills answer EXOKAY instead of OKAY
};

class MemSlave {
 public:
  MemSlave(Env& env, ErrorInjector& errors, int num_banks, int mshrs_per_bank)
      : env_(env), errors_(errors), num_banks_(num_banks), mshrs_per_bank_(mshrs_per_bank) {}

  MemImage image;
  MemKnobs knobs;
  bool logging = true;
  std::vector<DownEvent> log;
  bool ready_checks = false;  // response readies must be high once the sweep is over
  // every B with an error response, in the order of their handshakes
  struct FailedWrite {
    uint64_t line;
    int resp;
    uint64_t cycle;
  };
  std::vector<FailedWrite> failed_writes;
  // every fill whose last R beat was taken, in the order of those handshakes
  struct FillDone {
    uint64_t line;
    int id;
    int resp;
    uint64_t cycle;
  };
  std::vector<FillDone> fills_done;
  // every B handshake, in order
  struct WriteDone {
    uint64_t line;
    int id;
    int resp;
    uint64_t cycle;
  };
  std::vector<WriteDone> writes_done;

  void drive(Vsbk_llc* dut);
  void sample(Vsbk_llc* dut);
  void reset();
  bool idle() const { return reads_.empty() && writes_.empty(); }
  // fills without their last beat, and writes with an address and no B yet
  int reads_open() const { return int(reads_.size()); }
  int writes_open() const {
    int n = 0;
    for (const Write& w : writes_) n += w.have_addr;
    return n;
  }
  uint64_t last_activity() const { return last_activity_; }
  std::string describe() const;

  // statistics
  uint64_t r_busy = 0;
  uint64_t ar_count = 0;
  uint64_t aw_count = 0;
  uint64_t overtakes = 0;
  int max_reads_out = 0;
  int max_writes_out = 0;

 private:
  struct Read {
    uint64_t line;
    int id;
    uint64_t due;
    bool have_data;
    LineData data;
    int resp;
    int beat;
    int error_beat;
  };
  struct Write {
    bool have_addr = false;
    uint64_t line = 0;
    int id = 0;
    int beats = 0;
    LineData data{};
    uint64_t strobe = 0;
    bool complete = false;
    uint64_t due = 0;
    int resp = kOkay;
  };
  int latency(int lo, int hi) { return lo >= hi ? lo : int(env_.rand_range(uint64_t(lo), uint64_t(hi))); }
  void complete_write(Write& w);
  int pick_read();
  int pick_write();

  Env& env_;
  ErrorInjector& errors_;
  int num_banks_;
  int mshrs_per_bank_;
  std::deque<Read> reads_;
  std::deque<Write> writes_;
  int r_cur_ = -1;
  bool r_valid_ = false;
  int b_cur_ = -1;
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  uint64_t last_activity_ = 0;
};

}  // namespace sbk
