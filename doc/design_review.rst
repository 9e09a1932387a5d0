Design review
=============

The plan was reviewed before design work by working concrete cases through it.
Each row below is a fault shown with a failing case, the fix now in the plan, and the test or run that will cover it.
The status column tracks that test.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 28 22 6

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-1
     - Two reads miss on one line in consecutive cycles. The second one's MSHR compare was made at C before the first allocated at D, so it allocates a second MSHR and the line is installed in two ways.
     - data corruption
     - D decides on the state as it stands at D, correcting the C compares for the allocation, merge, reservation or retirement made one cycle earlier.
     - ``top_dr1_two_reads_same_line`` (two ports, and one port with two IDs), with the one-copy assertion on
     - planned
   * - DR-2
     - A read of a dirty victim line reaches D one cycle after the pass that evicts it, finds no eviction buffer entry yet, and its fill overtakes the write-back. The same happens when an entry retires and is reused between a lookup and its D.
     - data corruption
     - The eviction buffer entry and its address are reserved at the evicting pass's D, and a reserved full entry forwards once its data is in.
     - ``top_dr2_read_behind_eviction`` with a memory model that returns old data when AR overtakes AW; ``evict_dr2_entry_reuse_full``
     - planned
   * - DR-3
     - A byte store reads its word at D, and before its merge write a second store, a read or a fill pass choosing that way uses the data array. A byte is lost or stale data returned. Correction passes and relocations have the same window.
     - data corruption
     - An operation whose write depends on its own read holds its set from D until the write is issued, and younger requests to the set wait at D.
     - ``bank_dr3_byte_store_pair``; ``bank_dr3_byte_then_word_store``; ``top_dr3_store_then_fill_one_way``; ``top_dr3_write_during_correction``; ``top_dr3_read_after_relocation``
     - planned
   * - DR-4
     - Nine stores merge into one MSHR during its fill. The ninth finds the target list full, has no rule, is dropped, and its ID hangs.
     - hang
     - A full target list is a reject reason, cleared when the entry retires.
     - ``top_dr4_target_overflow`` (more than 8 reads and more than 8 writes to one missing line) under the cycle watchdog
     - planned
   * - DR-5
     - With quota 1, the partition's only MSHR is freed one cycle before its next miss is checked. The miss is rejected, its queue blocks, and nothing ever wakes it.
     - hang
     - Blocking is a level, checked every cycle against the bank's wake levels.
     - ``top_dr5_quota_one_random`` at 4 MSHRs per bank under the watchdog; ``mshr_dr5_release_at_check``
     - planned
   * - DR-6
     - A single tag bit flips in a set with four fills pending at 4 MSHRs per bank. Every fill pass is rejected for the syndrome and fill passes outrank the correction pass, so the bank livelocks.
     - hang
     - Correction passes rank above fill passes, and a single-bit tag error no longer rejects (see DR-14).
     - ``top_dr6_tag_error_four_fills`` under the watchdog
     - planned
   * - DR-7
     - Sampling on the global set index puts every sampled set in bank 0. Bank 0's directory needs four times the rows, and partitions that avoid bank 0 show no utility.
     - performance, sizing
     - Sample on the set-within-bank index, a multiple of ``NUM_BANKS`` x 256 / ``UMON_SAMPLED_SETS`` in every bank.
     - ``top_dr7_monitor_banks_1_to_3`` at 16 and 64 sampled sets and at 1 and 4 banks, counters against the model
     - planned
   * - DR-8
     - A dirty line with a double-bit error is evicted with that word's strobes cleared. A later read fills the old word from memory and returns it with OKAY.
     - data corruption
     - An 8-entry poison table at the downstream master marks such words, a matching fill installs them poisoned, a full-word write clears them, and a full table raises a fatal error.
     - ``top_dr8_poison_round_trip``; ``top_dr8_poison_cleared_by_write``; ``top_dr8_poison_table_full``
     - planned
   * - DR-9
     - With 16 MSHRs in all, an MSHR lives about 68 cycles plus a replay, which caps downstream R at about 89%.
     - performance
     - The target applies to the default build, and a blocked queue may wake when the freeing pass enters A (about 94%).
     - ``top_dr9_miss_bandwidth`` at the default build and at 4 banks of 4 MSHRs, figure reported
     - planned
   * - DR-10
     - Several banks evict dirty victims in one cycle, or several MSHRs forward at once, but the buffer has at most two array ports. A victim is dropped or a stage after D stalls.
     - data corruption
     - A one-line victim register per bank, one buffer write per cycle round-robin, a reject while the register is full, and one forwarding read per cycle.
     - ``top_dr10_all_banks_evict`` with a full eviction buffer, checked by the scoreboard
     - planned
   * - DR-11
     - The LRU array is never initialized, so ranks after reset are not a permutation and the victim is unpredictable.
     - wrong behaviour
     - The reset sweep writes every LRU and directory row in identity order.
     - ``top_dr11_random_initial_state``, first victims of a set against the model
     - planned
   * - DR-12
     - A full victim entry for line X waits for its B when a bypass write adds a partial entry for X. A read of X forwards the old full entry and installs X without the bypass bytes.
     - data corruption
     - A lookup sees only the newest entry for a line, and entries for one line go downstream oldest first.
     - ``top_dr12_bypass_write_after_victim``; ``evict_dr12_two_full_entries``
     - planned
   * - DR-13
     - An entry's B frees it while an MSHR still waits for its turn to read it, the entry is reused for another victim, and the MSHR copies the wrong line.
     - data corruption
     - An entry is freed only when its B is back and no MSHR waits to read it, including one that claims it in the same cycle.
     - ``evict_dr13_reuse_before_forward`` (four banks forwarding in one cycle, early B)
     - planned
   * - DR-14
     - A stuck tag bit gives the same syndrome after every rewrite, so a reject-and-correct rule rejects every request to its set forever.
     - hang
     - Single-bit tag errors are corrected in flight at the cost of one cycle, and the rewrite is left to a correction pass.
     - ``bank_dr14_stuck_tag_bit`` under the watchdog
     - planned
   * - DR-15
     - Two participants with the same mask both keep ways 0 to 7, ways 8 to 15 go to neither, and a pinned way can be given away.
     - wrong behaviour
     - Pinned ways go first, then each participant keeps its unclaimed current ways in slot order, then the rest are filled from unclaimed pool ways, so every pool way has one owner.
     - ``alloc_dr15_shared_masks``; ``alloc_dr15_pinned_way_kept``
     - planned
   * - DR-16
     - A preload meets another partition's miss in flight for its line, merges into it, and the line lands unlocked or locked in the other partition's way.
     - wrong behaviour
     - A preload request that meets an MSHR for its line is rejected and retried after the fill pass.
     - ``top_dr16_preload_meets_miss``
     - planned
