#pragma once

#include <cstdint>
#include <vector>

namespace sbk {

constexpr int kBusBytes = 16;
constexpr int kLineBytes = 64;

enum Burst : int { kFixed = 0, kIncr = 1, kWrap = 2 };
enum Resp : int { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

inline uint64_t line_of(uint64_t addr) { return addr >> 6; }

struct AxiBeat {
  uint64_t addr;  // address of the beat as the protocol defines it
  int lane_lo;    // first active byte lane
  int lane_hi;    // last active byte lane
  uint64_t byte_addr(int lane) const { return (addr & ~uint64_t(kBusBytes - 1)) + lane; }
};

// consecutive beats of one burst within one line, performed as one line request
struct LineRun {
  uint64_t line;
  int first_beat;
  int last_beat;
};

struct AxiBurst {
  uint64_t addr = 0;
  int len = 0;  // AxLEN, beats - 1
  int size = 4;  // AxSIZE, log2 bytes
  int burst = kIncr;
  int beats() const { return len + 1; }
  std::vector<AxiBeat> expand() const;
  bool legal() const;
  // line requests in the order of each line's first beat: one per line touched,
  // or one per beat of a fixed burst; a run covers first_beat..last_beat, and
  // beats in between that lie in other lines belong to those lines' requests
  std::vector<LineRun> line_requests() const;
  bool within_one_line() const;
};

inline std::vector<AxiBeat> AxiBurst::expand() const {
  std::vector<AxiBeat> out;
  const uint64_t nbytes = uint64_t(1) << size;
  const uint64_t aligned = addr & ~(nbytes - 1);
  const uint64_t wrap_bytes = nbytes * uint64_t(beats());
  const uint64_t wrap_base = (addr / wrap_bytes) * wrap_bytes;
  uint64_t cur = addr;
  for (int n = 0; n < beats(); n++) {
    uint64_t beat_addr;
    if (burst == kFixed) {
      beat_addr = addr;
    } else if (n == 0) {
      beat_addr = addr;
    } else if (burst == kIncr) {
      beat_addr = aligned + uint64_t(n) * nbytes;
    } else {
      cur = (cur & ~(nbytes - 1)) + nbytes;
      if (cur >= wrap_base + wrap_bytes) cur = wrap_base;
      beat_addr = cur;
    }
    const uint64_t bus_base = beat_addr & ~uint64_t(kBusBytes - 1);
    const uint64_t beat_aligned = beat_addr & ~(nbytes - 1);
    AxiBeat b;
    b.addr = beat_addr;
    b.lane_lo = int(beat_addr - bus_base);
    b.lane_hi = int(beat_aligned + nbytes - 1 - bus_base);
    out.push_back(b);
  }
  return out;
}

inline bool AxiBurst::legal() const {
  if (size < 0 || size > 4 || len < 0 || len > 255) return false;
  const uint64_t nbytes = uint64_t(1) << size;
  if (burst == kWrap) {
    if (!(len == 1 || len == 3 || len == 7 || len == 15)) return false;
    if (addr & (nbytes - 1)) return false;
  } else if (burst == kFixed) {
    if (len > 15) return false;
  } else if (burst == kIncr) {
    const uint64_t last = (addr & ~(nbytes - 1)) + uint64_t(len) * nbytes + nbytes - 1;
    if ((addr >> 12) != (last >> 12)) return false;
  } else {
    return false;
  }
  return true;
}

inline std::vector<LineRun> AxiBurst::line_requests() const {
  std::vector<LineRun> out;
  const std::vector<AxiBeat> all = expand();
  for (int n = 0; n < int(all.size()); n++) {
    const uint64_t line = line_of(all[size_t(n)].byte_addr(all[size_t(n)].lane_lo));
    bool joined = false;
    if (burst != kFixed) {
      // a wrap that returns to its first line joins that line's request
      for (LineRun& run : out) {
        if (run.line == line) {
          run.last_beat = n;
          joined = true;
          break;
        }
      }
    }
    if (!joined) out.push_back(LineRun{line, n, n});
  }
  return out;
}

inline bool AxiBurst::within_one_line() const {
  const std::vector<AxiBeat> all = expand();
  const uint64_t first = line_of(all[0].byte_addr(all[0].lane_lo));
  for (const AxiBeat& b : all) {
    if (line_of(b.byte_addr(b.lane_lo)) != first) return false;
    if (line_of(b.byte_addr(b.lane_hi)) != first) return false;
  }
  return true;
}

}  // namespace sbk
