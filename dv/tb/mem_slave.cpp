#include "mem_slave.h"

#include "Vsbk_llc.h"
#include "dut_io.h"

namespace sbk {

std::string MemSlave::describe() const {
  std::string s = "downstream: " + std::to_string(reads_.size()) + " reads, " + std::to_string(writes_.size()) + " writes";
  char buf[96];
  for (const Read& r : reads_) {
    snprintf(buf, sizeof buf, "; read id %d line %llx beat %d due %llu", r.id, (unsigned long long)r.line, r.beat,
             (unsigned long long)r.due);
    s += buf;
  }
  for (const Write& w : writes_) {
    snprintf(buf, sizeof buf, "; write %s id %d line %llx beats %d%s", w.have_addr ? "addressed" : "without AW", w.id,
             (unsigned long long)w.line, w.beats, w.complete ? " complete" : "");
    s += buf;
  }
  return s;
}

void MemSlave::reset() {
  // a write with all its data is finished by the memory, the rest is lost
  for (Write& w : writes_) {
    if (w.have_addr && w.beats == 4 && w.resp == kOkay && (knobs.overtake || !w.complete))
      image.write_line(w.line, w.data, w.strobe);
  }
  reads_.clear();
  writes_.clear();
  r_cur_ = -1;
  r_valid_ = false;
  b_cur_ = -1;
}

int MemSlave::pick_read() {
  int best = -1;
  for (size_t i = 0; i < reads_.size(); i++) {
    const Read& r = reads_[i];
    if (r.due > env_.cycle) continue;
    bool older_same_id = false;
    for (size_t j = 0; j < i; j++) older_same_id = older_same_id || reads_[j].id == r.id;
    if (older_same_id) continue;
    if (best < 0 || r.due < reads_[size_t(best)].due) best = int(i);
  }
  return best;
}

int MemSlave::pick_write() {
  int best = -1;
  for (size_t i = 0; i < writes_.size(); i++) {
    const Write& w = writes_[i];
    if (!w.complete || w.due > env_.cycle) continue;
    bool older_same_id = false;
    for (size_t j = 0; j < i; j++) older_same_id = older_same_id || (writes_[j].have_addr && writes_[j].id == w.id);
    if (older_same_id) continue;
    if (best < 0 || w.due < writes_[size_t(best)].due) best = int(i);
  }
  return best;
}

void MemSlave::drive(Vsbk_llc* d) {
  if (env_.in_reset) {
    d->m_arready = 0;
    d->m_awready = 0;
    d->m_wready = 0;
    d->m_rvalid = 0;
    d->m_bvalid = 0;
    return;
  }
  ar_ready_ = env_.chance(knobs.ar_ready);
  aw_ready_ = env_.chance(knobs.aw_ready);
  w_ready_ = env_.chance(knobs.w_ready);
  d->m_arready = ar_ready_;
  d->m_awready = aw_ready_;
  d->m_wready = w_ready_;

  if (knobs.interleave && r_cur_ >= 0 && env_.chance(0.3)) r_cur_ = -1;
  if (r_cur_ < 0) r_cur_ = pick_read();
  r_valid_ = r_cur_ >= 0 && !env_.chance(knobs.r_idle);
  d->m_rvalid = r_valid_;
  if (r_valid_) {
    Read& r = reads_[size_t(r_cur_)];
    if (!r.have_data) {
      r.data = image.line(r.line);
      r.have_data = true;
    }
    d->m_rid = uint8_t(r.id);
    put_beat(d->m_rdata, 0, r.data.data() + 16 * r.beat);
    int resp = r.resp;
    if (resp != kOkay && r.error_beat >= 0 && r.beat != r.error_beat) resp = kOkay;
    if (resp == kOkay && knobs.exokay) resp = kExOkay;
    d->m_rresp = uint8_t(resp);
    d->m_rlast = r.beat == 3;
  }

  if (b_cur_ < 0) b_cur_ = pick_write();
  d->m_bvalid = b_cur_ >= 0;
  if (b_cur_ >= 0) {
    d->m_bid = uint8_t(writes_[size_t(b_cur_)].id);
    d->m_bresp = uint8_t(writes_[size_t(b_cur_)].resp);
  }
}

void MemSlave::complete_write(Write& w) {
  w.complete = true;
  w.due = env_.cycle + uint64_t(latency(knobs.write_latency_min, knobs.write_latency_max));
  w.resp = errors_.take_write_resp(w.line);
  if (logging) log.push_back(DownEvent{DownEvent::kWrite, w.line, w.data, w.strobe, env_.cycle, w.id});
  if (!knobs.overtake && w.resp == kOkay) image.write_line(w.line, w.data, w.strobe);
}

void MemSlave::sample(Vsbk_llc* d) {
  if (env_.in_reset) return;
  const uint64_t now = env_.cycle;

  if (ready_checks && (!d->m_rready || !d->m_bready))
    env_.fail("downstream: RREADY %d BREADY %d after the reset sweep", int(d->m_rready), int(d->m_bready));

  // responses
  if (r_valid_ && d->m_rready) {
    r_busy++;
    last_activity_ = now;
    Read& r = reads_[size_t(r_cur_)];
    r.beat++;
    if (r.beat == 4) {
      if (logging) fills_done.push_back(FillDone{r.line, r.id, r.resp, now});
      reads_.erase(reads_.begin() + r_cur_);
      r_cur_ = -1;
    } else if (knobs.interleave) {
      r_cur_ = -1;
    }
  }
  if (b_cur_ >= 0 && d->m_bready) {
    last_activity_ = now;
    Write& w = writes_[size_t(b_cur_)];
    if (knobs.overtake && w.resp == kOkay) image.write_line(w.line, w.data, w.strobe);
    if (w.resp != kOkay) failed_writes.push_back(FailedWrite{w.line, w.resp, now});
    if (logging) writes_done.push_back(WriteDone{w.line, w.id, w.resp, now});
    writes_.erase(writes_.begin() + b_cur_);
    b_cur_ = -1;
  }

  // read address
  if (ar_ready_ && d->m_arvalid) {
    last_activity_ = now;
    ar_count++;
    const uint64_t addr = d->m_araddr;
    const int id = d->m_arid;
    const uint64_t line = line_of(addr);
    if ((addr & 63) || d->m_arlen != 3 || d->m_arsize != 4 || d->m_arburst != kIncr)
      env_.fail("downstream AR 0x%llx len %d size %d burst %d is not one aligned line", (unsigned long long)addr,
                int(d->m_arlen), int(d->m_arsize), int(d->m_arburst));
    if (d->m_arlock || d->m_arcache != 3 || d->m_arprot || d->m_arqos)
      env_.fail("downstream AR attributes lock %d cache %d prot %d qos %d", int(d->m_arlock), int(d->m_arcache),
                int(d->m_arprot), int(d->m_arqos));
    if ((id >> 4) != int(line & uint64_t(num_banks_ - 1)) || (id & 15) >= mshrs_per_bank_)
      env_.fail("downstream ARID 0x%x for line 0x%llx is not {bank, MSHR}", id, (unsigned long long)line);
    for (const Read& r : reads_)
      if (r.id == id) env_.fail("downstream ARID 0x%x issued again before its data returned", id);
    for (const Write& w : writes_) {
      if (w.have_addr && w.line == line) {
        overtakes++;
        env_.fail("downstream AR for line 0x%llx while a write to it has no B yet", (unsigned long long)line);
        break;
      }
    }
    Read r{line, id, now + uint64_t(latency(knobs.read_latency_min, knobs.read_latency_max)), false, {},
           errors_.take_read_resp(line), 0, knobs.error_one_beat ? int(env_.rand_range(0, 3)) : -1};
    if (knobs.overtake) {
      r.data = image.line(line);
      r.have_data = true;
    }
    reads_.push_back(r);
    if (int(reads_.size()) > max_reads_out) max_reads_out = int(reads_.size());
    if (logging) log.push_back(DownEvent{DownEvent::kRead, line, {}, 0, now, id});
  }

  // write address and data; W may arrive ahead of its AW
  if (aw_ready_ && d->m_awvalid) {
    last_activity_ = now;
    aw_count++;
    const uint64_t addr = d->m_awaddr;
    if ((addr & 63) || d->m_awlen != 3 || d->m_awsize != 4 || d->m_awburst != kIncr)
      env_.fail("downstream AW 0x%llx len %d size %d burst %d is not one aligned line", (unsigned long long)addr,
                int(d->m_awlen), int(d->m_awsize), int(d->m_awburst));
    if (d->m_awlock || d->m_awcache != 3 || d->m_awprot || d->m_awqos)
      env_.fail("downstream AW attributes lock %d cache %d prot %d qos %d", int(d->m_awlock), int(d->m_awcache),
                int(d->m_awprot), int(d->m_awqos));
    if (d->m_awid >= 16) env_.fail("downstream AWID 0x%x is not an eviction buffer entry", int(d->m_awid));
    for (const Write& w : writes_)
      if (w.have_addr && w.id == d->m_awid)
        env_.fail("downstream AWID 0x%x issued again before its B", int(d->m_awid));
    for (const Write& w : writes_)
      if (w.have_addr && w.line == line_of(addr))
        env_.fail("downstream: two writes to line 0x%llx outstanding at once", (unsigned long long)line_of(addr));
    Write* slot = nullptr;
    for (Write& w : writes_)
      if (!w.have_addr) {
        slot = &w;
        break;
      }
    if (!slot) {
      writes_.emplace_back();
      slot = &writes_.back();
    }
    slot->have_addr = true;
    slot->line = line_of(addr);
    slot->id = d->m_awid;
    int addressed = 0;
    for (const Write& w : writes_) addressed += w.have_addr;
    if (addressed > max_writes_out) max_writes_out = addressed;
    if (slot->beats == 4) complete_write(*slot);
  }
  if (w_ready_ && d->m_wvalid) {
    last_activity_ = now;
    Write* slot = nullptr;
    for (Write& w : writes_)
      if (w.beats < 4) {
        slot = &w;
        break;
      }
    if (!slot) {
      writes_.emplace_back();
      slot = &writes_.back();
    }
    uint8_t bytes[16];
    get_beat(d->m_wdata, 0, bytes);
    const uint32_t strb = d->m_wstrb;
    for (int i = 0; i < 16; i++) {
      if (!((strb >> i) & 1)) continue;
      slot->data[size_t(16 * slot->beats + i)] = bytes[i];
      slot->strobe |= 1ull << (16 * slot->beats + i);
    }
    slot->beats++;
    if (bool(d->m_wlast) != (slot->beats == 4))
      env_.fail("downstream WLAST %d on beat %d of a line write", int(d->m_wlast), slot->beats);
    if (slot->beats == 4 && slot->have_addr) complete_write(*slot);
  }
}

}  // namespace sbk
