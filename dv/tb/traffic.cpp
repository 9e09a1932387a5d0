#include "traffic.h"

#include <algorithm>

namespace sbk {

AxiBurst random_burst(Env& env, const TrafficMix& mix) {
  AxiBurst b;
  const double kind = std::uniform_real_distribution<double>(0, 1)(env.rng);
  b.burst = kind < mix.incr ? kIncr : (kind < mix.incr + mix.wrap ? kWrap : kFixed);
  b.size = env.chance(mix.narrow) ? int(env.rand_range(0, 3)) : 4;
  const uint64_t nbytes = uint64_t(1) << b.size;
  const uint64_t line = mix.lines[env.rng() % mix.lines.size()];
  uint64_t addr = (line << 6) + env.rand_range(0, 63);
  if (b.burst == kWrap || !env.chance(mix.unaligned)) addr &= ~(nbytes - 1);
  b.addr = addr;
  if (b.burst == kWrap) {
    static const int lens[4] = {1, 3, 7, 15};
    b.len = lens[env.rng() % 4];
    while (mix.within_line && uint64_t(b.len + 1) * nbytes > 64) b.len = b.len / 2;
    if (b.len == 0) b.burst = kIncr;
  } else if (b.burst == kFixed) {
    b.len = int(env.rand_range(0, 15));
  } else {
    b.len = env.chance(mix.long_incr) ? int(env.rand_range(0, 255)) : int(env.rand_range(0, uint64_t(mix.short_len - 1)));
    const uint64_t aligned = addr & ~(nbytes - 1);
    const uint64_t boundary = mix.within_line ? 64 : 4096;
    const int room = int((boundary - (aligned & (boundary - 1))) / nbytes) - 1;
    if (b.len > room) b.len = room;
  }
  return b;
}

std::vector<uint64_t> lines_in_sets(const Harness& h, const std::vector<int>& sets, uint64_t tag_base, int tags) {
  std::vector<uint64_t> out;
  for (int bank = 0; bank < h.build.num_banks; bank++)
    for (int set : sets)
      for (int t = 0; t < tags; t++) out.push_back(h.line_in(bank, set, tag_base + uint64_t(t)));
  return out;
}

void TrafficRunner::start(int count_per_port) {
  left_.assign(mixes_.size(), count_per_port);
  pair_busy_.assign(mixes_.size(), {});
}

bool TrafficRunner::finished() const {
  for (int n : left_)
    if (n > 0) return false;
  for (const auto& busy : pair_busy_)
    for (bool b : busy)
      if (b) return false;
  return true;
}

void TrafficRunner::exclusive_pair(int port) {
  const TrafficMix& mix = mixes_[size_t(port)];
  const int pairs = 16 - mix.ids;
  if (pairs <= 0 || mix.exclusive_lines.empty()) return;
  const int slot = int(env_rand(h_.env, uint64_t(pairs)));
  const int id = mix.ids + slot;
  if (pair_busy_[size_t(port)][size_t(id)]) return;
  const uint64_t line = mix.exclusive_lines[size_t(port * pairs + slot) % mix.exclusive_lines.size()];
  pair_busy_[size_t(port)][size_t(id)] = true;
  AxiBurst b;
  b.size = int(env_rand(h_.env, 5));
  b.addr = (line << 6) + (env_rand(h_.env, 64) & ~((uint64_t(1) << b.size) - 1));
  b.len = 0;
  b.burst = kIncr;
  const int user = mix.partitions[0];
  TxnPtr rd = h_.make_read(port, id, user, b, true);
  rd->on_done = [this, port, id, user, b](AxiTxn& r) {
    if (r.rresp[0] != kExOkay) {
      pair_busy_[size_t(port)][size_t(id)] = false;
      return;
    }
    TxnPtr wr = h_.make_write(port, id, user, b, true);
    wr->on_done = [this, port, id](AxiTxn& w) {
      pair_busy_[size_t(port)][size_t(id)] = false;
      if (w.bresp == kExOkay) {
        exclusive_ok++;
      } else {
        exclusive_failed++;
        h_.env.fail("port %d id %d: exclusive write to a line no one else writes returned %d", port, id, w.bresp);
      }
    };
    h_.issue(wr);
  };
  h_.issue(rd);
}

void TrafficRunner::step() {
  for (size_t p = 0; p < mixes_.size(); p++) {
    if (left_[p] <= 0) continue;
    if (mixes_[p].lines.empty()) {
      left_[p] = 0;
      continue;
    }
    AxiMaster& m = *h_.ports[p];
    if (m.queued() >= 3) continue;
    const TrafficMix& mix = mixes_[p];
    left_[p]--;
    issued++;
    if (h_.env.chance(mix.exclusive_pair)) {
      exclusive_pair(int(p));
      continue;
    }
    AxiBurst b = random_burst(h_.env, mix);
    if (shape) shape(b);
    const int id = int(env_rand(h_.env, uint64_t(mix.ids)));
    const int user = mix.partitions[env_rand(h_.env, mix.partitions.size())];
    const bool lock = h_.env.chance(mix.exclusive_shared) && !(b.burst == kFixed && b.len > 0);
    TxnPtr t;
    if (h_.env.chance(mix.write_share)) {
      t = h_.make_write(int(p), id, user, b, lock);
      h_.fill_write(*t, h_.env.chance(mix.sparse_strobes));
      if (h_.env.chance(mix.zero_strobes)) {
        std::fill(t->wstrb.begin(), t->wstrb.end(), uint16_t(0));
        zero_strobe_writes++;
      }
    } else {
      t = h_.make_read(int(p), id, user, b, lock);
    }
    h_.issue(t);
  }
}

bool TrafficRunner::run(uint64_t limit) {
  const uint64_t start = h_.env.cycle;
  while (!finished()) {
    if (h_.hung()) return false;
    if (h_.env.cycle - start > limit) {
      h_.env.fail("traffic not finished after %llu cycles", (unsigned long long)limit);
      return false;
    }
    step();
    if (every_cycle) every_cycle();
    h_.tick();
  }
  return h_.drain();
}

}  // namespace sbk
