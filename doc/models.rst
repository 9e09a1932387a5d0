Protocol models
===============

The ordering and replay rules of the bank are checked with two Murphi models, written before the bank RTL.
The message model (``dv/murphi/sbk_msg.m``) moves every request, MSHR entry, eviction buffer entry and
downstream transfer one atomic step at a time, in every order the units allow. The pipeline model
(``dv/murphi/sbk_pipe.m``) advances stages A to E one clock edge at a time, with the tag, state and data RAMs,
the MSHR table and the eviction buffer. Rumur (Debian package ``rumur``) explores every reachable state of
each model. The rules listed under "Rules for the bank" are the ones the models needed, and they belong to
the bank specification.

Running the models
------------------

``make model`` generates the checker for each model, compiles it with ``cc -O2 -mcx16`` and runs it with two
threads and a limit of 300 s. It runs each model at two sizes: the committed one and a wide copy made by
changing the size constants (``dv/murphi/model.mk``). The run fails on any error, on a deadlock, on a scenario
of the committed size that is never reached, and on the time limit. ``make model-bugs`` applies each
deliberate test bug in ``dv/murphi/bugs`` to a copy of its model in ``build/murphi/bugs`` and passes only if
the checker fails on the property that the bug file names. Neither target runs in CI.

Fields that are idle in a state (a free entry, an empty stage, an unused channel) are undefined, so that
states differ only in what matters. MSHR indices, buffer entries and line addresses are scalarsets, and
the checker merges states that differ only by a permutation of them. A request's content is chosen when it
first enters the pipeline, because a queued request that was never issued has no effect. Each run is
bounded by a budget of requests, after which the bank must drain.

Message model
-------------

A request is issued into the pipeline in one step and decided at D in another. A hit reads or writes the
line at once. A miss merges into the MSHR that holds its line, allocates an entry, or, for a write whose
partition has an empty mask, reserves an eviction buffer entry and goes downstream. An entry with all its
data takes a fill pass, which chooses the victim, reserves a buffer entry for a dirty victim, installs the
line (or bypasses the cache) and then answers its targets. The buffer sends each entry downstream, and
memory serves the AR of each MSHR and the AW of each entry in any order, updating a per-line value when it
performs a write. The lock engine issues preload, release and clean operations for its own partition through
the same pipeline.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Committed size
     - Wide size
   * - Ports
     - 2: port 0 with a queue of two requests, port 1 with one
     - same
   * - Lock engine
     - one preload, release or clean at a time
     - same
   * - Banks, sets, ways
     - 1, 1, 1
     - 1, 1, 2
   * - Line addresses
     - 2, each with two byte lanes of one bit
     - same
   * - Requests between arbiter and D
     - 2
     - same
   * - MSHRs
     - 2, with 2 targets each
     - same
   * - Quotas
     - 1 for partition 0, 2 for partitions 1 and 2
     - same
   * - Masks
     - partition 0 every way, partition 1 every way or none, partition 2 the last way
     - same
   * - Eviction buffer
     - 2 entries and one victim register
     - same
   * - Run length
     - 3 port requests, 1 engine operation, 1 mask commit
     - same

A write covers lane 0 or the whole line and writes 0 or 1 to each lane it covers. Port 0 is in partition
0, port 1 in partition 1 and the lock engine in partition 2. The write of the victim register into the
buffer waits for a grant that may be withheld, which stands for the other banks that share the buffer.

Pipeline model
--------------

Each rule of the pipeline model is one clock edge, taken with one arbiter choice: nothing, a fill pass, a
new or replayed port request, or an engine operation (a clean or a preload). Fill passes come first.
Downstream R, the buffer write grant, the forwarding read grant and a write-back with its B are inputs
sampled at the next edge, each one at most once per cycle. Masks, locks, relocation, bypass and partial
buffer entries are left to the message model, and a write-back is one event that writes memory and returns
B. M and E hold only the work that outlives D: the write of a full-word write hit or a fill at M, the merge
of a partial-word write at E and the victim data on its way to the victim register. Read data is checked at
D, where the data RAM is read.

.. list-table:: Pipeline timing
   :header-rows: 1

   * - Cycle
     - Work
   * - A
     - arbitration, tag RAM read of the registered row, state RAM read with forwarding of the ranks written at D
   * - T
     - row held, takes the tag entry and ranks written at D in this cycle
   * - C
     - MSHR lookup captured, row takes the tag entry and ranks written at D in this cycle
   * - D
     - lookup corrected, buffer lookup against registered state, quota and free counts, accept or reject,
       tag and rank write, data RAM read (every hit, fill and engine operation), first of the two cycles of a
       preload
   * - D + 1 (M)
     - write of a full-word write hit, line write of a fill pass
   * - D + 2 (E)
     - write of a partial-word merge
   * - D + 3
     - victim data in the victim register

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - Committed size
     - Wide size
   * - Ports
     - 2, each with a queue of two requests
     - 2, each with a queue of one
   * - Engine
     - one clean or preload per run
     - none
   * - Banks, sets, ways
     - 1, 1, 1
     - 1, 1, 2
   * - Line addresses
     - 2, each with two byte lanes of one bit
     - 3
   * - MSHRs and quotas
     - 2 with 2 targets, quota 1 for port 0 and 2 for port 1
     - same
   * - Eviction buffer
     - 2 entries and one victim register
     - 1 entry and one victim register
   * - Run length
     - 3 port requests
     - 4 port requests

The committed size has one way, so that two lines collide in the set and every fill evicts. The wide size
has two ways and three lines, so that victim choice follows the ranks in the state RAM.

Properties
----------

Each failure message begins with the name of the property it breaks.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked
   * - ``copy``
     - A line sits in at most one way, and it is either cached or held by one MSHR that has not installed
       it, never both.
   * - ``data``
     - A read hit returns the last write to its line in D order, and so does every read target when its
       entry responds. A cached line holds the last write. A line that is in no way, MSHR or buffer entry has
       its last write in memory.
   * - ``order``
     - The requests of one queue are accepted at D in queue order, each once.
   * - ``lost``
     - The responses owed to each port equal the targets and buffer completions held for it, so no
       accepted request is dropped or answered twice.
   * - ``message``
     - An R, B, forwarded line or victim write reaches only a unit that waits for it.
   * - ``lock``
     - A fill evicts only an unlocked line in its mask, and a preload leaves its line locked in a way of
       its partition.
   * - ``lru``
     - A fill evicts the least recently used way of the set as it stands at D (pipeline model).
   * - ``ram``
     - The data RAM takes one access per cycle (pipeline model).
   * - deadlock
     - No state but the drained bank lacks a move (message model) or has only moves that lead back to
       itself (pipeline model).

Order within an AXI ID is restored at the port by the read return buffer and the write response tracker, so
the models check the part that belongs to the bank: acceptance in queue order and exactly one response per
accepted request.

The committed sizes must also reach these scenarios, written as cover properties:

.. list-table::
   :header-rows: 1

   * - Model
     - Scenario
   * - pipeline
     - DR-1: a request reaches D one cycle after the allocation that its C-stage lookup missed.
   * - both
     - DR-2: a request for a victim line finds the entry reserved one cycle earlier, before its data.
   * - pipeline
     - DR-3: a request waits at D on a read-modify-write of its set.
   * - both
     - DR-4: a queue waits for a full target list.
   * - message
     - DR-5: a queue waits on its partition's quota.
   * - pipeline
     - DR-5: a queue blocks on its quota in the cycle after the entry it waited for was released.
   * - both
     - DR-10: a fill pass waits for the victim register while a buffer entry is free.
   * - message
     - The newest of two buffer entries for a line is partial and holds the fill read.
   * - both
     - A buffer entry whose B has returned stays for an MSHR that waits to forward from it.
   * - pipeline
     - A write-back B returns while a request for its line is at D.
   * - message
     - A preload waits for a line held by an MSHR.
   * - message
     - A write merges into an entry that waits for memory, and merged writes leave through the buffer when
       the fill bypasses the cache.
   * - pipeline
     - A queue blocked on a line is eligible while the fill pass that releases the line is in flight.
   * - pipeline
     - A hit reaches D while the write of a full-word write hit or a fill is due at M.
   * - pipeline
     - A preload holds D for its deciding cycle with a younger request behind it.
   * - pipeline
     - A port request reaches D matching the entry of a preload miss.

Results
-------

On the release sources (cbc3a4e) ``make model`` was run twice on the shared machine, at a load average of 17 to
35 on 8 cores. With its limit of 300 s it stopped the committed message model after about 2.86 million states,
with no error reported before the stop. With the limit raised (``make model MODEL_TIMEOUT=1800``) every
checker finished, and the table gives that run, each model checked with two threads (``dv/murphi/check.sh``).
The whole run took 4,171 s of wall clock and 996 s of CPU, generation and compilation included, so the wall
clock times below are set by the load and not by the models. On an idle machine the message models took 92 s
and 62 s on earlier sources with the same model files, and the pipeline models have not been timed on an idle
machine.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Wall clock (s)
   * - message
     - committed
     - 3,126,446
     - 11,616,707
     - 1,058
   * - message
     - wide
     - 2,141,599
     - 7,408,347
     - 638
   * - pipeline
     - committed
     - 4,108,754
     - 10,524,246
     - 1,000
   * - pipeline
     - wide
     - 3,581,502
     - 8,401,235
     - 314

No error, deadlock or unreached scenario was found in the committed models.

Rules for the bank
------------------

The models follow the bank architecture. Where it left a choice open, the models take the rule below, and
the bank RTL must follow it.

#. Every decision at D uses registered state. The MSHR match captured at C is corrected at D for the two
   actions of the request ahead in the previous cycle that change it: an allocation for the same line, which
   becomes the match, and the fill pass of the matched entry, which removes it. Merges and retirements need
   no correction, because they leave the match unchanged and an entry that has installed its line is never
   matched. Quota and free counts are read at D, and an allocation takes only an entry that was free at the
   start of the cycle.
#. An entry counts toward its partition's quota and the free count until its last response has left.
#. The tag row used at D includes every tag and rank write made at D before it. A request in T or C takes
   the tag entry and ranks written at D in that cycle. Nothing enters A in a cycle with a tag write (a write
   hit to a clean line, an install, a clean, a relocation). Ranks written at D in the cycle of the A read are
   forwarded into it. D computes new ranks from its own row and writes the whole rank vector.
#. Every hit, fill pass and engine operation reads the data RAM at D. A full-word write hit and a fill pass
   write one cycle later, at M, and a partial-word write two cycles later, at E. An operation at D that
   needs the data RAM holds the pipeline in a cycle taken by one of these later writes. Every request at D
   of a set holds in the two cycles after the D of a partial-word write, up to and including the cycle of
   its write. A preload spends a first cycle at D deciding and acts in the second.
#. A fill pass reads its line buffer and target list at D. A request for a line whose fill pass has entered
   the pipeline is rejected, as the architecture states. With the pass reading at D, a pipeline model
   without this reject broke no property (one run, not kept as a test bug), so the reject matters only if
   the RTL reads the line buffer or target list before D.
#. A write whose line is held by an MSHR follows the merge rules even when its partition's mask is empty.
   Only a write that misses both the tags and the MSHRs goes downstream directly.
#. A direct write and a fill pass that bypasses the cache with merged writes take a buffer entry and the
   victim register like a victim, and are rejected while either is unavailable. The strobes of an entry
   (all bytes for a victim or a clean, the written bytes for a bypass) are fixed when it is reserved, so a
   lookup knows whether it may forward before the data arrives. Writes merged into a bypassing entry are
   completed when that buffer entry's B returns.
#. A lookup uses only the newest buffer entry for its line. It forwards if that entry has all strobes set,
   whether reserved, holding data or with its B returned, and otherwise waits for that entry's B before
   sending the fill read. That B releases every MSHR waiting for it in the same cycle.
#. The victim register is reserved at D together with the buffer entry. A pass, a clean or a bypass write
   that needs it is rejected while it is reserved or full, not only while it holds data.
#. A buffer entry is freed in the first cycle in which its B has returned and no MSHR waits to forward from
   it, counting an MSHR that matched the entry at D in that same cycle. The condition is a level checked
   every cycle, so an entry whose last forward leaves in the cycle its B returns is still freed.
#. A queue is blocked on a level: no free MSHR, its partition at quota, its line held by an entry that has
   not installed (a full target list, a write behind a read target, a started fill pass), or no free buffer
   entry or victim register. A queue blocked on a line becomes eligible when the fill pass of the holding
   entry enters A. A fill pass rejected at D keeps its request and waits on the same buffer level.
#. A reject kills the younger requests of its queue in T and C and the one entering A in that cycle, and the
   queue rewinds to the rejected request.
#. A preload or a clean whose line is held by an MSHR that has not installed it is rejected and retried.

Rule 1 has one part that no run exercises: the correction for a fill pass that bypasses the cache. An
installing pass makes the tag row hit, so a pipeline model without the correction broke no property (one
run, not kept as a test bug), and the pipeline model has no bypass. The part follows from rule 7, because a
write that merged into an entry after its bypass would never reach memory.

What the models leave out
-------------------------

Both models leave out ECC syndromes and correction passes, poison, downstream errors, the exclusive monitor,
the utility monitors, maintenance operations other than clean, scrubbing, response backpressure and more
than one set or bank. Buffer contention from other banks appears only as a withheld grant. Requests cover
one line. Masks are the three fixed patterns above with one commit, lock ownership is not tracked, and a
release unlocks every locked line. Deadlock is checked, but a cycle of states that never drains (livelock)
is not, because Rumur's liveness check did not finish on an early, larger version of the message model. The
wide pipeline copy has no engine operation, one buffer entry and one queue slot per port. The preload of the
pipeline model keeps its two cycles at D and its allocation on a miss, but it takes no lock, never relocates
a line and has no preload result, and its miss uses the second partition's quota. The pipeline model runs
without scalarset schedules, because with them the checker did not report a state that only repeats itself
(seen with the DR-5 test bug). Its traces may therefore rename MSHR indices, entries and lines between
steps.

Deliberate test bugs
--------------------

The bugs below are deliberate test bugs. Each is applied by ``make model-bugs`` to a copy of its model and
never to the committed model. The table gives one run of ``make model-bugs`` on the pipeline model as it was
before the bank's M and E writes and the preload were added. With two checker threads a rerun may report a
different trace of the same fault.

After that update, the pipeline bugs were applied again one at a time with ``dv/murphi/plant.sh``, which
``make model-bugs`` runs for each bug. These were caught by the property in the table:
``pipe_allocation_not_corrected`` (6 rules), ``pipe_booked_ram_used`` (10), ``pipe_entering_request_not_killed``
(10), ``pipe_no_tag_write_bubble`` (13), ``pipe_row_not_forwarded_to_d`` (12), ``pipe_reserved_entry_hidden`` (21)
and ``pipe_no_set_hold`` (14, whose pattern now names the hold through the cycle of the merge's write).
``pipe_victim_register_reservation_ignored`` survived a first run in which the victim data reached the
register one cycle too early (at D + 2). With the register filled at D + 3, as in the bank, it was caught by
deadlock after 24 rules, and the other six were not run again on that version. ``pipe_free_ignores_same_cycle_match``,
``pipe_wake_on_release_event`` and ``pipe_ranks_not_forwarded`` were not run again, nor were the message
model's bugs.

.. list-table::
   :header-rows: 1

   * - Bug
     - Model and size
     - Rule broken
     - Caught by
     - Trace (rules)
     - Test
   * - ``msg_bypass_ignores_mshr``
     - message, committed
     - A write with an empty mask goes downstream even though an MSHR holds its line.
     - ``data: a cached line holds the last write``
     - 7
     - ``top_model_cex_3``
   * - ``msg_entry_freed_under_forward``
     - message, committed
     - An entry is freed when its B returns even though an MSHR still waits to forward from it.
     - ``deadlock``
     - 16
     - ``top_model_cex_9``
   * - ``msg_full_target_list_dropped``
     - message, committed
     - DR-4: a request that finds the target list full is accepted and dropped.
     - ``lost: every accepted request is answered exactly once``
     - 7
     - ``top_model_cex_6``
   * - ``msg_oldest_entry_matches``
     - message, committed
     - A lookup takes the oldest buffer entry for the line instead of the newest.
     - ``data: a cached line holds the last write``
     - 13
     - ``top_model_cex_8``
   * - ``msg_partial_entry_not_awaited``
     - message, committed
     - A miss behind a partial buffer entry sends its fill read at once instead of after that entry's B.
     - ``data: a cached line holds the last write``
     - 10
     - ``top_model_cex_12``
   * - ``msg_preload_merges``
     - message, wide
     - A preload that finds its line held by an MSHR merges into it instead of waiting.
     - ``lock: a preload leaves its line locked in a way of its partition``
     - 7
     - ``top_model_cex_10``
   * - ``msg_reserved_entry_hidden``
     - message, committed
     - DR-2: a reserved eviction buffer entry takes no part in lookups until its data arrives.
     - ``data: a cached line holds the last write``
     - 10
     - ``top_model_cex_4``
   * - ``msg_same_line_writes_overlap``
     - message, committed
     - Buffer entries for one line go downstream in any order and together.
     - ``data: a line held nowhere in the bank has its last write in memory``
     - 14
     - ``top_model_cex_13``
   * - ``msg_victim_register_unchecked``
     - message, committed
     - DR-10: a reservation needs only a free entry, so a second victim overwrites the victim register.
     - ``deadlock``
     - 14
     - ``top_model_cex_7``
   * - ``msg_write_merges_after_read``
     - message, committed
     - A write merges into an entry that already holds a read target.
     - ``data: a read target returns the last write before it``
     - 8
     - ``top_model_cex_11``
   * - ``msg_younger_not_killed``
     - message, committed
     - A reject removes only the rejected request and leaves the younger ones of its queue in the pipeline.
     - ``order: a request reached D ahead of an older one of its queue``
     - 7
     - ``top_model_cex_14``
   * - ``pipe_allocation_not_corrected``
     - pipeline, committed
     - DR-1: the C-stage MSHR lookup is not corrected for the allocation made at D one cycle earlier.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 6
     - ``top_model_cex_15``
   * - ``pipe_booked_ram_used``
     - pipeline, committed
     - D uses the data RAM in a cycle booked by a pending write.
     - ``ram: a data RAM access while the RAM is booked``
     - 13
     - ``top_model_cex_22``
   * - ``pipe_entering_request_not_killed``
     - pipeline, committed
     - A request of the rejected queue that enters A in the reject cycle is not killed.
     - ``order: a request reached D ahead of an older one of its queue``
     - 9
     - ``top_model_cex_21``
   * - ``pipe_free_ignores_same_cycle_match``
     - pipeline, committed
     - An entry whose B returns is freed unless an MSHR waited on it before this cycle's D.
     - ``deadlock``
     - 20
     - ``top_model_cex_2``
   * - ``pipe_no_set_hold``
     - pipeline, committed
     - DR-3: a younger request uses the set between the read and the write of a read-modify-write.
     - ``data: a cached line holds the last write``
     - 13
     - ``top_model_cex_16``
   * - ``pipe_no_tag_write_bubble``
     - pipeline, committed
     - The arbiter issues into A in the cycle of a tag write, so the one-port tag RAM read returns the old row.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 13
     - ``top_model_cex_18``
   * - ``pipe_ranks_not_forwarded``
     - pipeline, wide
     - The state RAM read at A misses the ranks written at D in the same cycle.
     - ``lru: a fill evicts the least recently used way of the set as it stands at D``
     - 19
     - ``top_model_cex_20``
   * - ``pipe_reserved_entry_hidden``
     - pipeline, committed
     - DR-2: a reserved eviction buffer entry takes no part in lookups until its data arrives.
     - ``data: a cached line holds the last write``
     - 19
     - ``top_model_cex_5``
   * - ``pipe_row_not_forwarded_to_d``
     - pipeline, committed
     - The row moving from C to D misses the tag write made at D in that cycle.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 12
     - ``top_model_cex_19``
   * - ``pipe_victim_register_reservation_ignored``
     - pipeline, committed
     - DR-10: a pass checks the victim register for data only, so a victim still on its way from E is overwritten.
     - ``deadlock``
     - 21
     - ``top_model_cex_1``
   * - ``pipe_wake_on_release_event``
     - pipeline, committed
     - DR-5: a queue blocked on MSHR count or quota wakes on a release pulse instead of a level.
     - ``deadlock``
     - 17
     - ``top_model_cex_17``

Counterexamples and directed tests
----------------------------------

The first three counterexamples break the architecture as it was written, or a plain reading of it, and
are fixed by rules 9, 10 and 6. The others are the traces of the deliberate test bugs. Each trace is the
stimulus of a directed test of the top-level harness, written in ``dv/tb/tests_models.cpp`` and listed in
``dv/tb/models.mk`` (seeds 201 to 226). The tests run at the default build, and the ones named with
``_m4`` or ``_min`` repeat a test at that build.

A trace places requests at D, which the ports cannot do. A test whose trace puts a request at D next to a
fill pass, a write-back B or a bypass write therefore sends it over a window of relative timings, one cycle
apart, and fails unless some runs fall on each side of that event. These are ``top_model_cex_1``, 2, 4, 5,
7, 8, 9, 16 to 20 and 22. The side of a run is read as follows.

* HIT and MISS of the reading partition (``top_model_cex_5``, 18, 19 and 20).
* A forward or a fill of the victim line, which shows whether its entry had been freed (``top_model_cex_2``
  and 9).
* Whether the bypass write went downstream (``top_model_cex_4`` and 8), or a store reached memory as a
  bypass write (``top_model_cex_16``).
* A B to the port before the fill data of the other request returned, or an address handshake after that
  request's first R beat (``top_model_cex_1`` and 7).
* The issue cycle against the return of the fill data and the first response (``top_model_cex_17`` and
  22). This bounds the window but does not show the order at D.

The remaining tests sweep the gap between requests sent into idle ports, or need no alignment.

Every test runs under the scoreboard and the cycle watchdog, and the memory fails any fill sent while a
write of its line has no B. Where the order of concurrent requests is known, the test replays them into the
reference model in that order and compares the downstream traffic, the memory contents and later reads
with it. The model sends a fill where the bank forwards a line from the eviction buffer, so for a forwarded
line the test counts fills and write-backs itself.

Every test was run with ``make test-NAME`` and passes. Each run took between 2,000 and 19,500 simulated
cycles, as its status line reports. The runs against designs that carry the fault of each trace are given
below, under "Counterexample tests against faulted designs".

.. list-table::
   :header-rows: 1

   * - Test
     - Rule
     - Stimulus and check
     - Result
   * - ``top_model_cex_1``, ``top_model_cex_1_min``
     - architecture as written, rule 9
     - In one bank, a read miss whose fill evicts a dirty line and a full-line write miss that evicts another dirty line without a fill. The write is sent from 12 cycles before to 24 cycles after the read's fill latency, so that its pass moves across the read's pass. The second operation is always an eviction, never a clean. Expect both lines written back with their data, the downstream traffic of the model, and the first victim line read back with its data.
     - passes
   * - ``top_model_cex_2``
     - architecture as written, rule 10
     - Every bank evicts a dirty line, and reads of the four victims from a partition with an empty mask are sent together, 4 cycles before to 36 cycles after the fill latency plus the write response latency (counted from the evicting misses), so that the reads reach D around the B while their forwards compete for the buffer. Expect each read answered with the evicted data, one write-back and at most one fill per line, and memory as the model has it.
     - passes
   * - ``top_model_cex_3``
     - architecture as written, rule 6
     - A partial write miss of X, with a 150-cycle fill, and a write of other bytes of X from a partition with an empty mask 0 to 100 cycles later. Expect one fill, the second write merged into the entry rather than sent downstream whenever it follows by 10 cycles or more, both writes in the installed line, and both in the write-back when X is evicted.
     - passes
   * - ``top_model_cex_4``
     - DR-2
     - A direct write of four bytes of X from a partition with an empty mask and a read of X from 3 cycles before to 12 cycles after it, with a memory that lets a read overtake a write and 120-cycle write responses. Expect the read to return the written bytes whenever the write went downstream. The victim case of this trace is the stimulus of ``top_model_cex_5``.
     - passes
   * - ``top_model_cex_5``
     - DR-2
     - Dirty line X is evicted by a read miss under a one-way mask, and a read of X is sent from 4 cycles before to 24 cycles after the fill latency, from a partition with every way or none, with an overtaking memory and 150-cycle write responses. Expect the dirty data, one write-back and no fill of X, whichever side of the pass the read fell.
     - passes
   * - ``top_model_cex_6``
     - DR-4
     - 12 to 18 one-beat reads and byte writes of one missing line from two ports, two per cycle, with a 200-cycle fill. Expect one fill, one response per request and the model's line afterwards.
     - passes
   * - ``top_model_cex_7``
     - DR-10
     - The stimulus of ``top_model_cex_1`` in every bank at once, so that four victim registers wait for the buffer's one write per cycle. Expect every dirty line written back with its data.
     - passes
   * - ``top_model_cex_8``
     - newest entry
     - Dirty X is evicted to a full entry whose B takes 150 cycles, a partition with an empty mask writes 8 bytes of X, and a read of X follows from 2 cycles before to 10 cycles after that write, with an overtaking memory. When the write went downstream, expect the read to return both writes after one fill, and otherwise the victim data without a fill.
     - passes
   * - ``top_model_cex_9``
     - held entry
     - The stimulus of ``top_model_cex_2``, with two full-line write misses per bank that evict dirty lines sent together with the reads, so that entries are needed while the victims' Bs return, and with the window extended to 60 cycles. The new entries come from evictions, not cleans. Expect the checks of ``top_model_cex_2`` and every write-back.
     - passes
   * - ``top_model_cex_10``
     - preload
     - A PRELOAD of one idle line first. Then a read miss of X, and in a second round a partial write miss of X, by partition 0 with mask 0x00FF and a 300-cycle fill, and a PRELOAD of X for partition 2 with mask 0xFF00 while the fill is outstanding. Expect one fill, LOCK_FAIL_CNT 0, X in one way of the tag array, in the way the model chooses, locked, owned by partition 2 and dirty as before, OCC as the model has it, and X kept while partition 2 misses ten more lines of the set.
     - passes
   * - ``top_model_cex_11``
     - write after read
     - A read miss of X with a 150-cycle fill, and a write of 8 bytes of X from another port 1 to 16 cycles later. Expect one fill, and a read that does not contain the write when the write follows by 10 cycles or more, because an uncontended request reaches D within the 8 cycles of a hit.
     - passes
   * - ``top_model_cex_12``
     - partial entry
     - A partition with an empty mask writes 2 bytes of X, and once that write is downstream a read miss of X follows 0 to 12 cycles later, with an overtaking memory and 150-cycle write responses. Expect the read to return the written bytes.
     - passes
   * - ``top_model_cex_13``
     - one line downstream
     - Two writes of overlapping bytes of X from one port with an empty mask, 0 to 2 cycles apart with one or two IDs, with write responses of 5 to 120 cycles and random AW and W ready. Expect both writes downstream in order and memory ending with the later bytes.
     - passes
   * - ``top_model_cex_14``, ``top_model_cex_14_m4``
     - kill and rewind
     - Port 2 writes X (a miss over its partition's quota of 1, or with every MSHR of the bank taken), then hits Y, then writes the same bytes of X again, one cycle apart, sent in steps of 4 cycles (8 with the MSHRs taken) from before to after the first blocking entry is released. A reader on port 4 reads Y and then X every 10 cycles. Expect X to end with the last write, and every reader that sees the write of Y to see X written.
     - passes
   * - ``top_model_cex_15``, ``top_model_cex_15_min``
     - DR-1
     - Two misses of one line 0 to 6 cycles apart: reads from two ports, reads from one port with two IDs, and writes of other bytes from two ports. Expect one fill and one way holding the line in the tag array.
     - passes
   * - ``top_model_cex_16``
     - DR-3
     - Dirty X in the one way of a partition's mask. A byte store, a full-word store and a read of X from a partition with an empty mask on consecutive cycles, from 2 cycles before to 22 cycles after the fill latency of a read miss that evicts X. Expect memory to end with X and both stores, whichever side of the eviction each store fell, and the read checked by the scoreboard.
     - passes
   * - ``top_model_cex_17``
     - DR-5
     - Quota 1, and a second miss of the partition in the same bank sent from 12 cycles before to 12 cycles after the first miss's response is due, with the cycle watchdog at 3,000 cycles. Expect the second miss answered within one fill time (60 cycles of latency and 60 more) of the first.
     - passes
   * - ``top_model_cex_18``, ``top_model_cex_18_min``
     - tag-write bubble
     - A read miss of X, and a read of X from another port from 2 cycles before to 22 cycles after the fill latency. Expect one fill and one way holding X.
     - passes
   * - ``top_model_cex_19``
     - tag row forwarding
     - The stimulus of ``top_model_cex_18`` with a write of X, followed in the next cycle by a read of X and a read miss of another line of the set. Expect one fill of X and one way holding it.
     - passes
   * - ``top_model_cex_20``
     - rank forwarding
     - Dirty lines P and Q in a two-way mask, Q the more recent, a miss in the set, and a read of P from a partition with an empty mask from 2 cycles before to 22 cycles after the fill latency. Expect Q written back when the read hit and P when it missed.
     - passes
   * - ``top_model_cex_21``
     - kill and rewind
     - The writes of ``top_model_cex_14`` at quota 1, 0 to 8 cycles apart, while the first write is blocked. Expect the checks of ``top_model_cex_14``.
     - passes
   * - ``top_model_cex_22``
     - data RAM booking
     - A read hit of a resident line from 2 cycles before to 22 cycles after the fill latency of a miss that evicts a dirty line of the same bank, then reads of a line 0 to 6 cycles after a byte store or a full-word store to it. Expect the read data, the write-back and the model's lines.
     - passes

Counterexample tests against faulted designs
--------------------------------------------

Each counterexample test was run once against a copy of the design that carries a fault of its trace's
kind. These faults are deliberate test bugs. Each is a one-line change listed in ``dv/murphi/cex_faults.csv``
(old text, new text, file and test), applied only to a copy of ``rtl/`` in the build folder, never to the
design. ``make model-cex-faults`` applies each row and runs its test, with the bound checkers of the copy,
and a row is caught when its test fails on a copy that built. A row whose old text is missing, or stands on
several lines none of which is its given line, is not caught. ``IDS`` selects rows by number, separated by
spaces (``make model-cex-faults IDS="3 18 20"``).

The table below gives one run of that target over rows 1 to 26 on sources 4232301, two rows at a time, in
which every row found its old text at its given line. Rows 3, 18 and 20 were moved to the current RTL
before that run, each to the line that now carries the function of its trace. Row 3 takes the MSHR match
of the write path in ``sbk_bank_ctl.sv``, whose text also opens the match of the read path, so its line
number decides. Row 18 drops the tag-write term from the ready of ``sbk_bank_pipe.sv``, which now lists
the hold terms of C apart. Row 20 turns off the forwarding of the LRU write register into T, which now
compares with the set register that the tag and LRU writes share. These three rows were also run alone
before the whole table (``make model-cex-faults IDS="3 18 20"``), with the same results.

.. list-table::
   :header-rows: 1

   * - Test
     - Trace
     - Fault
     - Caught by
   * - ``top_model_cex_1``
     - ``pipe_victim_register_reservation_ignored``
     - ``sbk_bank_rsp.sv``: the victim register counts as busy only while it holds data
     - not caught
   * - ``top_model_cex_2``
     - ``pipe_free_ignores_same_cycle_match``
     - ``sbk_evict.sv``: an entry is released although a claim arrives in that cycle
     - assertion ``release_clean`` (entry freed with a claim pending)
   * - ``top_model_cex_3``
     - ``msg_bypass_ignores_mshr``
     - ``sbk_bank_ctl.sv``: a write that finds its line in an MSHR merges only when its partition's mask is not empty, and otherwise goes downstream
     - assertion ``aw_after_read`` (write of a line while its fill is outstanding)
   * - ``top_model_cex_4``
     - ``msg_reserved_entry_hidden``
     - ``sbk_evict.sv``: a lookup matches only entries that hold data
     - assertion ``lookup_newest_only``
   * - ``top_model_cex_5``
     - ``pipe_reserved_entry_hidden``
     - as for ``top_model_cex_4``
     - assertion ``lookup_newest_only``
   * - ``top_model_cex_6``
     - ``msg_full_target_list_dropped``
     - ``sbk_bank_ctl.sv``: a read merges into an entry whose target list is full
     - assertion ``merge_into_waiting``
   * - ``top_model_cex_7``
     - ``msg_victim_register_unchecked``
     - ``sbk_bank_ctl.sv``: a buffer reservation needs only a granted entry, not a free victim register
     - assertion ``victim_register_free`` (reserved twice)
   * - ``top_model_cex_8``
     - ``msg_oldest_entry_matches``
     - ``sbk_evict.sv``: an older entry of a line stays newest when a newer one is reserved
     - assertion ``one_newest``
   * - ``top_model_cex_9``
     - ``msg_entry_freed_under_forward``
     - ``sbk_evict.sv``: an entry is released while a claiming MSHR still waits to forward
     - assertion ``release_clean``
   * - ``top_model_cex_10``
     - ``msg_preload_merges``
     - ``sbk_bank_eng.sv``: a preload does not wait for the MSHR that holds its line
     - assertion ``one_entry_per_line``
   * - ``top_model_cex_11``
     - ``msg_write_merges_after_read``
     - ``sbk_bank_ctl.sv``: a write merges behind a read target
     - assertion ``write_merge_before_reads``
   * - ``top_model_cex_12``
     - ``msg_partial_entry_not_awaited``
     - ``sbk_mshr_entry.sv``: an entry behind a partial buffer entry sends its fill read at once
     - the test's memory (fill sent while a write of its line has no B), with assertion ``ar_after_write`` in the same cycle
   * - ``top_model_cex_13``
     - ``msg_same_line_writes_overlap``
     - ``sbk_evict.sv``: an entry is issued without waiting for the older entry of its line
     - assertion ``issue_in_order``
   * - ``top_model_cex_14``
     - ``msg_younger_not_killed``
     - ``sbk_bank_pipe.sv``: the request in C is not killed by a reject
     - not caught
   * - ``top_model_cex_15``
     - ``pipe_allocation_not_corrected``
     - ``sbk_bank_pipe.sv``: the MSHR lookup of C is not corrected for the allocation at D
     - assertion ``one_entry_per_line``
   * - ``top_model_cex_16``
     - ``pipe_no_set_hold``
     - ``sbk_bank_ctl.sv``: no request holds at D for the set of a partial-word write
     - not caught
   * - ``top_model_cex_17``
     - ``pipe_wake_on_release_event``
     - ``sbk_mshr.sv``: the quota wake level is the pulse of a freed entry
     - not caught
   * - ``top_model_cex_18``
     - ``pipe_no_tag_write_bubble``
     - ``sbk_bank_pipe.sv``: a request enters A in the cycle of a tag write
     - assertion ``tag_write_bubble``
   * - ``top_model_cex_19``
     - ``pipe_row_not_forwarded_to_d``
     - ``sbk_bank_pipe.sv``: the tag write decided at D is not forwarded into the row of C
     - assertion ``hit_or_miss_entry``
   * - ``top_model_cex_20``
     - ``pipe_ranks_not_forwarded``
     - ``sbk_bank_pipe.sv``: the ranks written one cycle after D are not forwarded into T
     - the test's own check of the written-back line
   * - ``top_model_cex_21``
     - ``pipe_entering_request_not_killed``
     - ``sbk_bank_pipe.sv``: the request entering A is not killed by a reject
     - assertion ``result_needs_flight`` of the port queue
   * - ``top_model_cex_22``
     - ``pipe_booked_ram_used``
     - ``sbk_bank_ctl.sv``: D ignores the data RAM bookings
     - assertions ``data_ram_now_free`` of the bank and ``read_issued`` of the data unit, in the same cycle
   * - ``top_victim_register_rush``
     - ``pipe_victim_register_reservation_ignored``
     - as for ``top_model_cex_1`` (row 25)
     - assertions ``data_held`` of the eviction buffer and ``victim_data_held`` of the bank (victim register changed before it was taken)
   * - ``top_partial_write_pairs``
     - ``pipe_no_set_hold``
     - as for ``top_model_cex_16`` (row 26)
     - assertion ``held_set_untouched`` (an operation on a set that a rewrite holds)

Eighteen of the 22 tests failed. In 16 of them a bound checker failed first, so those runs do not show
whether the test's own checks would have failed without the checkers.

Four tests passed with the fault of their trace. No other fault of that kind was tried on them.

* ``top_model_cex_1`` works in one bank. A victim register checked for data only is overwritten when a
  second dirty victim is loaded at E before the first is written to the buffer. In one bank two fill passes
  with dirty victims reach D at least two cycles apart, because the first writes its line at M, and the
  buffer takes the first victim in the cycle after it is loaded unless another bank holds the write port.
  The fault therefore needs that contention.
* ``top_model_cex_16`` sends a full-word store right behind the byte store. That store needs the data RAM
  at M in the cycle of the merge's write, so the booking check holds it and the read behind it until the
  merge is written, with or without the set hold. By this reasoning the set hold matters only for a read
  hit or a partial-word write of the set one cycle behind the byte store.
* ``top_model_cex_14`` failed on assertion ``result_needs_flight`` in the previous run of this target, on
  earlier sources, and passes now. The cause was not investigated. The same fault was then run once against
  ``top_model_cex_14_m4`` (row 27), which passed, and ``top_model_cex_21`` (row 28), which failed on
  assertion ``result_needs_flight`` of the port queue (``make model-cex-faults IDS="27 28"``, on the RTL of
  sources 4232301). The fault is therefore caught by a test of the harness, but not by the test of its
  trace.
* ``top_model_cex_17`` failed by its cycle watchdog in the previous run and passes now. The quota wake now
  reaches the port queues through a register, and D decides a quota reject on a count in which an entry
  freed in that cycle is already free. A lone waiter is therefore blocked before the pulse of the next free
  reaches it, and that pulse wakes it. This reasoning comes from reading the RTL and was not checked by a
  run. The fault may need a second waiter on the same quota, and no test of the top-level harness is shown
  to catch it.

Two further rows ran the tests whose stimulus seemed closest against the faults of ``top_model_cex_1`` and
``top_model_cex_16``: ``top_model_cex_7`` (every bank at once) with the first (row 23), which passed, and
``top_model_cex_22`` (reads 0 to 6 cycles after a byte store) with the second (row 24), which failed on
assertion ``held_set_untouched`` of the data unit. Row 24 passed in the previous run, and why it fails now
was not investigated.

Two tests were then written for these faults and run against them (rows 25 and 26).
``top_victim_register_rush`` lands full-line write misses with dirty victims in every bank at once, so
that a bank's second fill pass with a dirty victim reaches D while another bank holds the buffer's write
port. ``top_partial_write_pairs`` sends two stores to disjoint bytes of one line from two ports 0 to 6
cycles apart. Both fail on their faulted copy and pass on the design. Because a bound checker failed first
in both runs, each faulted copy was also built once by hand with the simulator's assertions left out, and
the test's own checks then failed too: in round 0 the write-backs of ``top_victim_register_rush`` lacked a
dirty victim and memory differed from the model for that line, and at gap 0 in one word
``top_partial_write_pairs`` read a line that had lost the first store, in the scoreboard and in model order.
