// one bank's view of the shared eviction buffer
interface sbk_eb_if;
  import sbk_pkg::*;

  // free entry held for this bank, and a registered promise that there is one
  // The bank decides on the promise, so only checkers and benches read the valid flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               grant_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          EB_W-1:0] grant_idx;
  logic                               grant_ready;

  // the bank has a source first in its wait order for an entry, which asks for ownership, and
  // that first is done at D
  logic                               want;
  logic                               done;

  // reservation at stage D
  logic                               alloc;
  sbk_eb_alloc_t                      alloc_rec;

  // lookup at stage D, newest entry of the line only
  logic          [   LINE_ADDR_W-1:0] lookup_line;
  logic                               lookup_hit;
  logic          [          EB_W-1:0] lookup_idx;
  logic                               lookup_full;

  // forwarding claim at stage D with the MSHR allocation
  logic                               claim;
  logic          [          EB_W-1:0] claim_idx;
  logic          [        MSHR_W-1:0] claim_mshr;

  // forwarded line, always accepted
  logic                               fwd_valid;
  logic          [        MSHR_W-1:0] fwd_mshr;
  logic          [        LINE_W-1:0] fwd_data;
  logic          [WORDS_PER_LINE-1:0] fwd_poison;

  // victim register into the buffer
  logic                               data_valid;
  logic                               data_ready;
  sbk_eb_data_t                       data;

  // entries still allocated
  logic          [    EB_ENTRIES-1:0] busy;

  modport bank(
      input grant_valid, grant_idx, grant_ready,
      output want, done,
      output alloc, alloc_rec,
      output lookup_line,
      input lookup_hit, lookup_idx, lookup_full,
      output claim, claim_idx, claim_mshr,
      input fwd_valid, fwd_mshr, fwd_data, fwd_poison,
      output data_valid, data,
      input data_ready,
      input busy
  );

  modport evict(
      output grant_valid, grant_idx, grant_ready,
      input want, done,
      input alloc, alloc_rec,
      input lookup_line,
      output lookup_hit, lookup_idx, lookup_full,
      input claim, claim_idx, claim_mshr,
      output fwd_valid, fwd_mshr, fwd_data, fwd_poison,
      input data_valid, data,
      output data_ready,
      output busy
  );

endinterface
