#include "apb_master.h"

#include "Vsbk_llc.h"

namespace sbk {

void ApbMaster::drive(Vsbk_llc* d) {
  if (env_.in_reset) phase_ = kIdle;
  if (phase_ == kIdle && !queue_.empty() && !env_.in_reset) {
    cur_ = queue_.front();
    queue_.pop_front();
    phase_ = kSetup;
  } else if (phase_ == kSetup) {
    phase_ = kAccess;
  }
  d->psel = phase_ != kIdle;
  d->penable = phase_ == kAccess;
  d->pwrite = cur_.write;
  d->paddr = cur_.addr;
  d->pwdata = cur_.data;
  d->pstrb = cur_.write ? cur_.strobe : 0;
  d->pprot = 0;
}

void ApbMaster::sample(Vsbk_llc* d) {
  if (phase_ != kAccess) return;
  if (!d->pready) {
    wait_cycles++;
    return;
  }
  if (d->pslverr) env_.fail("APB %s of 0x%03x answered PSLVERR", cur_.write ? "write" : "read", cur_.addr);
  phase_ = kIdle;
  if (cur_.done) cur_.done(d->prdata, d->pslverr, env_.cycle);
}

}  // namespace sbk
