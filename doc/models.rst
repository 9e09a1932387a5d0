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
new or replayed port request, or a clean. Fill passes come first. Downstream R, the buffer write grant,
the forwarding read grant and a write-back with its B are inputs sampled at the next edge, each one at most
once per cycle. Masks, locks, bypass and partial buffer entries are left to the message model, and a
write-back is one event that writes memory and returns B. M and E hold only the work that outlives D, the
merge of a partial-word write and the victim data on its way to the victim register. Read data is checked at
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
       tag, rank and data RAM access
   * - D + 1
     - line write of a fill pass that read a dirty victim at D
   * - D + 3
     - write of a partial-word merge, and victim data in the victim register

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - Committed size
     - Wide size
   * - Ports
     - 2, each with a queue of two requests
     - 2, each with a queue of one
   * - Engine
     - one clean per run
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

Results
-------

Measured by ``make model`` with two checker threads.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time (s)
   * - message
     - committed
     - 3,126,446
     - 11,616,707
     - 92
   * - message
     - wide
     - 2,141,599
     - 7,408,347
     - 62
   * - pipeline
     - committed
     - 1,693,561
     - 4,264,246
     - 58
   * - pipeline
     - wide
     - 3,598,417
     - 8,431,850
     - 129

No error, deadlock or unreached scenario was found in the committed models. Generating and compiling the
four checkers adds about a minute and a half.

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
#. A hit reads or writes the data RAM at D. A partial-word write reads at D and writes three cycles later.
   A fill pass with a dirty victim reads the victim at D and writes the line in the next cycle, and a fill
   without one writes at D. An operation at D that needs the data RAM holds the pipeline in a cycle taken
   by one of these later writes. Every request at D of a set holds in the two cycles after the D of a
   partial-word write, and one that needs the data RAM also holds in the third, when the write is made.
   The bank RTL has since moved full-word write hits to M, one cycle later, and holds a following hit, fill
   or correction at D for that cycle. The models have not been rerun with that change.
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
wide pipeline copy has no clean, one buffer entry and one queue slot per port. The pipeline model runs
without scalarset schedules, because with them the checker did not report a state that only repeats itself
(seen with the DR-5 test bug). Its traces may therefore rename MSHR indices, entries and lines between
steps.

Deliberate test bugs
--------------------

The bugs below are deliberate test bugs. Each is applied by ``make model-bugs`` to a copy of its model and
never to the committed model. The table gives one run of ``make model-bugs``. With two checker threads a
rerun may report a different trace of the same fault.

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
     - ``bank_model_cex_3``
   * - ``msg_entry_freed_under_forward``
     - message, committed
     - An entry is freed when its B returns even though an MSHR still waits to forward from it.
     - ``deadlock``
     - 16
     - ``bank_model_cex_9``
   * - ``msg_full_target_list_dropped``
     - message, committed
     - DR-4: a request that finds the target list full is accepted and dropped.
     - ``lost: every accepted request is answered exactly once``
     - 7
     - ``bank_model_cex_6``
   * - ``msg_oldest_entry_matches``
     - message, committed
     - A lookup takes the oldest buffer entry for the line instead of the newest.
     - ``data: a cached line holds the last write``
     - 13
     - ``bank_model_cex_8``
   * - ``msg_partial_entry_not_awaited``
     - message, committed
     - A miss behind a partial buffer entry sends its fill read at once instead of after that entry's B.
     - ``data: a cached line holds the last write``
     - 10
     - ``bank_model_cex_12``
   * - ``msg_preload_merges``
     - message, wide
     - A preload that finds its line held by an MSHR merges into it instead of waiting.
     - ``lock: a preload leaves its line locked in a way of its partition``
     - 7
     - ``bank_model_cex_10``
   * - ``msg_reserved_entry_hidden``
     - message, committed
     - DR-2: a reserved eviction buffer entry takes no part in lookups until its data arrives.
     - ``data: a cached line holds the last write``
     - 10
     - ``bank_model_cex_4``
   * - ``msg_same_line_writes_overlap``
     - message, committed
     - Buffer entries for one line go downstream in any order and together.
     - ``data: a line held nowhere in the bank has its last write in memory``
     - 14
     - ``bank_model_cex_13``
   * - ``msg_victim_register_unchecked``
     - message, committed
     - DR-10: a reservation needs only a free entry, so a second victim overwrites the victim register.
     - ``deadlock``
     - 14
     - ``bank_model_cex_7``
   * - ``msg_write_merges_after_read``
     - message, committed
     - A write merges into an entry that already holds a read target.
     - ``data: a read target returns the last write before it``
     - 8
     - ``bank_model_cex_11``
   * - ``msg_younger_not_killed``
     - message, committed
     - A reject removes only the rejected request and leaves the younger ones of its queue in the pipeline.
     - ``order: a request reached D ahead of an older one of its queue``
     - 7
     - ``bank_model_cex_14``
   * - ``pipe_allocation_not_corrected``
     - pipeline, committed
     - DR-1: the C-stage MSHR lookup is not corrected for the allocation made at D one cycle earlier.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 6
     - ``bank_model_cex_15``
   * - ``pipe_booked_ram_used``
     - pipeline, committed
     - D uses the data RAM in a cycle booked by a pending write.
     - ``ram: a data RAM access while the RAM is booked``
     - 13
     - ``bank_model_cex_22``
   * - ``pipe_entering_request_not_killed``
     - pipeline, committed
     - A request of the rejected queue that enters A in the reject cycle is not killed.
     - ``order: a request reached D ahead of an older one of its queue``
     - 9
     - ``bank_model_cex_21``
   * - ``pipe_free_ignores_same_cycle_match``
     - pipeline, committed
     - An entry whose B returns is freed unless an MSHR waited on it before this cycle's D.
     - ``deadlock``
     - 20
     - ``bank_model_cex_2``
   * - ``pipe_no_set_hold``
     - pipeline, committed
     - DR-3: a younger request uses the set between the read and the write of a read-modify-write.
     - ``data: a cached line holds the last write``
     - 13
     - ``bank_model_cex_16``
   * - ``pipe_no_tag_write_bubble``
     - pipeline, committed
     - The arbiter issues into A in the cycle of a tag write, so the one-port tag RAM read returns the old row.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 13
     - ``bank_model_cex_18``
   * - ``pipe_ranks_not_forwarded``
     - pipeline, wide
     - The state RAM read at A misses the ranks written at D in the same cycle.
     - ``lru: a fill evicts the least recently used way of the set as it stands at D``
     - 19
     - ``bank_model_cex_20``
   * - ``pipe_reserved_entry_hidden``
     - pipeline, committed
     - DR-2: a reserved eviction buffer entry takes no part in lookups until its data arrives.
     - ``data: a cached line holds the last write``
     - 19
     - ``bank_model_cex_5``
   * - ``pipe_row_not_forwarded_to_d``
     - pipeline, committed
     - The row moving from C to D misses the tag write made at D in that cycle.
     - ``copy: a line is cached or held by one MSHR, never both``
     - 12
     - ``bank_model_cex_19``
   * - ``pipe_victim_register_reservation_ignored``
     - pipeline, committed
     - DR-10: a pass checks the victim register for data only, so a victim still on its way from E is overwritten.
     - ``deadlock``
     - 21
     - ``bank_model_cex_1``
   * - ``pipe_wake_on_release_event``
     - pipeline, committed
     - DR-5: a queue blocked on MSHR count or quota wakes on a release pulse instead of a level.
     - ``deadlock``
     - 17
     - ``bank_model_cex_17``

Counterexamples and directed tests
----------------------------------

The first three counterexamples break the architecture as it was written, or a plain reading of it, and
are fixed by rules 9, 10 and 6. The others are the traces of the deliberate test bugs. Each trace is the stimulus of a
directed test of the bank or the top level, checked by the scoreboard and the cycle watchdog.
The tests named below are not written yet. Several of the situations are reached by existing tests that
the design review table lists (DR-2, DR-4, DR-10 and the newest-entry and held-entry cases of the second
review), but none of them follows these traces cycle by cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Rule
     - Stimulus and check
   * - ``bank_model_cex_1``
     - architecture as written, rule 9
     - A fill pass evicts a dirty line, and another operation that needs the victim register (a clean of a dirty line or a second dirty eviction) reaches D within three cycles, before the first victim has left E. Expect the second operation rejected and replayed, both lines written back, and a later read of the first victim line answered with its data.
   * - ``bank_model_cex_2``
     - architecture as written, rule 10
     - A dirty line is evicted, and a read of it reaches D in the cycle its write-back B returns while the forwarding read is held off by other forwards. Expect the read answered with the evicted data and the entry kept until the forward.
   * - ``bank_model_cex_3``
     - architecture as written, rule 6
     - A core write misses line X and allocates an MSHR. Before the fill returns, a port whose partition has an empty mask writes other bytes of X. Expect both writes in the line that is installed and later written back.
   * - ``bank_model_cex_4``
     - DR-2
     - A read of a line whose buffer entry is reserved but holds no data yet (a victim one cycle after its pass, or a direct write of an empty-mask port), with memory answering the read before the write. Expect the newest data.
   * - ``bank_model_cex_5``
     - DR-2
     - A read of a victim line reaches D one cycle after the pass that evicts it, and memory answers the fill read before the write-back. Expect the evicted data.
   * - ``bank_model_cex_6``
     - DR-4
     - More reads and writes of one missing line than an entry has targets, from two ports. Expect the extra requests rejected and replayed and each one answered once.
   * - ``bank_model_cex_7``
     - DR-10
     - Two dirty evictions (a fill pass, a clean or a direct write) while the buffer write of the victim register is held off. Expect the second rejected until the register empties.
   * - ``bank_model_cex_8``
     - newest entry
     - Dirty line X is evicted to a full entry, a port with an empty mask writes part of X, and another port reads X. Expect the read to wait for the partial entry's B and return both writes.
   * - ``bank_model_cex_9``
     - held entry
     - A read of an evicted line waits to forward while that entry's B returns, and a clean or eviction then needs an entry. Expect the forward to complete with the evicted data before the entry is reused.
   * - ``bank_model_cex_10``
     - preload
     - A core of one partition misses line X, and a preload of X for a partition with other ways arrives before the fill. Expect the preload retried after the fill and X locked in a way of the preloading partition.
   * - ``bank_model_cex_11``
     - write after read
     - A read and then a write of one missing line. Expect the write rejected until the fill pass and the read answered with the data from before the write.
   * - ``bank_model_cex_12``
     - partial entry
     - A port with an empty mask writes part of X, and a read miss of X follows while that write is downstream, with memory serving the read first. Expect the read to wait for the B and see the write.
   * - ``bank_model_cex_13``
     - one line downstream
     - Two partial writes of one line from a port with an empty mask, with memory able to perform them in reverse order. Expect the later value in memory.
   * - ``bank_model_cex_14``
     - kill and rewind
     - A queue with two requests in flight whose first is rejected for MSHRs or quota. Expect both accepted later in queue order.
   * - ``bank_model_cex_15``
     - DR-1
     - Two read misses of one line on consecutive cycles, from two ports and from one port with two IDs. Expect one MSHR and one fill.
   * - ``bank_model_cex_16``
     - DR-3
     - A byte store hit followed on the next cycles by a full-word store, a read and a fill into the same way. Expect each to wait for the merge write and to see the byte.
   * - ``bank_model_cex_17``
     - DR-5
     - Partition quota 1, with the partition's next miss at D in the cycle its only MSHR sends its last response. Expect the queue to resume in the next cycle, under the cycle watchdog.
   * - ``bank_model_cex_18``
     - tag-write bubble
     - A fill pass installs a line, and a read of that line is due to enter A in the install cycle. Expect a hit on the installed line and no second MSHR.
   * - ``bank_model_cex_19``
     - tag row forwarding
     - A read of a line whose fill pass is one cycle ahead of it at D. Expect a hit and one copy.
   * - ``bank_model_cex_20``
     - rank forwarding
     - Two ways hold lines, and a read hit makes one of them most recent in the cycle a fill pass enters A. Expect the other way evicted.
   * - ``bank_model_cex_21``
     - kill and rewind
     - A queue's request is rejected at D in the cycle its next request enters A. Expect the next request killed and both accepted in order.
   * - ``bank_model_cex_22``
     - data RAM booking
     - A hit follows a fill with a dirty victim by one cycle, and another follows a byte store by three cycles. Expect each hit held for the booked cycle.
