Design review
=============

The plan was reviewed before design work by working concrete cases through it.
Each row below is a fault shown with a failing case, the fix now in the plan, and the tests that cover it.
Rows DR-12 to DR-16 come from a second review of the plan, and DR-17 from the proofs of the invariants.
Rows DR-18 to DR-20 come from a review of the wait order for MSHRs, quota units and eviction buffer entries (architecture manual, section Wait order).
Row DR-21 comes from a review of the patrol's data correction (architecture manual, section ECC), after release 1.0 had left single errors behind a patrol at SCRUB_INTERVAL 1.
Rows DR-22 to DR-25 come from a review of the stride prefetcher's plan (specification, section Prefetching) before its design.

The status is the result of the last complete CI run on a clean clone of the main branch.
In CI the top-level tests of the default and min builds run in the coverage run, which gives their result with the same checkers, and a status of "passes in make test" covers that run for them (test plan, section Simulators).
Four of the named tests are long forms, which ``make test`` leaves to ``make test-long`` (test plan, section Long forms).
CI runs ``top_alloc_epochs`` and ``top_perf_realloc_stall`` in its coverage run, and ``top_umon_counters_b1`` and ``top_umon_counters_s16`` not at all, and their rows say so.

.. list-table::
   :header-rows: 1
   :widths: 5 27 8 22 30 8

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests
     - Status
   * - DR-1
     - Two reads miss on one line in consecutive cycles. The second one's MSHR compare was made at C before the first allocated at D, so it allocates a second MSHR and the line is installed in two ways.
     - data corruption
     - D decides on the state as it stands at D, correcting the C compares for the allocation, merge, reservation or retirement made one cycle earlier.
     - ``top_dr1_two_reads_same_line`` sends the pair from two ports and from one port with two IDs, 0 to 6 cycles apart, and requires one fill. ``bank_dr1`` requires at least 12 of its 16 pairs to enter the pipeline in consecutive cycles. The one-copy assertion is bound in both.
     - passes in make test
   * - DR-2
     - A read of a dirty victim line reaches D one cycle after the pass that evicts it, finds no eviction buffer entry yet, and its fill overtakes the write-back. The same happens when an entry retires and is reused between a lookup and its D.
     - data corruption
     - The eviction buffer entry and its address are reserved at the evicting pass's D, and a reserved full entry forwards once its data is in.
     - ``bank_dr2`` and ``bank_dr2_small`` fail unless a victim read reaches D one cycle behind the evicting pass, then reuse entries of a full buffer. ``top_dr2_read_behind_eviction`` sweeps the read from 8 cycles before to 16 after the eviction, with a memory that returns old data to an overtaking read and fails any fill sent while a write of its line is open. ``evict_reuse`` covers entry reuse.
     - passes in make test
   * - DR-3
     - A byte store reads its word at D, and before its merge write a second store, a read or a fill pass choosing that way uses the data array. A byte is lost or stale data returned. Correction passes and relocations have the same window.
     - data corruption
     - An operation whose write depends on its own read holds its set from D until the write is issued, and younger requests to the set wait at D.
     - ``bank_dr3`` covers back-to-back byte stores to one word, a byte store followed by a full-word store, and a fill pass into the stored way one cycle after the store under a one-way mask (required by the test). ``top_dr3_store_then_fill_one_way`` sends byte stores to one word from four ports beside such a fill. ``bank_ecc_data`` places a byte write right behind the read that queues a data correction but does not check that the two overlap. ``bank_preload`` requires a port read to enter A one cycle after a relocation, with and without a dirty victim, and ``top_lock_relocate`` sends reads 0 to 30 cycles after the preload command.
     - passes in make test
   * - DR-4
     - Nine stores merge into one MSHR during its fill. The ninth finds the target list full, has no rule, is dropped, and its ID hangs.
     - hang
     - A full target list is a reject reason, cleared when the entry retires.
     - ``top_dr4_target_overflow`` sends up to 20 stores and 20 reads to one line with a 300-cycle fill under the cycle watchdog and requires one fill. ``bank_dr4`` fails without a target-list reject, and ``bank_verilator`` runs it again.
     - passes in make test
   * - DR-5
     - With quota 1, the partition's only MSHR is freed one cycle before its next miss is checked. The miss is rejected, its queue blocks, and nothing ever wakes it.
     - hang
     - Blocking is a level, checked every cycle against the bank's wake levels.
     - ``top_dr5_quota_one_random`` runs random traffic at quota 1 and 4 MSHRs per bank under the watchdog. ``bank_dr5`` and ``bank_dr5_small`` sweep the release over 40 cycles around the next miss's check, fail without a quota reject, then run random traffic at quota 1.
     - passes in make test
   * - DR-6
     - A single tag bit flips in a set with four fills pending at 4 MSHRs per bank. Every fill pass is rejected for the syndrome and fill passes outrank the correction pass, so the bank livelocks.
     - hang
     - Correction passes rank above fill passes, and a single-bit tag error no longer rejects (see DR-14).
     - ``bank_dr6`` (4 MSHRs) flips a tag bit in a set with every MSHR's fill pending, and requires the set to drain, the entry to be rewritten and the error to be logged. ``top_dr6_tag_flip_fills_pending`` flips a tag bit through the macro models in a set with four fills pending at 4 MSHRs per bank, under the cycle watchdog.
     - passes in make test
   * - DR-7
     - Sampling on the global set index puts every sampled set in bank 0. Bank 0's directory needs four times the rows, and partitions that avoid bank 0 show no utility.
     - performance, sizing
     - Sample on the set-within-bank index, a multiple of ``NUM_BANKS`` x ``SETS_PER_BANK`` / ``UMON_SAMPLED_SETS`` in every bank.
     - ``top_dr7_sampling_all_banks`` and ``top_dr7_sampling_all_banks_max`` send a partition's traffic to banks 1 to 3 only and require its counters as the model predicts them. ``top_umon_counters_b1`` and ``top_umon_counters_s16`` cover one bank and 16 sampled sets, and ``umon_atd_random`` runs the slice at every bank and sampled-set count.
     - passes in make test, except ``top_umon_counters_b1`` and ``top_umon_counters_s16``, long forms that CI does not run, which passed in the last ``make test`` that held them
   * - DR-8
     - A dirty line with a double-bit error is evicted with that word's strobes cleared. A later read fills the old word from memory and returns it with OKAY.
     - data corruption
     - An 8-entry poison table at the downstream master marks such words, a matching fill installs them poisoned, a full-word write clears them, and a full table raises a fatal error.
     - ``bank_ecc_data`` evicts a dirty line with a double-bit error and reads it back as SLVERR against the bench's memory model, and checks that a partial write keeps the poison and a full-word write clears it. ``top_dr8_poison_round_trip`` makes the round trip through the macro models, the bank and the downstream master. ``evict_poison`` makes, matches and clears table entries and requires POISON_FULL on the ninth line. ``evict_random_poison`` adds random traffic. ``evict_bypass_poison`` and ``top_poison_direct_bypass`` send bypass writes into a marked word, which fail on the design before the table was checked for the direct bypass write.
     - passes in make test
   * - DR-9
     - With 16 MSHRs in all, an MSHR lives about 68 cycles plus a replay, which caps downstream R at about 89%.
     - performance
     - The target applies to the default build, and a blocked queue may wake when the freeing pass enters A (about 94%).
     - ``top_dr9_miss_bandwidth`` checks the 90% target at the default build. ``top_dr9_miss_bandwidth_m4`` reports the figure at 4 MSHRs per bank.
     - passes in make test
   * - DR-10
     - Several banks evict dirty victims in one cycle, or several MSHRs forward at once, but the buffer has at most two array ports. A victim is dropped or a stage after D stalls.
     - data corruption
     - A one-line victim register per bank, one buffer write per cycle round-robin, a reject while the register is full, and one forwarding read per cycle.
     - ``evict_full`` has every bank evict in one cycle into the last free entries. ``evict_reuse`` has every bank forward in one cycle. ``bank_dr10`` fails without a reject for a full victim register. ``top_dr10_all_banks_evict`` runs write traffic in all banks with 150- to 300-cycle write responses, requires 12 writes outstanding at once, and checks reads on the scoreboard.
     - passes in make test
   * - DR-11
     - The LRU array is never initialized, so ranks after reset are not a permutation and the victim is unpredictable.
     - wrong behaviour
     - The reset sweep writes every LRU and directory row in identity order.
     - ``top_dr11_random_initial_state`` starts from random state and checks the first fills of three sets per bank, and the first victims under a narrow mask, against the model. ``bank_dr11`` and ``bank_dr11_small`` start the bank from random register contents and use one-way masks to show which line sits in each way.
     - passes in make test
   * - DR-12
     - A full victim entry for line X waits for its B when a bypass write adds a partial entry for X. A read of X forwards the old full entry and installs X without the bypass bytes.
     - data corruption
     - A lookup sees only the newest entry for a line, and entries for one line go downstream oldest first.
     - ``top_dr12_bypass_write_after_victim`` holds the victim's B for 400 cycles, adds the bypass write and requires a later read to return the bypass bytes. ``bank_bypass`` and ``bank_bypass_small`` add the case of a line refetched, rewritten and evicted again before the first B. ``evict_partial`` and ``evict_newest`` check the lookup rule and the write-back order in the buffer.
     - passes in make test
   * - DR-13
     - An entry's B frees it while an MSHR still waits for its turn to read it, the entry is reused for another victim, and the MSHR copies the wrong line.
     - data corruption
     - An entry is freed only when its B is back and no MSHR waits to read it, including one that claims it in the same cycle.
     - ``evict_reuse`` has every bank claim an entry 0 to 5 cycles after the first B while the banks take new entries, and fails any entry freed with a claim pending. ``evict_random_stress`` repeats this at random.
     - passes in make test
   * - DR-14
     - A stuck tag bit gives the same syndrome after every rewrite, so a reject-and-correct rule rejects every request to its set forever.
     - hang
     - Single-bit tag errors are corrected in flight at the cost of one cycle, and the request's own tag write at D writes the corrected entry back.
     - ``bank_tag_stuck`` sticks a tag bit and sends 300 random reads and writes to its set, which must drain and read back correctly. ``bank_rand_ecc`` adds random flips under traffic.
     - passes in make test
   * - DR-15
     - Two participants with the same mask both keep ways 0 to 7, ways 8 to 15 go to neither, and a pinned way can be given away.
     - wrong behaviour
     - Pinned ways go first, then each participant keeps its unclaimed current ways in slot order, then the rest are filled from unclaimed pool ways, so every pool way has one owner.
     - ``alloc_engine`` (and its 8-way and 8-partition builds) runs the directed case of two participants with full masks and a pinned way, then thousands of random snapshots against the model's allocation. ``top_alloc_epochs`` predicts the exact masks over several epochs at the top level.
     - ``alloc_engine`` passes in make test, and ``top_alloc_epochs`` in the coverage run of CI
   * - DR-16
     - A preload meets another partition's miss in flight for its line, merges into it, and the line lands unlocked or locked in the other partition's way.
     - wrong behaviour
     - A preload request that meets an MSHR for its line is rejected and retried after the fill pass.
     - ``bank_preload`` sends a preload into a port miss in flight and requires a reject until the fill pass, then the lock in the preloading partition's way. ``top_lock_preload_vs_miss`` and ``top_model_cex_10`` do the same at the top level.
     - passes in make test
   * - DR-17
     - A preload hits its line in a way outside its partition's mask and holds D for one cycle to decide. Its partition's mask changes in the next cycle, and the relocation still installs into the way chosen under the old mask, evicting a line outside the new mask.
     - wrong behaviour
     - A preload whose mask changes while it sits at D chooses its relocation way again and decides again, as a fill pass does.
     - The proof ``pipe.relocation`` (``make formal``) found the case at step 5 and passes after the fix. ``bank_preload_mask_change`` fails on the design before the fix and passes after it. Choosing again cannot starve a request, because a mask changes at most once in 4 cycles (architecture manual, section Array hazards), and ``top_mask_storm`` commits a new mask every 4 cycles under misses, preloads and releases and requires every transaction and lock command to finish.
     - passes in make test and make formal
   * - DR-18
     - A port waits for its partition's quota while a port of another partition, never refused, streams misses into the same bank. When the quota frees, the other port's misses take every MSHR that frees during the waiter's trip to D, and the waiter is refused for MSHRs. The order bound does not hold for it.
     - unbounded wait
     - The first of a quota order whose quota wake level is high joins the MSHR order by its age, so MSHRs are hidden from every younger source until it is decided.
     - ``fair.alloc`` (``make formal``) counts the MSHRs taken by other sources while the tracked source waits for its quota with the quota free, and proves the count and the older sources together never exceed 5, the five ports and the engine input less the tracked one, as the order bound of the specification states. It assumes that the fill passes, the seventh source of the wait order, take no MSHR and wait for none, which ``fair.fill`` proves on the bank's stages and decision (test plan, section Harnesses). ``rsv_mshr_to_first`` of ``sbk_bank_rsv_sva`` checks in every bank of every simulation that only the first of the MSHR order allocates.
     - passes in make formal (``fair.alloc``, 36 s, and ``fair.fill``, 14 s, of processor time) and in the bank and top-level tests
   * - DR-19
     - A relocating preload is first in its bank's buffer order and takes an entry in its first cycle at D. A commit of its partition's mask makes it choose again, it has no promise left, and it is rejected on ``RSN_EB_FULL`` with its age kept, after its bank's ownership had already ended at the allocation. The other waiters of the bank wait through every other bank's ownership again, once per such commit.
     - unbounded wait
     - The buffer ownership ends when the first waiter is decided at D (accepted, rejected on another reason, or rejected after taking an entry in its first cycle), not at an allocation. The specification states that each such commit adds one entry to its bank's ownership.
     - ``fair.eb`` (``make formal``) lets the engine take an entry in a cycle without an outcome and proves the order bound with it. ``owner_in_turn`` and ``owner_promise_steady`` of the eviction buffer checker run in every top-level test. No test commits a mask in the cycle after a preload's first cycle.
     - passes in make formal (``fair.eb``, 58 s) for one entry per visit at D. The commit case is not simulated
   * - DR-20
     - Every waiter that is not first wakes on the same level, returns to D, is rejected again and kills its own younger requests, so a D slot is lost in each retry and units are handed out one per retry loop.
     - performance
     - The bank exports which sources wait behind an older one, and the port queues, the engine queue and the fill pass requester stay blocked until their source is first. Hiding only as many units as there are older waiters was not built, so units are still handed out one per trip while a resource is contended.
     - ``top_perf_hit_bw`` 5.0 beats per cycle, ``top_dr9_miss_bandwidth`` 100%, ``top_dr9_miss_bandwidth_m4`` 87.7%, ``top_perf_realloc_stall`` 0, ``top_isolation`` 0 and ``top_perf_hit_latency`` 8 cycles, as before the change. The retries saved were not counted.
     - passes in make test, and ``top_perf_realloc_stall`` in the coverage run of CI
   * - DR-21
     - A stuck data bit makes every read of some lines in bank 0 report a correctable error. With one pool of correction slots, in which a scrub request that finds no free slot is refused and waits for one, port reads retake each freed slot within three cycles, before the refused scrub request reaches D again. The patrol is refused forever, and the lock and maintenance requests behind it on the engine input never complete.
     - hang
     - Port reads hold at most one of the bank's two correction slots, and the other is kept for the patrol. A scrub request is taken at D only while the patrol's slot is free and holds it from D to E, where it queues its pass or frees the slot. Otherwise it is refused with ``RSN_CORRECT_BUSY`` and its engine queue blocks on the level ``correct_free``, a register of the slot, so the patrol waits for at most one correction pass of its own and one for reads, and never skips a correction. A read that finds the read slot taken skips its pass as before.
     - ``top_scrub_stuck_bit`` is the case at the top level, written apart and not in these sources. ``bank_scrub_stuck_bit`` sticks data bits in two lines of one set, reads them from four ports and runs four patrols of the set with a maintenance request behind each, which must all complete, with scrub requests refused and reads skipping their pass on the way. ``bank_scrub_slots`` and ``bank_scrub_slots_small`` put a single error in every way of a set, run back-to-back scrub requests over it alone and with reads of the same lines, and require the next patrol to find none. ``top_scrub_every_way``, ``top_scrub_every_way_b2s4`` and ``top_scrub_every_way_interval8`` do the same at SCRUB_INTERVAL 1 and 8, and ``top_release_mix_kept_3`` ends with a patrol that must correct the error it finds. The bank bench checks every refusal, every pass and both levels of the slots against its own model of them, and ``sbk_bank_corr_sva`` checks in every bank of every simulation that reads hold at most one slot and that every correction a scrub finds has its pass leave D.
     - the bank and top-level tests named pass in the simulator on these sources (test plan, section Patrol correction). The refusal slows a patrol of valid lines at short intervals, and ``top_scrub_idle_b2s4`` fails on the patrol time of the specification (test plan, section Known failures). No CI run was made on these sources, and ``top_scrub_stuck_bit`` has not run
   * - DR-22
     - PF_CFG starts every partition at level 0. At level 0 nothing is issued, so a rise rule of 16 issued prefetches never holds and prefetching never starts, and random traffic issues nothing, so an accuracy rule alone never lowers a level.
     - feature broken
     - Triggers are counted in each epoch even when the level lets them send nothing. Level 0 rises on 16 triggers, and fewer than 16 triggers in an epoch lowers a level.
     - ``top_pf_throttle_rise`` enables a partition at MIN 0 and MAX 4 under a used stride stream and requires one step up per epoch. ``top_pf_throttle_fall`` requires one step down per epoch to MIN under random traffic. The unit tests ``pf_thresholds`` and ``pf_rise_fall`` drive the counts around every threshold and the steps of several epochs.
     - ``top_pf_throttle_rise`` and the unit tests pass in the simulator. ``top_pf_throttle_fall``, a long form, passed once under Verilator
   * - DR-23
     - A stride-1 stream opens a new stream entry on every 4 KiB page. Its first trigger sends only the lines at distance and each later trigger only the furthest line, so lines 4 to 18 of every page are never prefetched and at most 45 of 64 lines are covered.
     - missed target
     - A trigger catches up, sending up to its degree of lines from the furthest line already sent, and a stream that runs off its page hands its stride and confidence to the same port's entry on the next page.
     - ``top_pf_stream``, ``top_pf_stream_down`` and ``top_pf_stream_stride3`` measure from the pins the share of demand reads whose line a prefetch fetched first, against 90% at level 4 with 60-cycle memory. The unit tests ``pf_stride``, ``pf_streams`` and ``pf_limit`` check every line sent, takeovers to the next page included.
     - pass in the simulator: 92.3%, 92.3% and 95.4% of demand reads covered, 0% with prefetching off
   * - DR-24
     - At 4 MSHRs per bank and PF_RESERVE 1, four prefetches of one bank enter A on consecutive idle cycles. Each forms its conditions at C before the one ahead allocates at D, so all four allocate and the bank has no free MSHR. PF_MSHR_MAX is passed the same way.
     - broken limit
     - C tests both limits one entry tighter while the request at D may allocate.
     - ``top_pf_limits_m4`` counts prefetch fills outstanding per bank from the downstream read IDs with PF_RESERVE 1 and PF_MSHR_MAX 2. The bank checker asserts both limits at every prefetch allocation in every simulation, and the bank unit tests ``bank_pf_limits`` and ``bank_pf_limits_small`` send back-to-back prefetches.
     - pass in the simulator: at most 2 prefetch fills of one partition open in one bank at MSHR_MAX 2, and at most 3 in a bank of 4 at RESERVE 1
   * - DR-25
     - A prefetch fill fails and is not logged. A port read of the line reaches D before the fill pass, merges, and is answered SLVERR with no DN_FILL_ERR in the log and no interrupt.
     - lost error report
     - An entry that is still a prefetch when its fill fails is freed at once with no install and no log, and lookups stop matching it in that cycle. After a demand merge the entry follows the failed demand fill rules, log included.
     - ``top_pf_fill_error`` sweeps a read of the line over the cycles around the merge window and the free, and checks the responses and the log against the model. The bank unit tests ``bank_pf_fill_error`` and ``bank_pf_fill_error_small`` send reads around the free.
     - pass in the simulator: reads whose AR handshake came 3 or more cycles before the failed fill's last beat got SLVERR and a logged DN_FILL_ERR, later ones fetched the line again
