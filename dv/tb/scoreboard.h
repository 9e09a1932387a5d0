#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_master.h"
#include "mem_image.h"
#include "tb_env.h"

namespace sbk {

// Checks read data where the order between ports is free. Every write line request is kept with
// the window in which it may have been performed (AW accepted to B received). A read byte must be
// a value that could have been the latest one at some point between the AR handshake and its R
// beat, and the bytes of one read line request must together be one state of the line: the result
// of some order of the write line requests that the windows and the ordering rules allow, cut at
// one point inside the read's window.
class Scoreboard {
 public:
  explicit Scoreboard(Env& env) : env_(env) {}

  void rebase(const MemImage& image);
  void write_started(const AxiTxn& t);
  void write_finished(const AxiTxn& t, bool performed, bool certain);
  // every R beat of a checked read; good is false for a beat with an error response
  void read_beat(const AxiTxn& t, int beat, bool good);
  bool check_read_beat(const AxiTxn& t, int beat);
  void prune(uint64_t oldest_open_read);
  // a line whose content only memory knows, after a failed downstream write
  void resync_line(uint64_t line, const MemImage& image);
  size_t tracked_writes() const;
  uint64_t bytes_checked = 0;
  uint64_t bytes_ambiguous = 0;
  uint64_t lines_checked = 0;
  uint64_t lines_ambiguous = 0;  // more than one state was possible
  uint64_t lines_undecided = 0;  // the search gave up; only the byte check applied
  // search nodes before a line check gives up
  uint64_t search_budget = 200000;

  // legal values of one byte for a read open from start to end
  std::vector<uint8_t> legal_values(uint64_t addr, uint64_t start, uint64_t end) const;

 private:
  static constexpr uint64_t kOpen = ~0ull;
  struct LineWrite {
    uint64_t serial;
    int seq;  // line request index within the burst
    int port;
    uint64_t t_start;
    uint64_t t_end;
    bool certain;
    uint64_t mask;  // bytes written
    LineData data;
  };
  // write line requests of one port to one line are performed in AW order, and those of one
  // burst in beat order
  static bool ordered_before(const LineWrite& a, const LineWrite& b) {
    return a.t_end < b.t_start || (a.serial == b.serial && a.seq < b.seq) ||
           (a.port == b.port && a.serial != b.serial && a.t_start < b.t_start);
  }
  struct ReadRun {
    uint64_t line;
    std::vector<int> beats;
    int seen = 0;
    bool bad = false;
    uint64_t first_beat = 0;
  };
  struct OpenRead {
    std::vector<ReadRun> runs;
    std::vector<int> run_of_beat;
  };
  bool check_line(const AxiTxn& t, const ReadRun& run);

  Env& env_;
  MemImage base_;
  std::unordered_map<uint64_t, std::vector<LineWrite>> history_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> lines_of_txn_;
  std::unordered_map<uint64_t, OpenRead> reads_;
};

}  // namespace sbk
