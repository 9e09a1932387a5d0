#include "axi_master.h"

#include <string>

#include "Vsbk_llc.h"
#include "dut_io.h"

namespace sbk {

void AxiMaster::push(const TxnPtr& t) {
  if (t->queued) {
    env_.fail("testbench: transaction %llu issued twice", (unsigned long long)t->serial);
    return;
  }
  t->queued = true;
  t->port = port_;
  t->t_queue = env_.cycle;
  if (t->write)
    wq_.push_back(t);
  else
    rq_.push_back(t);
}

void AxiMaster::drop_all() {
  rq_.clear();
  wq_.clear();
  ar_cur_.reset();
  aw_cur_.reset();
  w_order_.clear();
  w_valid_ = false;
  for (auto& q : rd_out_) q.clear();
  for (auto& q : wr_out_) q.clear();
  r_burst_.reset();
  ar_valid_ = aw_valid_ = false;
  reads_out_ = writes_out_ = 0;
}

uint64_t AxiMaster::oldest_read_start() const {
  uint64_t t = env_.cycle;
  for (const auto& q : rd_out_)
    for (const TxnPtr& x : q) t = std::min(t, x->t_addr);
  return t;
}

std::string AxiMaster::describe() const {
  std::string s = "port " + std::to_string(port_) + ": queued " + std::to_string(queued()) + ", reads out " +
                  std::to_string(reads_out_) + ", writes out " + std::to_string(writes_out_);
  for (int id = 0; id < 16; id++) {
    if (!rd_out_[id].empty())
      s += ", read id " + std::to_string(id) + " x" + std::to_string(rd_out_[id].size()) + " (addr 0x" +
           [&] {
             char b[96];
             const AxiTxn& t = *rd_out_[id].front();
             snprintf(b, sizeof b, "%llx len %d size %d burst %d user %d%s", (unsigned long long)t.burst.addr,
                      t.burst.len, t.burst.size, t.burst.burst, t.user, t.lock ? " exclusive" : "");
             return std::string(b);
           }() +
           ", " + std::to_string(rd_out_[id].front()->r_recv) + " beats)";
    if (!wr_out_[id].empty()) {
      const AxiTxn& t = *wr_out_[id].front();
      char b[96];
      snprintf(b, sizeof b, "addr 0x%llx len %d size %d burst %d user %d%s, ", (unsigned long long)t.burst.addr,
               t.burst.len, t.burst.size, t.burst.burst, t.user, t.lock ? " exclusive" : "");
      s += ", write id " + std::to_string(id) + " x" + std::to_string(wr_out_[id].size()) + " (" + b +
           std::to_string(t.w_sent) + " beats sent)";
    }
  }
  if (!w_order_.empty()) s += ", W pending for " + std::to_string(w_order_.size());
  return s;
}

void AxiMaster::drive(Vsbk_llc* d) {
  const int p = port_;
  if (env_.in_reset) {
    put_bits(d->s_arvalid, p, 1, 0);
    put_bits(d->s_awvalid, p, 1, 0);
    put_bits(d->s_wvalid, p, 1, 0);
    put_bits(d->s_rready, p, 1, 0);
    put_bits(d->s_bready, p, 1, 0);
    return;
  }

  // read address
  if (!ar_cur_ && !rq_.empty() && rq_.front()->not_before <= env_.cycle && reads_out_ < knobs.max_reads &&
      !env_.chance(knobs.ar_idle)) {
    ar_cur_ = rq_.front();
    rq_.pop_front();
    reads_out_++;
  }
  ar_valid_ = bool(ar_cur_);
  put_bits(d->s_arvalid, p, 1, ar_valid_);
  if (ar_cur_) {
    const AxiTxn& t = *ar_cur_;
    put_bits(d->s_arid, p * 4, 4, t.id);
    put_bits(d->s_araddr, p * 40, 40, t.burst.addr);
    put_bits(d->s_arlen, p * 8, 8, t.burst.len);
    put_bits(d->s_arsize, p * 3, 3, t.burst.size);
    put_bits(d->s_arburst, p * 2, 2, t.burst.burst);
    put_bits(d->s_arlock, p, 1, t.lock);
    put_bits(d->s_arcache, p * 4, 4, 0x3);
    put_bits(d->s_arprot, p * 3, 3, 0);
    put_bits(d->s_arqos, p * 4, 4, 0);
    put_bits(d->s_aruser, p * 4, 4, t.user);
  }

  // write address; W of the same burst may lead by up to w_lead cycles
  if (!aw_cur_ && !wq_.empty() && wq_.front()->not_before <= env_.cycle && writes_out_ < knobs.max_writes &&
      !env_.chance(knobs.aw_idle)) {
    aw_cur_ = wq_.front();
    wq_.pop_front();
    writes_out_++;
    w_order_.push_back(aw_cur_);
    aw_hold_ = knobs.w_lead > 0 ? int(env_.rand_range(0, uint64_t(knobs.w_lead))) : 0;
  }
  aw_valid_ = aw_cur_ && aw_hold_ == 0;
  if (aw_cur_ && aw_hold_ > 0) aw_hold_--;
  put_bits(d->s_awvalid, p, 1, aw_valid_);
  if (aw_cur_) {
    const AxiTxn& t = *aw_cur_;
    put_bits(d->s_awid, p * 4, 4, t.id);
    put_bits(d->s_awaddr, p * 40, 40, t.burst.addr);
    put_bits(d->s_awlen, p * 8, 8, t.burst.len);
    put_bits(d->s_awsize, p * 3, 3, t.burst.size);
    put_bits(d->s_awburst, p * 2, 2, t.burst.burst);
    put_bits(d->s_awlock, p, 1, t.lock);
    put_bits(d->s_awcache, p * 4, 4, 0x3);
    put_bits(d->s_awprot, p * 3, 3, 0);
    put_bits(d->s_awqos, p * 4, 4, 0);
    put_bits(d->s_awuser, p * 4, 4, t.user);
  }

  // write data
  if (!w_valid_ && !w_order_.empty() && w_order_.front()->w_sent != w_order_.front()->w_hold_at &&
      !env_.chance(knobs.w_idle))
    w_valid_ = true;
  put_bits(d->s_wvalid, p, 1, w_valid_);
  if (w_valid_) {
    const AxiTxn& t = *w_order_.front();
    put_beat(d->s_wdata, p, t.wdata[size_t(t.w_sent)].data());
    put_bits(d->s_wstrb, p * 16, 16, t.wstrb[size_t(t.w_sent)]);
    put_bits(d->s_wlast, p, 1, t.w_sent == t.burst.len);
  }

  r_ready_ = env_.chance(knobs.r_ready);
  b_ready_ = env_.chance(knobs.b_ready);
  put_bits(d->s_rready, p, 1, r_ready_);
  put_bits(d->s_bready, p, 1, b_ready_);
}

void AxiMaster::sample(Vsbk_llc* d) {
  const int p = port_;
  if (env_.in_reset) return;
  const uint64_t now = env_.cycle;

  // responses first, so a response in the cycle of its own request is caught
  if (r_ready_ && get_bits(d->s_rvalid, p, 1)) {
    const int id = int(get_bits(d->s_rid, p * 4, 4));
    const bool last = get_bits(d->s_rlast, p, 1);
    const int resp = int(get_bits(d->s_rresp, p * 2, 2));
    r_beats_++;
    if (r_burst_ && r_burst_->id != id) {
      env_.fail("port %d: R beat of id %d interleaved into the burst of id %d", p, id, r_burst_->id);
    }
    if (rd_out_[size_t(id)].empty()) {
      env_.fail("port %d: R beat with id %d and no read outstanding on that id", p, id);
    } else {
      TxnPtr t = rd_out_[size_t(id)].front();
      const int beat = t->r_recv;
      if (beat == 0) t->t_first = now;
      get_beat(d->s_rdata, p, t->rdata[size_t(beat)].data());
      t->rresp[size_t(beat)] = resp;
      t->r_recv++;
      const bool want_last = t->r_recv == t->burst.beats();
      if (last != want_last)
        env_.fail("port %d id %d: RLAST %d on beat %d of %d (addr 0x%llx)", p, id, int(last), beat,
                  t->burst.beats(), (unsigned long long)t->burst.addr);
      if (on_read_beat) on_read_beat(*t, beat);
      r_burst_ = want_last ? nullptr : t;
      if (want_last) {
        rd_out_[size_t(id)].pop_front();
        reads_out_--;
        t->done = true;
        t->t_done = now;
        if (t->on_done) t->on_done(*t);
      }
    }
  }

  if (b_ready_ && get_bits(d->s_bvalid, p, 1)) {
    const int id = int(get_bits(d->s_bid, p * 4, 4));
    const int resp = int(get_bits(d->s_bresp, p * 2, 2));
    if (wr_out_[size_t(id)].empty()) {
      env_.fail("port %d: B with id %d and no write outstanding on that id", p, id);
    } else {
      TxnPtr t = wr_out_[size_t(id)].front();
      if (t->w_sent != t->burst.beats())
        env_.fail("port %d id %d: B after %d of %d W beats", p, id, t->w_sent, t->burst.beats());
      wr_out_[size_t(id)].pop_front();
      writes_out_--;
      t->bresp = resp;
      t->done = true;
      t->t_done = now;
      if (on_write_resp) on_write_resp(*t);
      if (t->on_done) t->on_done(*t);
    }
  }

  if (ar_valid_ && get_bits(d->s_arready, p, 1)) {
    TxnPtr t = ar_cur_;
    ar_cur_.reset();
    t->t_addr = now;
    t->addr_done = true;
    t->rdata.assign(size_t(t->burst.beats()), {});
    t->rresp.assign(size_t(t->burst.beats()), -1);
    rd_out_[size_t(t->id)].push_back(t);
    if (on_read_addr) on_read_addr(*t);
  }

  if (aw_valid_ && get_bits(d->s_awready, p, 1)) {
    TxnPtr t = aw_cur_;
    aw_cur_.reset();
    t->t_addr = now;
    t->addr_done = true;
    wr_out_[size_t(t->id)].push_back(t);
    if (on_write_addr) on_write_addr(*t);
  }

  if (w_valid_ && get_bits(d->s_wready, p, 1)) {
    TxnPtr t = w_order_.front();
    t->w_sent++;
    w_valid_ = false;
    if (t->w_sent == t->burst.beats()) w_order_.pop_front();
  }
}

}  // namespace sbk
