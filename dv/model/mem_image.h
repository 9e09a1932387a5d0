#pragma once

#include <array>
#include <cstdint>
#include <unordered_map>

namespace sbk {

using LineData = std::array<uint8_t, 64>;

// sparse byte image over a 40-bit space; untouched bytes follow a fixed hash of
// the address, so the testbench and the model start from the same contents
class MemImage {
 public:
  explicit MemImage(uint64_t salt = 0) : salt_(salt) {}

  static uint8_t initial_byte(uint64_t addr, uint64_t salt) {
    uint64_t x = addr * 0x9E3779B97F4A7C15ull + salt;
    x ^= x >> 29;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 32;
    return uint8_t(x);
  }

  uint8_t byte(uint64_t addr) const {
    auto it = lines_.find(addr >> 6);
    if (it == lines_.end()) return initial_byte(addr, salt_);
    return it->second[addr & 63];
  }

  LineData line(uint64_t line_addr) const {
    auto it = lines_.find(line_addr);
    if (it != lines_.end()) return it->second;
    LineData d;
    for (int i = 0; i < 64; i++) d[i] = initial_byte((line_addr << 6) + i, salt_);
    return d;
  }

  void write_byte(uint64_t addr, uint8_t v) {
    auto it = lines_.find(addr >> 6);
    if (it == lines_.end()) it = lines_.emplace(addr >> 6, line(addr >> 6)).first;
    it->second[addr & 63] = v;
  }

  void write_line(uint64_t line_addr, const LineData& data, uint64_t strobe) {
    if (strobe == 0) return;
    auto it = lines_.find(line_addr);
    if (it == lines_.end()) it = lines_.emplace(line_addr, line(line_addr)).first;
    for (int i = 0; i < 64; i++)
      if ((strobe >> i) & 1) it->second[i] = data[i];
  }

  uint64_t salt() const { return salt_; }

 private:
  uint64_t salt_;
  std::unordered_map<uint64_t, LineData> lines_;
};

}  // namespace sbk
