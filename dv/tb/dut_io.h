#pragma once

#include <cstdint>
#include <cstring>

#include "verilated.h"

namespace sbk {

template <typename T>
inline void put_bits(T& sig, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  uint64_t cur = uint64_t(sig);
  cur = (cur & ~(mask << lsb)) | ((value & mask) << lsb);
  sig = T(cur);
}

template <typename T>
inline uint64_t get_bits(const T& sig, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return (uint64_t(sig) >> lsb) & mask;
}

template <std::size_t N>
inline void put_bits(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  while (width > 0) {
    const int word = lsb / 32;
    const int off = lsb % 32;
    const int n = (32 - off) < width ? (32 - off) : width;
    const uint32_t mask = (n == 32 ? 0xFFFFFFFFu : ((1u << n) - 1u)) << off;
    sig[word] = (sig[word] & ~mask) | ((uint32_t(value) << off) & mask);
    value >>= n;
    lsb += n;
    width -= n;
  }
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& sig, int lsb, int width) {
  uint64_t out = 0;
  int done = 0;
  while (done < width) {
    const int word = lsb / 32;
    const int off = lsb % 32;
    const int n = (32 - off) < (width - done) ? (32 - off) : (width - done);
    const uint64_t chunk = (uint64_t(sig[word]) >> off) & ((n == 32) ? 0xFFFFFFFFull : ((1ull << n) - 1));
    out |= chunk << done;
    done += n;
    lsb += n;
  }
  return out;
}

// 16 bytes at a 128-bit boundary
template <std::size_t N>
inline void put_beat(VlWide<N>& sig, int index, const uint8_t* bytes) {
  for (int w = 0; w < 4; w++) {
    uint32_t v;
    std::memcpy(&v, bytes + 4 * w, 4);
    sig[index * 4 + w] = v;
  }
}

template <std::size_t N>
inline void get_beat(const VlWide<N>& sig, int index, uint8_t* bytes) {
  for (int w = 0; w < 4; w++) {
    const uint32_t v = sig[index * 4 + w];
    std::memcpy(bytes + 4 * w, &v, 4);
  }
}

}  // namespace sbk
