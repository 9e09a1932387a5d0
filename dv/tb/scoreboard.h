#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_master.h"
#include "mem_image.h"
#include "tb_env.h"

namespace sbk {

// Checks read data where the order between ports is free. Every write byte is
// kept with the window in which it may have been performed (AW accepted to B
// received); a read byte may return any value that could have been the latest
// one at some point between its AR handshake and its R beat. Bytes are checked
// one by one, so a line request that mixes two writes of one line is not caught.
class Scoreboard {
 public:
  explicit Scoreboard(Env& env) : env_(env) {}

  void rebase(const MemImage& image);
  void write_started(const AxiTxn& t);
  void write_finished(const AxiTxn& t, bool performed, bool certain);
  bool check_read_beat(const AxiTxn& t, int beat);
  void prune(uint64_t oldest_open_read);
  // a line whose content only memory knows, after a failed downstream write
  void resync_line(uint64_t line, const MemImage& image);
  size_t tracked_bytes() const { return history_.size(); }
  uint64_t bytes_checked = 0;
  uint64_t bytes_ambiguous = 0;

  // legal values of one byte for a read open from start to end
  std::vector<uint8_t> legal_values(uint64_t addr, uint64_t start, uint64_t end) const;

 private:
  static constexpr uint64_t kOpen = ~0ull;
  struct Record {
    uint8_t value;
    uint64_t t_start;
    uint64_t t_end;
    uint64_t serial;
    int seq;
    int port;
    bool certain;
  };
  // writes of one port to one line are performed in AW order, and the line
  // requests of one burst in beat order
  static bool ordered_before(const Record& a, const Record& b) {
    return a.t_end < b.t_start || (a.serial == b.serial && a.seq < b.seq) ||
           (a.port == b.port && a.serial != b.serial && a.t_start < b.t_start);
  }

  Env& env_;
  MemImage base_;
  std::unordered_map<uint64_t, std::vector<Record>> history_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> bytes_of_txn_;
};

}  // namespace sbk
