#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "Vsbk_llc.h"
#include "harness.h"
#include "tests.h"

namespace sbk {

inline AxiBurst burst_at(uint64_t addr, int len, int size, int type) {
  AxiBurst b;
  b.addr = addr;
  b.len = len;
  b.size = size;
  b.burst = type;
  return b;
}

inline int fills_of(const Harness& h, size_t mark, uint64_t line) {
  int n = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    n += h.mem->log[i].kind == DownEvent::kRead && h.mem->log[i].line == line;
  return n;
}

inline int writes_of(const Harness& h, size_t mark, uint64_t line) {
  int n = 0;
  for (size_t i = mark; i < h.mem->log.size(); i++)
    n += h.mem->log[i].kind == DownEvent::kWrite && h.mem->log[i].line == line;
  return n;
}

struct WriteData {
  std::vector<std::array<uint8_t, 16>> data;
  std::vector<uint16_t> strobes;
};

inline WriteData random_data(Harness& h, const AxiBurst& b, bool sparse) {
  AxiTxn t;
  t.burst = b;
  h.fill_write(t, sparse);
  return WriteData{t.wdata, t.wstrb};
}

inline bool exact_write_random(Harness& h, int port, int id, int user, const AxiBurst& b, bool sparse,
                               bool lock = false, WriteResult* out = nullptr) {
  WriteData w = random_data(h, b, sparse);
  return h.exact_write(port, id, user, b, w.data, w.strobes, lock, out);
}

// waits for every transaction and applies them to the model afterwards in the
// given order, for sequences whose end state does not depend on their order
inline bool run_concurrent(Harness& h, const std::vector<TxnPtr>& txns, uint64_t limit = 200000) {
  for (const TxnPtr& t : txns) h.issue(t);
  return h.run_until(
      [&] {
        for (const TxnPtr& t : txns)
          if (!t->done) return false;
        return true;
      },
      limit, "concurrent sequence");
}

inline void replay(Harness& h, const std::vector<TxnPtr>& txns) {
  for (const TxnPtr& t : txns) {
    if (t->write)
      h.model->write(t->port, t->id, t->user, t->burst, t->lock, t->wdata, t->wstrb);
    else
      h.model->read(t->port, t->id, t->user, t->burst, t->lock);
  }
}

}  // namespace sbk
