Sabik-LLC microarchitecture
===========================

Sabik-LLC runs on one 96 MHz clock in IHP SG13G2 (10.4 ns cycle).
Five port front ends split AXI bursts into line requests and queue them per bank.
In each bank an arbiter picks one request per cycle for a six-stage pipeline whose fourth stage is the single point where a request takes effect.
Misses wait in per-bank miss status holding registers (MSHRs), lines bound for memory wait in one shared eviction buffer, and both reach memory through one AXI master.
Way masks, utility monitors, an allocation engine, a lock engine, a maintenance engine and a scrubber sit beside the banks and reach them through the same arbiters as the ports.
The behaviour seen at the ports is specified in the interface specification, and this manual describes how the RTL achieves it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Instances
     - Contents
   * - Top level
     - ``sbk_llc``
     - 1
     - flat ports and unit wiring
   * - Port front end
     - ``sbk_frontend``, ``sbk_port`` and its ``sbk_port_*`` parts, ``sbk_wbuf_mux``, and ``sbk_frontend_shared`` with ``sbk_xmon``, ``sbk_bank_arb`` and ``sbk_rsp_router``
     - 1 front end holding 5 ports, the write buffer multiplexer and the shared logic (1 monitor, 1 arbiter per bank, the response router)
     - AXI slave, burst splitter, read return buffer (RRB), write collector and write buffer, B tracker, per-bank queues, prefetcher training records, exclusive monitor, weighted round-robin arbiter with the prefetch source, response routing, pick of the ports' partition errors, AND of the banks' and directory slices' sweep flags
   * - Prefetcher
     - ``sbk_pf``, ``sbk_pf_stream``, ``sbk_pf_queue``, ``sbk_pf_throttle``
     - 1, with a stream table and candidate buffer per port and a queue per bank
     - stream tables, candidate buffers, bank prefetch queues with their filters, throttle, levels and prefetch counters
   * - Bank pipeline
     - ``sbk_bank`` and its ``sbk_bank_*`` parts
     - ``NUM_BANKS``
     - tag, state and data arrays, stages A to E, hazard checks, row forwarding, victim register
   * - Miss handling
     - ``sbk_mshr``, ``sbk_mshr_entry``
     - 1 per bank
     - MSHR entries, line buffers, target lists, quota counts, fill and response sequencing
   * - Eviction buffer
     - ``sbk_evict``
     - 1
     - 16 line entries, per-bank grants, newest-entry lookup, forwarding reads
   * - Downstream master
     - ``sbk_dnm``
     - 1
     - AR arbitration over the banks, AW and W from the eviction buffer, R and B routing, poison table
   * - Replacement
     - ``sbk_repl``
     - 1 per bank
     - rank update, victim choice, bypass decision
   * - Mask table
     - ``sbk_mask``
     - 1
     - shadow and active masks, software and engine commit
   * - Utility monitors
     - ``sbk_umon_atd``, ``sbk_umon_ctr``
     - 1 directory slice per bank, 1 counter block
     - sampled tag directories, stack-distance counters, epoch halving
   * - Allocation engine
     - ``sbk_alloc``, ``sbk_alloc_search``, ``sbk_alloc_rank``, ``sbk_alloc_rank_node``
     - 1, with a search per monitor slot
     - snapshot, marginal-utility search, way assignment, commit
   * - Lock engine
     - ``sbk_lock``, ``sbk_eng_walk``, ``sbk_eng_track``
     - 1, with a walker per bank
     - preload walker, release and suspend, results outstanding per bank
   * - Maintenance engine
     - ``sbk_maint``, ``sbk_eng_walk``, ``sbk_eng_track``
     - 1, with a walker per bank
     - range, set/way and partition walkers, results outstanding per bank
   * - Engine queues
     - ``sbk_eng_queue``
     - 1 per bank
     - round robin over the three engines, issue and commit pointers, registered wake level
   * - ECC and scrubbing
     - ``sbk_secded64_enc``, ``sbk_secded64_dec``, ``sbk_secded_tag_enc``, ``sbk_secded_tag_dec``, ``sbk_scrub`` (with its own ``sbk_eng_track``)
     - codecs per array port, 1 scrubber
     - Hsiao codecs, patrol walker
   * - Registers and counters
     - ``sbk_regs``, ``sbk_regs_pf``, ``sbk_perf``
     - 1 each
     - APB slave, configuration, command launch, status, error log, interrupts, per-partition counters, prefetch settings and the reads of the prefetcher's levels and counters
   * - RAM wrappers and FIFO
     - ``sbk_sram_1p``, ``sbk_sram_2p``, ``sbk_fifo``
     - per array, per bank response queue
     - macro tiling and byte or bit masks, small queues in flops

``sbk_llc`` and ``sbk_frontend`` hold only the wiring between their modules, so every gate and register of the block lies in a module below them.
For layout the modules are grouped into 11 units, each laid out alone (test plan, section Layout):

.. list-table::
   :header-rows: 1

   * - Layout unit
     - Modules
   * - ``regs``
     - ``sbk_regs`` with ``sbk_perf`` and ``sbk_regs_pf``, and ``sbk_mask``
   * - ``alloc``
     - ``sbk_alloc``
   * - ``umon_ctr``
     - ``sbk_umon_ctr``
   * - ``umon_atd``
     - one ``sbk_umon_atd``
   * - ``engines``
     - ``sbk_lock``, ``sbk_maint``, ``sbk_scrub`` and the four ``sbk_eng_queue``
   * - ``frontend``
     - ``sbk_frontend_shared``
   * - ``port``
     - one ``sbk_port``
   * - ``wbuf``
     - ``sbk_wbuf_mux``
   * - ``evict``
     - ``sbk_evict`` and ``sbk_dnm``
   * - ``bank``
     - one ``sbk_bank``, at 8 sets
   * - ``pf``
     - ``sbk_pf``

Shared types sit in ``sbk_pkg`` (records, opcodes, reject reasons, event records) and ``sbk_ecc_pkg`` (code matrices).
Register offsets and field positions sit in ``sbk_regs_pkg``, which is generated from the register table.
Checkers are bound modules in ``rtl/checkers``.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Between
     - Carries
   * - ``sbk_queue_if``
     - port queue, engine input, fill and correction requesters and prefetch queue to the bank arbiter
     - request record, issue strobe
   * - ``sbk_bank_req_if``
     - arbiter to bank stage A
     - winning request and its source
   * - ``sbk_bank_stat_if``
     - bank to every source of that bank
     - stage D outcome, wake levels, engine results, sweep done
   * - ``sbk_wbuf_if``
     - bank stage C to the port write buffers
     - same-cycle read of a write buffer slot
   * - ``sbk_rsp_if``
     - bank, and eviction buffer for bypass writes, to the response router
     - whole-line response with per-beat error flags
   * - ``sbk_xmon_if``
     - bank stages C and D to the exclusive monitor
     - check and update at D, lookup of the request at C one cycle ahead, registered answer
   * - ``sbk_eb_if``
     - bank to the eviction buffer
     - grant, reservation, lookup, forwarding claim, forwarded data, victim data
   * - ``sbk_fill_if``
     - bank MSHRs to the downstream master
     - fill AR and R beats
   * - ``sbk_evt_if``
     - units to the counters and the error log
     - performance and error events
   * - ``sbk_wb_if``
     - eviction buffer to the downstream master
     - write-back request, line contents, B response
   * - ``sbk_mask_if``
     - register block and allocation engine to the mask table
     - shadow write, software commit, engine commit, mask readback
   * - ``sbk_cfg_if``
     - registers and mask table to every unit
     - active masks, quotas, weights, prefetch reserve and prefetch miss entry limits
   * - ``sbk_pfctl_if``
     - register block to the prefetcher
     - PF_CTRL and PF_CFG fields, CNT_CLEAR, levels back, counter reads
   * - ``sbk_eng_if``
     - lock, maintenance and scrub engines to the engine queue of each bank
     - one request with its valid and ready
   * - ``sbk_engctl_if``
     - register block to the lock, maintenance and scrub engines
     - command pulses with their fields, range registers, scrub settings, busy and done levels, failure count
   * - ``sbk_umon_if``
     - register block, monitor counter block and allocation engine
     - slot bindings and clears, epoch and allocation settings, counter reads, the counters at epoch end, allocation status
   * - ``sbk_axi_if``, ``sbk_apb_if``
     - port and register block internals
     - AXI4 and APB4 channels

Request flow
------------

Port front end
~~~~~~~~~~~~~~

The splitter turns each accepted burst into line requests, one per line touched for INCR, one per run within a line for WRAP and one per beat for FIXED.
A request carries the line address, partition, port, AXI ID, return tag, exclusive flag and, for writes, a write buffer slot.
A read takes a slot in the port's RRB (``RRB_LINES`` = 24 lines) before it is queued, so a bank never waits for return space.
A write collects its beats for one line in one of the port's 8 write buffer slots, built from flops.
When the line's last beat has arrived, the request enters the queue and the slot stays until the request is accepted at D.
The bank reads the slot through ``sbk_wbuf_if`` at stage C (a combinational mux in the front end).

Each port has one queue per bank (20 in all at four banks).
A queue keeps an issue pointer and a commit pointer, issues at the arbiter's request, and pops only when its request is accepted at D.
Its space flag is a register, updated from the push and the accept of each cycle.
Reads and writes of one port meet at its queues, one push per queue and cycle.
When both want the same queue the read goes first, and the write that lost goes first on that queue in the next cycle.
The read side therefore never waits for the write collector.

Responses reach the port as whole lines, one per cycle per port from a round-robin over the bank response channels and the eviction buffer's write-done channel.
Each bank offers its response from an output register, which a line leaving E enters directly when the bank's response FIFOs are empty.
The RRB hands read lines to R in order within each ID, and a line whose slot is next for its ID goes straight to the R output register.
The B tracker counts performed line requests per burst and releases B in order within each ID.

Each port registers a training record for the prefetcher (``sbk_pf_train_t``, line and partition) in the cycle after it pushes a line request into a bank queue.
The splitter and the write collector mark each request that may train, which is one that is not exclusive and not from a FIXED burst.
When a read and a write are pushed in the same cycle the record is the read's, and the write leaves none.
Requests with a partition error are never pushed and leave no record.
The record register takes the grants and requests that already feed the queues, so the hit path and the queue timing are unchanged.

Bank arbiter
~~~~~~~~~~~~

Each bank has nine sources.

.. list-table::
   :header-rows: 1

   * - Source
     - Index
     - Rank
   * - correction pass
     - 7
     - first
   * - MSHR fill pass
     - 6
     - second
   * - engine input (lock, maintenance, scrub)
     - 5
     - weighted round-robin
   * - port queues
     - 0 to 4
     - weighted round-robin
   * - prefetch queue
     - 8
     - last, only when no other source is valid

Corrections rank first so that fill passes can never starve a rewrite, and they are rare and bounded.
The WRR gives each of the six round-robin sources up to its weight in grants per round, so maintenance progresses under full port load.
A source that is blocked on a reject reason is not eligible.
No request enters A in a cycle in which D writes the tag array.

The search over the six round-robin sources starts at the turn while the turn has grants left, and after it otherwise.
That order comes from registers, and the valid flags of the sources meet it in one step, so the winner's set index reaches the tag array address through a short path.
The fill pass source offers an entry from a register, and the wake levels are registers (see `Rejects and blocking`_), so the only eligibility terms formed within the cycle are the bypasses of an empty port queue and an empty engine queue, which the hit latency and the engine rate need.

The prefetch queue offers its oldest request from registers of ``sbk_pf_queue``.
It is one more input of the shared select, taken when none of the six round-robin sources is valid and neither a correction nor a fill pass is, so the set index meets one more AND-OR term behind the round-robin winner.
The prefetch valid reaches only the bank's valid, the source field and the prefetch issue strobe, never the grants or issue strobes of the other sources.
A granted prefetch leaves the turn, its grant count and the registered search order as they were, so the weights and the rounds count only the round-robin sources.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - arbitration, with the winner's set index sent to the tag and state arrays
   * - T
     - arrays read, and the tag error flag of the row as read
   * - C
     - tag syndromes for every way, compare on raw tag bits, hit vector, MSHR and eviction buffer compares, quota and free counts, victim candidates, prefetch room, write buffer read, exclusive monitor lookup
   * - D
     - accept or reject, data array access issued, MSHR allocate or merge, eviction buffer reservation, tag, state and directory writes, monitor update and counter events
   * - M
     - data array read, output registered behind a 4:1 macro mux
   * - E
     - data SECDED correction, line to the response path or the victim register

Nothing before D has a side effect, so a request killed before D leaves no trace.
The tag and state arrays are read whenever the arbiter offers a request, even in a cycle in which C holds and nothing enters A, because the hold is decided late.
The row read in such a cycle is never used, since T keeps its own copy while C holds.

D uses the state as it stands at D.
The MSHR and eviction buffer compares done at C are corrected at D for whatever the request one cycle ahead allocated, merged, reserved or retired, and quota and free counts are taken at D.
This closes the window in which two requests to one missing line would allocate two MSHRs, or a request would miss an eviction buffer entry reserved one cycle earlier.

The exclusive monitor's answer for the request at D comes from a register of the monitor, so the decision at D does not wait for the monitor.
Each bank presents the port, AXI ID and line of its request at C, and a hold flag when D keeps its request for another cycle.
The flag leaves out the hold of a fill pass or preload for a mask change, because the masks arrive late in the cycle and neither request uses the monitor's answer.
The monitor then looks up the request at C in that cycle, and looks it up again in the cycle in which it moves to D.
The monitor looks up the request at C, or the one at D while D holds, in its registered entries, applies to that match the updates of the cycle, and registers the result for the next cycle.
The updates come from the requests at D of every bank, taken in bank index order as they update the entries:

* An exclusive read of the same port and ID accepted in this or another bank moves the pair's reservation to its own line, and the answer is a hit only when that is the line looked up. An exclusive write that enters D one cycle behind its exclusive read is the common case.
* A performed write to the line, which only the same bank can hold, ends the reservation of another pair, and a successful exclusive write also ends its own pair's reservation.
* A successful exclusive write of the same pair in a higher-numbered bank ends the reservation that a lower-numbered bank gave the pair in the same cycle.
* An exclusive read of another pair that replaces the entry as the oldest reservation ends it.

Requests that D rejects or holds, reads that are not exclusive and failed exclusive writes change nothing.
The answer therefore equals a lookup of the request at D in the reservations as they stand in the cycle it is decided, and a bound assertion compares the two for every check.
A request that C holds for a tag correction is looked up again in every cycle, because D is empty in the cycle after and takes it one cycle later.
An accepted request at D updates the monitor in the cycle of its decision.

Tag errors are found at T, where the check bits of every way are computed again from the row as read and compared with the stored ones, and the result is registered with the row.
At C a single-bit error holds the pipeline for one cycle while the corrected row replaces the raw one, and the request continues with it.
The hold of C, and with it the bank's ready, therefore comes from that register rather than from the syndromes of C.
The tag write that every request makes on leaving D also rewrites the corrected ways and writes every uncorrectable way invalid with good check bits, so tag errors need no correction pass.

Hit latency
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle after the AR handshake
     - Activity
   * - 1
     - split, RRB slot taken, queue bypassed, stage A
   * - 2
     - T
   * - 3
     - C
   * - 4
     - D
   * - 5
     - M
   * - 6
     - E
   * - 7
     - line moves to the port, into the R output register
   * - 8
     - first R beat

There is no slack in this table.
A tag syndrome, a data array conflict or a set hold adds cycles.

Rejects and blocking
~~~~~~~~~~~~~~~~~~~~

A request that cannot proceed at D is rejected.
The bank then kills the younger requests of the same source in A, T and C, and the one entering A in that cycle, and the source rewinds its issue pointer to its commit pointer.
The source then stays blocked on the reason.
The reason is a level that the source compares every cycle with the wake levels the bank exports, so a resource freed between the check and the block is never missed.
The bank exports every level from a register, so a source sees a freed resource one cycle after it is freed.
A source may be woken early, one cycle after the pass that frees its resource enters A, because that pass reaches D first.
Other sources keep going, so one partition at quota never blocks another partition's queue.

.. list-table::
   :header-rows: 1

   * - Reason
     - Cause
     - Wake level
   * - ``RSN_MSHR_FULL``
     - primary miss with no free MSHR
     - ``mshr_free``
   * - ``RSN_QUOTA``
     - primary miss whose partition holds its quota of MSHRs in this bank
     - ``quota_free[part]``
   * - ``RSN_TARGETS_FULL``
     - merge into an MSHR whose 8 targets are in use
     - ``mshr_busy[m]`` low
   * - ``RSN_LINE_BUSY``
     - a write to a line whose MSHR holds a read target, any request to a line whose MSHR has started its fill pass, or a preload or maintenance request to a line with an MSHR
     - ``mshr_busy[m]`` low
   * - ``RSN_EB_FULL``
     - a write-back, clean or bypass write with no eviction buffer grant, or a fill pass whose victim register is still full
     - ``eb_free`` (the buffer's promise of a grant, and the victim register empty)
   * - ``RSN_CORRECT_BUSY``
     - a scrub request while the patrol's correction slot is held (see `ECC`_)
     - ``correct_free``, the slot's own register

Fill passes that are rejected keep their request and follow the same rule.

Wait order
~~~~~~~~~~

The wake levels alone let any source take a freed resource, so each bank keeps a wait order (``sbk_bank_rsv``) that gives it to the source that has waited longest.
A source rejected on ``RSN_MSHR_FULL``, ``RSN_QUOTA`` or ``RSN_EB_FULL`` gets a wait record with the class of the reason and the partition of its request, and it is cleared when the source is accepted at D.
Records are ordered by an age matrix over the seven sources that can be refused a resource (five ports, the engine input and the fill passes).
A source joins as the youngest, and keeps its age when its class changes, so it cannot be sent to the back of the MSHR and quota orders in turn.
A reject on a line wait (``RSN_LINE_BUSY``, ``RSN_TARGETS_FULL``) suspends a record, which keeps its age and hides nothing until the source's next outcome.

The first of an order is its oldest active record.
Quota orders are kept per partition, and the MSHR order holds the MSHR waiters together with each first of a quota order whose registered quota wake level is high, because that source needs an MSHR as well.
Three inputs of the decision are gated for the source at D, so that a resource with an active order is seen only by its first.

.. list-table::
   :header-rows: 1

   * - Input of the decision
     - Seen by the source at D as
   * - ``mshr_free_any``
     - free only if no other source is first of the MSHR order
   * - ``mshr_part_full[p]``
     - full also if another source is first of partition p's quota order
   * - ``eb_grant_ready``
     - not ready if another source is first of the buffer order

The gates are one AND term each on the decision's inputs, selected from registers and the stage D source, so the decision logic itself is unchanged.
The bank also exports, from a register, which sources wait behind an older one, and the port queues, the engine queue and the fill pass requester hold such a source blocked until it is first, so that no source retries at D for a resource it cannot take.
Units are handed out one at a time to successive firsts, each after its own trip through the arbiter, which costs miss throughput only while the resource is contended by several sources.
A correction pass needs no MSHR, victim or eviction buffer entry, so it is never rejected, and the correction slot is freed when the pass leaves D (a bound assertion checks that no correction pass is rejected).
A refusal on ``RSN_CORRECT_BUSY`` is no wait for a unit of the order, so it suspends a wait record as a line wait does.
The engine input never holds a record then, because its requests reach D in order and a scrub request is never refused for a resource.

Array hazards
~~~~~~~~~~~~~

The tag array has one port.
A tag write at D takes it for that cycle, so the arbiter issues nothing into A in that cycle.
A younger request in T or C whose set matches an older tag or state write takes the new row by forwarding or is rejected and replayed, and never uses a stale row.
The state array (LRU ranks) has a read and a write port and follows the same forwarding rule.

The data array has one port and reads or writes a whole line (8 words with check bits, 576 bits) per access.

.. list-table::
   :header-rows: 1

   * - Operation
     - Data array cycles
   * - read hit
     - 1 read
   * - write hit covering whole 64-bit words
     - 1 masked write
   * - write hit with a partial word
     - 1 read, merge and re-encode, 1 write
   * - fill pass, clean victim
     - 1 write
   * - fill pass, dirty victim
     - 1 read, 1 write
   * - relocation
     - 1 read, 1 write
   * - correction pass (data)
     - 1 read, 1 write

Every data array input comes from registers.
The address and way are chosen at the C to D transfer (the hit way, the victim of a fill pass, or the way of a correction), so the read at D is issued before the accept decision and is simply unused when D rejects.
Writes are issued at M (full-word write hits and fill installs) or at E (merges and corrections), never at D.
A fill pass whose set received a tag or LRU write as it entered D, or whose partition's mask changed, holds one cycle at D and chooses its victim again from the row as it stands at D.
A preload whose partition's mask changes while it is at D does the same and then decides again, so its relocation way comes from the mask in force when it is performed.
The change is found by comparing every partition's active mask with the mask that chose the victim, and a one-hot register of the partition of the fill pass or preload at D selects the result, so the masks reach the hold of D through one compare and one select.

Mask changes cannot keep a fill pass or preload at D for good, because a mask cannot change as often as the choice is repeated.
Software changes a partition's active mask with a write to MASK_SHADOW followed by a write to COMMIT, and every APB access takes two cycles, so one partition's mask changes at most once in 4 cycles.
The allocation engine writes the masks once per epoch, at least 65,536 cycles apart.
A change costs a waiting fill pass the cycle that sees it and the cycle that chooses again, and the pass decides in the third cycle.
A preload needs a fourth cycle to act on its registered decision.
Both fit between two software changes, and an engine change inside the same window pushes the decision into the next window at most.
The other holds of D come from operations already past D, which finish within a few cycles because nothing else enters M or E while D holds.
A fill pass or preload therefore leaves D within two windows of 4 cycles after those holds end, however fast the masks are committed.

D holds when the data array is booked.
A hit, fill or correction at D right behind a full-word write hit holds one cycle, because that write uses the array at M.
An operation whose write depends on its own read (a partial-word write, a data correction, a relocation) holds its set from D until that write is issued, and a younger request to the same set waits at D until then.
No read, merge or victim choice sees the line between the read and the write.

Miss handling
-------------

Each bank has ``MSHRS_PER_BANK`` entries.
An entry holds the line address, the partition of the primary miss, a 64-byte line buffer with a byte-valid mask, a poison mask and up to 8 targets (port, return tag, read or write) in arrival order.

A primary miss allocates an entry when one is free and its partition holds fewer than its quota in this bank.
At allocation the entry looks up the eviction buffer, and then it forwards from a full newest entry, waits for the B of a partial newest entry and then sends its fill, or sends its fill at once.
A miss that writes all 64 bytes needs no fill.
A preload allocates an entry like a read miss but with no target.

A secondary read merges as a target.
A secondary write merges its bytes into the line buffer by strobe, but only while the entry holds no read target, so every read target sees exactly the writes ordered before it.
Otherwise the write is rejected until the entry retires.
Fill data fills the bytes that no write has covered.

When the line is complete the entry asks for a fill pass.
The pass is offered to the arbiter from a register that holds the next ready entry after the last one offered, so it is offered one cycle after the entry becomes ready, and the register loads the next one as the arbiter takes it.
A pass rejected at D is loaded into the register again at once, so it is the first pass offered when the fill passes wake.
The pass reads the set, takes the victim from the replacement logic at C, reserves an eviction buffer entry at D for a dirty victim, and writes the tag row and the line.
It installs the line dirty if any write merged.
A write target counts as merged even when every strobe of the write is clear, so the pass takes this from a flag that each write target sets in the entry, not from the byte mask.
After the pass the entry stays valid in a respond state and emits one read response or write completion per cycle from its line buffer.
Lookups ignore entries that have installed their line, and the entry is freed after its last target.
A fill that returns SLVERR or DECERR installs nothing, and every target gets SLVERR.

When the victim logic finds no way (empty mask, or every way of the mask locked in that set), the pass installs nothing.
Read targets get their data, and if any write merged, the pass reserves an eviction buffer entry for the merged bytes, and the write targets complete on its B.
When the merged writes set no strobe, that entry is still reserved and goes downstream as a write with every strobe clear.

Eviction buffer and downstream master
-------------------------------------

The eviction buffer (``EB_ENTRIES`` = 16) is shared by the banks.
An entry holds the line address, 64 bytes, a byte strobe mask, a poison mask, its kind (victim, clean or bypass) and, for bypass writes, the port targets to complete.

* Every cycle each bank is granted a free entry in advance, and the bank allocates it at D, so the address is known one cycle after the evicting pass's D, before the data exists.
  The free entries are dealt to the banks in an order that rotates every cycle.
* D does not wait for the grant search.
  It decides on a registered promise that the bank's grant will be valid, and allocates the entry granted in that cycle.
  A bank is promised a grant when the free entries, less the promises of the current cycle, exceed the slot that the bank will be dealt in the next cycle.
  Every bank is promised a grant while at least 2 x ``NUM_BANKS`` entries are free, and nearer a full buffer a bank can go without a promise for a cycle in which it holds a grant.
* Each bank has a one-line victim register between E and the buffer.
  The buffer takes one line write per cycle, granted round-robin over the banks.
  A pass that needs the victim register while it is full is rejected.
* The lookup at D is combinational on registered buffer state, and only the newest entry for a line can match.
  A full match is claimed by the allocating MSHR, which receives the data once it is in the buffer.
  Forwarding reads leave the buffer one per cycle, and the line is registered after the read, so the miss entry receives it two cycles after the read is chosen.
* An entry is freed when its B has returned and no MSHR is still waiting to read it, including an MSHR that claims it in the cycle the B arrives.
* The targets of bypass entries are completed one per cycle on the write-done channel, which is driven from registers.
  The next target is picked a cycle ahead, so the first completion of an entry is offered 4 cycles after its downstream B handshake, and the targets of entries that wait together follow each other without a gap.
* A bank whose wait order has a first for a buffer entry asks for ownership of the buffer.
  The wanting banks own it in turn, starting after the last owner in bank order.
  The owner is dealt slot 0 of the free entries and the other banks the slots above it, so the last free entry is promised to the owner alone.
  The owner's promise counts its own allocation of the cycle instead of its promise, so one free entry keeps it promised every cycle until it allocates.
  The ownership ends one cycle after the owner's first waiter is decided at D (accepted, or rejected after taking an entry in a preload's first cycle, or on another reason), or when the bank no longer wants it.
* Entries for one line go downstream oldest first, and never two at once.
  Entries for different lines go in any order.

``sbk_dnm`` sends fills on AR with ARID = {bank, MSHR index}, chosen round-robin over the banks, and write-backs on AW and W with AWID = entry index.
It accepts R and B in every cycle after the sweep, because every fill has its line buffer reserved and every write has its entry.
The first W beat of a write-back is offered in the cycle after its AW handshake, once its line has arrived from the buffer and the previous W burst has ended, so W never leads its AW.
R beats go to the MSHR named by RID, and B frees or completes the entry named by BID.

The poison table (8 entries of a line address and a word mask) sits in ``sbk_dnm``.
It is written when a write goes out with poisoned strobes cleared, and is read when fill data arrives so that marked words reach the MSHR flagged as poisoned.
A write that covers all eight bytes of a marked word clears the mark.
When a write's line arrives from the buffer, the table entry of its line is also read, and a marked word that the write sets only in part has its strobes cleared.
The master keeps one flag per entry index for such a write and returns it with the B, and the buffer then answers the entry's targets SLVERR without logging an error.
This covers the direct bypass write, which never passes through the bank's data path and so has no poison mask of its own.

Replacement and masks
---------------------

``sbk_repl`` keeps true-LRU ranks, 4 bits per way, in the state array.
For a fill pass it finds at C the lowest-indexed invalid way in the mask and, failing that, the unlocked way in the mask with the highest rank.
Both searches are priority and compare trees over 16 ways, with no loop over RAM rows.
The mask is the active mask of the MSHR's partition, read from ``sbk_cfg_if`` at C of the pass.

``sbk_mask`` holds a shadow and an active mask per partition in flops.
A software commit copies all shadow masks in one cycle, and the allocation engine writes the masks of its participants in one cycle through its own port.
When both arrive together the engine wins for its partitions.
The active masks fan out to every bank as registers, so a commit takes effect everywhere in the same cycle.

Prefetch requests in the bank
-----------------------------

A prefetch enters A as class ``CLS_PREFETCH`` when the arbiter has nothing else to grant, and passes T and C like a read.
At D it either allocates an MSHR with no target or is dropped, and both leave D accepted, so it kills no younger request, is never retried and has no record in the wait order (``sbk_bank_rsv`` keeps records for the seven sources that can be refused).
Its outcome carries ``SRC_PREFETCH``, which no port or engine takes for its own.

.. list-table::
   :header-rows: 1

   * - Term of the allocation
     - Formed
   * - room: more than PF_RESERVE free MSHRs, and fewer than PF_MSHR_MAX prefetch MSHRs of the partition in this bank
     - at C in ``sbk_bank_pf``, from the idle entries and the prefetch entries of the partition, registered for D
   * - victim candidate: an invalid or unlocked way of the partition's active mask in the set
     - at C, by the victim search every request makes (``d_bypass`` low)
   * - line absent: no hit in any way, no visible MSHR of the line, no eviction buffer entry of the line
     - at D, from the corrected C compares as for any request
   * - a clean row and no hold: no tag syndrome in the set, no data array booking, set hold or respecification
     - at D
   * - a free MSHR and a free quota unit, as the wait order gates them
     - at D, the gated ``mshr_free_any`` and ``mshr_part_full``

The gated inputs already hide the MSHRs from a prefetch while any source is first of the MSHR order, and the quota units of a partition while its quota order has a first, so those rules need no term of their own.
A prefetch holds nothing at D.
The hold of D is qualified by ``d_holdable``, a copy of the D valid register that is low for a prefetch, so neither the hold nor the bank's ready gains a gate, and a prefetch that meets a hold term is dropped instead.
A prefetch behind a preload of its own line does not ask for a respecification either, because it uses no way.
A tag syndrome drops the prefetch, and the tag write of D corrects the set as for any request.

The room is tested one entry tighter when the request at D in the cycle the prefetch leaves C may allocate.
That request carries a registered flag from its own C stage, set for a port read or write, a preload, and a prefetch whose room held, and C then counts one free entry less and one prefetch entry of the partition more.
Without it, prefetches entering A on consecutive idle cycles each find the room that the one ahead of them takes at D: at 4 MSHRs and PF_RESERVE 1, four prefetches of four partitions would all allocate and leave no entry free.
Entries freed in that cycle are seen a cycle later, so the rule may drop a prefetch that would have fitted but lets none pass either limit.
The quota needs no such rule, because its count at D already includes the allocation of the cycle before.

MSHR entries keep a prefetch flag, set by a prefetch allocation.
A prefetch entry counts in its partition's quota and fetches its line like a read miss.
The first port read or write that merges into it clears the flag, and the entry then answers, installs and fails as a demand miss of the entry's partition.
The fill pass of an entry still flagged chooses its victim as any fill pass, moves the installed way to the oldest rank instead of the newest, and sets its prefetched flag.
When the victim search finds no way, the pass installs nothing and the entry frees, since it has no target.
When the last beat of the fill of a flagged entry carries an error, the entry goes idle at the next edge, with no pass and no error log, and lookups stop matching it from that cycle on.
A merge in the cycle of that beat clears the flag first, so the entry then fails as a demand entry, with SLVERR to its targets and a DN_FILL_ERR log entry.

The prefetched flags of a set are kept in the state row, 16 bits above the 64 bits of ranks.
Every port hit and every install already writes the row, so clearing or setting a flag costs no array cycle or port, and the same-set forwarding of the ranks into T, C and D carries the flags with them.
A separate flag array would need its own write and forwarding paths, and at 256 x 16 bits the wrapper would build it from 4,096 flops per bank, where the wider row adds one 256 x 32 macro per bank.

.. list-table::
   :header-rows: 1

   * - Pass at D
     - Prefetched flag of the way
   * - fill pass of a prefetch entry
     - set
   * - any other install
     - cleared
   * - performed port read or write hit
     - cleared, and counted useful for the line's owner when it was set
   * - relocation of a preload
     - moved with the line to its new way
   * - engine requests, correction and scrub passes, failed exclusive writes
     - unchanged

A prefetch allocation raises ``pf_issued`` with ``pf_part`` its partition.
The first merge into a prefetch entry raises ``pf_useful`` with the entry's partition, and a hit on a flagged line with the line's owner.
A request does only one of these, so one event record per cycle carries them.

Utility monitors
----------------

Each bank has one directory slice (``sbk_umon_atd``) holding the rows of its own sampled sets for all 8 slots, ``UMON_SLOTS`` x ``UMON_SAMPLED_SETS`` / ``NUM_BANKS`` rows.
A row is addressed by {slot, set index / step}.
In a build with fewer sets than ``UMON_SAMPLED_SETS`` the step is 1 and every set is sampled, and the rows of set indices at or above ``SETS_PER_BANK`` are swept at reset and never used.
A row holds 16 partial tags with valid bits and 16 four-bit ranks (336 bits).
The slice sits beside the bank and takes the bank's registered counter event, which leaves D in serialization order one cycle later.
It picks the lowest enabled slot bound to the request's partition and checks that the set is sampled, reads the row from a two-port RAM, registers the macro output, compares the 16 partial tags, updates the ranks and writes the row back, so the counter event leaves 6 cycles after D.
A row written in the cycle it would be read is not read: the compare stage takes the newest copy from the write register or one of two history registers, and an event on the same row one cycle behind starts from the previous event's result.
The slice therefore takes one update per cycle and never stalls the bank.
Its reset sweep writes one row per cycle, and its done flag joins the banks' in INIT_DONE.
The directory has no ECC, because a flipped bit there can change only the statistics.

``sbk_umon_ctr`` holds 8 x 17 counters of 24 bits in flops.
It takes one event per bank per cycle, counts the events of one cycle per counter into a register, and adds that count in the next cycle with a prefix adder that saturates.
At epoch end it copies every counter to the allocation engine's snapshot and halves it in the same cycle, applying that cycle's events after the halving.
The epoch end comes from a register, because it selects the halving in every counter.
The timer runs two cycles ahead of the epoch position and compares it with EPOCH_LEN by 16-bit halves, registering the halves' results and combining them in the next cycle.

Allocation engine
-----------------

``sbk_alloc`` copies the counters, masks, pool, pins, bindings and partition settings at every epoch end and works only on that copy.
Participants, pins and starting counts take three cycles, and a run whose minima exceed the pool stops there with ALLOC_ERR.

The search (``sbk_alloc_search``) scans the extents j one per cycle for all 8 slots in parallel, with cross-multiplication of a 28-bit sum by a 5-bit extent in place of division.
The products of the next cycle are formed for both outcomes of the current comparison and registered as carry-save rows, which the comparison adds, and the choice is made after the register, so no multiplier follows a comparison in one cycle.
A tree of pairwise comparisons (``sbk_alloc_rank``) picks the round's winner in 6 cycles, ties going to the lower slot.

Keep and fill take two cycles per slot: the first registers the slot's free ways and the number of ways it still needs, and the second takes the lowest of them.
The new masks are written to ``sbk_mask`` in one cycle.
IRQ_STATUS.EPOCH is set in that cycle, and ALLOC_ERR clears and ALLOC_BUSY falls one cycle later, when the new masks are visible.
The longest run (15 rounds of one way each, then one round without utility) is about 300 cycles against an epoch of at least 65,536.

Engines
-------

The lock, maintenance and scrub engines reach each bank through one engine queue (``sbk_eng_queue``, 4 requests per bank).
The queue takes the three engines round-robin, moving on after each push and starting with lock after reset.
It has the issue and commit pointers, the rewind on reject and the level-based blocking of a port queue, and it pops only at D acceptance.
Unlike a port queue, it registers the wake level that its reason selects, so no path runs from the bank's wake registers through the engines to the arbiter.
A blocked engine queue is therefore silent in the cycle after the reject and sees a freed resource two cycles after it is freed.
An empty queue shows the request being pushed in the same cycle, so one request per cycle flows in and out.
A request carries its engine in the port field, and the bank answers every accepted engine request with exactly one final result on its status interface: at D, or for a preload miss at the fill pass, after a pending result at D.

* ``sbk_lock`` walks a preload range in every bank at once (``sbk_eng_walk`` holds one bank's share), pushing one line per cycle into each bank whose queue has room, with many lines in flight.
  A release sends one set request for every set of every bank.
  ``sbk_eng_track`` counts the requests of each bank that still wait for their final result, and a command completes when the walk has ended and none is left.
  The failures reported in one cycle are summed into a register and added to the failure count in the next cycle, which is the cycle in which the command completes.
  A walker forms its bank's first, second and last line in three steps, each ending in a register: the low halves from the range registers in every cycle, the high halves at the command start, and the compare of first and last line as the cursor loads.
  The first request therefore leaves two cycles after the command write, and the range registers must hold their value in the cycle before that write, which every APB transfer ensures.
  The cursor keeps the next line in two halves with a registered carry, so a step adds one to a half only.
* ``sbk_maint`` walks a range the same way, sends one request for a set/way command, and sends one request per (set, way) for a partition command, which the bank performs only on a valid line of that owner.
  It completes when every final result has arrived and, from the third cycle after the last one, the eviction buffer reports no clean entry waiting for its B.
* ``sbk_scrub`` pushes one (set, way) request per bank every interval, way index fastest, and keeps its position while scrubbing is off.
  Up to 3 requests per bank wait for a full queue, and later ticks merge into them, so a busy bank slows the patrol without skipping a way.
  A scrub request refused at D for the patrol's correction slot blocks its engine queue like any reject, so the lock and maintenance requests behind it wait for that slot too.

In the bank a preload hit in the partition's mask changes owner and lock in the tag row write of its D.
A relocation reads the old way, writes the line into the partition's victim way with the old way invalidated in the same tag row write, and holds the set until the data write is issued, as for other read-modify-write operations.
A dirty victim of a relocation is written back in the first cycle, and its tag entry is left as it is, because the second cycle overwrites that way. When a mask change makes the preload decide again and choose another way, that line therefore stays cached and dirty, and it is written back again when it leaves.
A preload miss allocates an MSHR flagged as a preload with no target, so its fill pass installs the line locked, and later port misses merge into it.
A release is one set pass that writes the tag row and the ranks, with no data access.
Clean, invalidate and scrub act on one line each, so every engine request uses the data array at most once.

ECC
---

Each data word is stored with 8 Hsiao check bits, and each tag entry (tag, valid, dirty, lock, owner) with 7.
Tags are compared on raw bits while the syndromes are computed, and the corrected row replaces the raw one only when a syndrome is nonzero.
An uncorrectable tag entry is written invalid at D.
Data is decoded at E.
A correctable data word is returned corrected, and the request that found it at E asks ``sbk_bank_corr`` for a data correction pass of its set and way.
The unit keeps two correction slots, which issue their passes one at a time in the order they were taken, and a slot is freed when its pass leaves D.
A request for a set and way that a slot already holds is dropped, because that pass reads the line after the request did.

.. list-table::
   :header-rows: 1

   * - Requester
     - Slots it may hold
     - When none is left
   * - port read
     - one
     - the pass is skipped, and the next read or scrub of the word asks again
   * - scrub request
     - the other one, held from D
     - cannot happen, because the request was refused at D

A scrub request leaves D only while the patrol's slot is free, and holds it from D to E, where it queues its pass in the slot or, having found no single error, frees it.
While the slot is held, by a scrub between D and E or by a queued patrol pass, the bank refuses scrub requests with ``RSN_CORRECT_BUSY``.
The refusal is formed from ``patrol_free_q``, a register of the slot state that is also the wake level ``correct_free``, so it adds no term from the late signals of D to the decision, and nothing to the request ready path, which does not depend on the decision.
A patrol pass waits behind at most the one read pass ahead of it, so a hard fault that every read reports cannot keep the patrol, or the lock and maintenance requests queued behind it on the engine input, waiting.
A scrub request of a valid way refuses the next one for at least its two cycles from D to E, and a refused request returns to D only after the engine queue has seen the wake level and the request has passed A, T and C again.
A patrol of valid lines sent back to back therefore takes about six cycles per way (``bank_scrub_slots``), and the lock and maintenance requests behind a refused scrub request wait with it.
A partial-word write also writes the corrected words of its line at E, and asks for no pass.
A partial-word write into an uncorrectable word is stored with the good check bits XORed with 8'b0000_0011, so the word keeps reading as uncorrectable.
An eviction or clean marks uncorrectable words in the entry's poison mask, and ``sbk_dnm`` clears their strobes.

The state (LRU) array carries no ECC.
A flipped rank bit can change the victim choice but never data, and the replacement logic stays correct for any rank values.
A flipped prefetched flag can only add or lose one useful prefetch in the counters.

RAM organisation
----------------

Every array above 4,096 bits that is read and written as a memory goes through ``sbk_sram_1p`` or ``sbk_sram_2p``, which tile IHP SG13G2 macros and carry the simulation models.
The arrays that stay in flops are listed with their reasons in `Area by unit`_.
Macro outputs are registered at once, because their clock-to-output time at the slow corner (5.3 ns for 256 rows, 7.3 ns for 1024x64) leaves little of the 10.4 ns cycle.

.. list-table::
   :header-rows: 1

   * - Array
     - Per bank
     - Macros
   * - Data
     - 4,096 x 576 (row = {set, way})
     - 36 x ``RM_IHPSG13_1P_1024x64_c2_bm_bist``, 4 deep by 9 wide
   * - Tags
     - 256 x 16 entries of 38 to 40 bits
     - 10 x ``RM_IHPSG13_1P_256x64_c2_bm_bist`` with bit mask, so one way is written alone
   * - LRU ranks and prefetched flags
     - 256 x 80
     - 3 x ``RM_IHPSG13_2P_256x32_c2_bm_bist``
   * - Directory slice
     - 32 to 512 rows x 336
     - 11 x two-port x32 macros of 64, 256 or 512 rows (64 x 336 by default, ``RM_IHPSG13_2P_64x32_c2``)
   * - MSHR line buffers
     - 16 x (512 + masks)
     - flops
   * - Eviction buffer (one)
     - 16 x (512 + masks)
     - RAM wrapper
   * - RRB (per port)
     - 24 lines
     - RAM wrapper
   * - Write buffer (per port)
     - 8 lines and strobes
     - flops

The table gives the default build.
Builds with fewer ways, sets or banks use fewer rows or narrower tag rows of the same macros.
Every set and tag width is derived from ``SETS_PER_BANK`` and ``NUM_BANKS``.
Set fields in the pipeline stay 8 bits wide with the unused high bits at zero, and ``tag_entry_t`` holds the widest tag, 32 bits at one bank and 4 sets, while each RAM stores only the build's own tag width.
In the 2-bank, 4-set, 4-way build the tag array (4 x 180) and the state array (4 x 20) fall below the 4,096-bit threshold, so the wrappers build them from flops through the same code path as any other small array, while the data array (16 x 576) and the directory slice (64 x 336) still use macros.

Row layouts are fixed, because error injection in the testbench relies on them:

* A data row is ``{set, way}``, that is set x 2^k + way with k the number of way index bits (4 at 16 ways, 3 at 8), and word w of the line occupies row bits ``w*72`` to ``w*72+71``, data in the low 64 bits and check bits in the high 8.
  The wrapper places row r in macro row group r / 1024 at address r mod 1024, and column c holds row bits ``c*64`` to ``c*64+63``.
* A tag row holds way w at bits ``w*E`` to ``w*E+E-1``, where E is the entry width plus 7 check bits (38, 39 or 40 at 256 sets per bank, 45 at the proof build).
  Inside an entry the tag sits at the bottom, followed by valid, dirty, lock and the 4-bit owner, and the check bits are on top.

Area by unit
------------

The default build synthesizes at the slow corner to 1,425,377 cells, of which 188,161 are register bits and 339 are macros, in 71.14 mm2 of cell area, 50.42 mm2 of it in macros and 20.73 mm2 in standard cells (``make synth``, sources 5063407).
The netlist is flat, so combinational cells carry no unit name and are counted only in total.
Register bits and macros are counted by unit from the instance names of that netlist (``make census``, sources 5063407), and the rows below add up to the whole of both.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Register bits
     - Macros
   * - Bank (pipeline, MSHRs, data path, responses)
     - 4
     - 94,968
     - 196 (144 x ``RM_IHPSG13_1P_1024x64``, 40 x ``RM_IHPSG13_1P_256x64``, 12 x ``RM_IHPSG13_2P_256x32``)
   * - Port front end (write collector, queues, RRB, B and R paths, skids)
     - 5
     - 52,500
     - 80 (``RM_IHPSG13_2P_64x32``, in the RRBs)
   * - Allocation engine
     - 1
     - 8,285
     - 0
   * - Prefetcher (stream tables, throttle, prefetch queues)
     - 1
     - 7,377
     - 0
   * - Monitor directory slices
     - 4
     - 7,344
     - 44 (``RM_IHPSG13_2P_64x32``)
   * - Register block, performance counters and mask table
     - 1
     - 4,172
     - 0
   * - Monitor counters
     - 1
     - 3,710
     - 0
   * - Engines and engine queues
     - 1
     - 3,270
     - 0
   * - Eviction buffer
     - 1
     - 3,119
     - 19 (``RM_IHPSG13_2P_64x32``)
   * - Downstream master
     - 1
     - 2,373
     - 0
   * - Front end's shared logic (``sbk_frontend_shared``: bank arbiters, response router, exclusive monitor)
     - 1
     - 1,043
     - 0

Of the port front end's bits, the write collectors hold 23,425, the queues 8,980, the RRBs 8,080, the B paths 4,545, the R paths 2,870, the prefetcher's training taps 195 and the skids and burst splitter the rest.

The largest register arrays are listed below with the reason each stays in flops, with their sizes from the same census.
No array above 4,096 bits is read and written as a memory, so none moved to the RAM wrappers.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits per copy
     - Why it stays in flops
   * - MSHR line data (``sbk_mshr_entry.data_q``), 16 x 512 per bank
     - 8,192
     - A merge at D, an R beat and a forward from the eviction buffer can write different entries in one cycle, and two entries are read in every cycle (the fill pass at D and the response being sent), each in the cycle its index is known.
   * - Write collector lines (``sbk_port_wcol.slot_data``), 8 x 512 per port
     - 4,096
     - Every bank can read any slot of the port in the same cycle through the write buffer multiplexer, and a beat merges its bytes into the slot by strobe.
   * - MSHR write and partial-word masks and targets, per bank
     - 1,024, 1,024 and 1,280
     - Below 4,096 bits, and written beside the line data.
   * - Monitor counters (``sbk_umon_ctr.count_q``)
     - 3,264
     - Every counter can change in every cycle, and all are halved in the epoch end cycle.
   * - Allocation snapshot (``sbk_alloc.counters_q``)
     - 3,072
     - Loaded whole at the epoch end and read by all 8 searches in parallel.
   * - Bank response FIFOs and port queues
     - 2,108 and 1,696
     - Below 4,096 bits, and the port queues are read at their issue and commit pointers in the same cycle.

Prefetcher
----------

The prefetcher ``sbk_pf`` sits beside the front end.
It holds a stream table per port (``sbk_pf_stream``, ``PF_STREAMS`` entries), the throttle with the levels, epoch counts and software counters (``sbk_pf_throttle``), and a prefetch queue per bank (``sbk_pf_queue``, 4 requests and a filter of the last 8 lines it took).
Each port hands it a registered copy of the line request it pushes into a bank queue (``sbk_pf_train_t``), one per cycle, the read when a read and a write are pushed together.
Each bank reports prefetch allocations and useful prefetches in its performance event record (``pf_issued``, ``pf_useful``, ``pf_part``).
The queue of each bank is a ninth source of that bank's arbiter (``SRC_PREFETCH``) through an ``sbk_queue_if``.

Settings and counters
~~~~~~~~~~~~~~~~~~~~~

The prefetch registers sit in ``sbk_regs_pf`` inside the register block, which keeps the decode and the read select of PF_CTRL, PF_CFG, PF_LEVEL, PF_ISSUED and PF_USEFUL apart from the rest of the map.
PF_CTRL and PF_CFG hold their fields as written, and the limits of the specification (values above 16 or 4, a MIN_LEVEL above MAX_LEVEL, a RESERVE of ``MSHRS_PER_BANK`` or more) are applied where the fields are used.

.. list-table::
   :header-rows: 1

   * - Field
     - Goes to
     - Through
   * - PF_CTRL.ENABLE, HIGH, LOW
     - prefetcher
     - ``sbk_pfctl_if`` (``enable``, ``high``, ``low``)
   * - PF_CTRL.RESERVE
     - every bank
     - ``sbk_cfg_if.pf_reserve``
   * - PF_CFG[p].MIN_LEVEL, MAX_LEVEL
     - prefetcher
     - ``sbk_pfctl_if`` (``min_level``, ``max_level``)
   * - PF_CFG[p].MSHR_MAX
     - every bank
     - ``sbk_cfg_if.pf_mshr_max``
   * - CNT_CLEAR.CLEAR
     - prefetcher
     - ``sbk_pfctl_if.cnt_clear``, in the cycle of the access phase that clears HIT, MISS and WB

Entries of partitions at or above ``NUM_PARTITIONS`` are not built, read 0 and drive 0.
PF_LEVEL is put together in ``sbk_regs_pf`` from the prefetcher's level registers (``sbk_pfctl_if.level``), each clamped into the range of its own PF_CFG register, with 0 in the fields of partitions that are not built The clamp is the function that the throttle applies to its level registers (``pf_in_range`` in ``sbk_pkg``).
The register block forms the range by the throttle's rule (MIN_LEVEL and MAX_LEVEL above 4 taken as 4, a MIN_LEVEL above MAX_LEVEL taken as MAX_LEVEL), and the package function ``pf_limited`` serves both units.
A PF_CFG write changes the range in the cycle after its access phase, and the level register takes the new range one cycle later, so a PF_LEVEL read in the next transfer, whose data is taken in its setup phase, would see the old level without the register block's own clamp.
The clamp lies in the register block, between its PF_CFG registers and its read data register, and the levels leave the prefetcher from its level registers, so the level read-back passes the logic of one unit only and is no same-cycle crossing.
PF_ISSUED and PF_USEFUL are read like UMON_CNT: the word index of the address, {USEFUL, partition}, goes out as ``read_index`` in the setup phase, and the prefetcher's ``read_data`` of that cycle is registered as the read data.

Unit timing
~~~~~~~~~~~

Every input of ``sbk_pf`` but the settings and CNT_CLEAR of ``sbk_pfctl_if`` is registered at the unit's boundary: the training records (taken only while PF_CTRL.ENABLE is 1), the bank events and the epoch end of the monitor counter block.
CNT_CLEAR is used as it comes, so that PF_ISSUED and PF_USEFUL clear in the same cycle as HIT, MISS and WB.
The rules of the specification (section Prefetching) then apply in the following cycle, stage T1, to the registered values, in this order:

.. list-table::
   :header-rows: 1

   * - Step in T1
     - Work
   * - training
     - each port's record is matched on page and partition, trains or replaces its entry, and is a trigger at confidence 2 or more, counted for its partition whatever the level
   * - sending
     - a trigger at a level above 0 (the level register at the start of T1) forms its list and sends its first line; otherwise the line the port still owes is sent, unless this cycle's training ends the list. A line is sent only when the port's candidate buffer held fewer than 2 lines at the start of the cycle, and the entry's furthest index moves to it
   * - queueing
     - for each bank, the round-robin pointer picks the first port at or after it whose candidate buffer head is for that bank. The head leaves its buffer and enters the bank queue unless the queue held 4 prefetches at the start of the cycle or the head's line is in the filter, and the pointer moves past the picked port
   * - counting
     - triggers, issued and useful prefetches add to the epoch counts and the software counters. CNT_CLEAR, taken as it comes, clears the software counters and drops the events counted in its cycle, which the banks reported in the cycle before
   * - levels
     - at an epoch end each level takes its rule's step from the counts at the start of the cycle, and the epoch counts restart from that cycle's events. Every cycle each level is clamped into the current PF_CFG range. The level registers go to the register block as they are, and the register block clamps them into the range once more for PF_LEVEL, so a PF_CFG write shows in the cycle after its access phase
   * - offering
     - each bank queue offers its oldest request from registers, and the arbiter's issue pops it at the end of the cycle

A training record that reaches the boundary register in cycle n is applied in T1 in cycle n + 1.
A line it sends enters the candidate buffer at the end of that cycle, can enter a bank queue in cycle n + 2 and is offered to the bank from cycle n + 3.
The boundary registers are the only stage ahead of T1, and every result of T1 is held in the stream tables, the owed lists, the candidate buffers, the bank queues or the counters.

Structure
~~~~~~~~~

Each port has one ``sbk_pf_stream`` and one candidate buffer of 2 lines that the stream writes and the bank queues read.
Each bank has one ``sbk_pf_queue``, and one ``sbk_pf_throttle`` serves all partitions.
The stream table, recency ranks, owed lists, buffers, queues and filters are flops, since every entry is compared or may change in every cycle.
``sbk_pf_pkg`` holds the entry and candidate records and the degree and stride-times-reach functions of the levels.

The candidate buffers and the bank queues are ``sbk_pf_fifo``, which keeps its oldest word in slot 0 and shifts on each pop, so that the head comes straight from a register.
Its first free slot takes the input in every cycle, pushed or not, and only the count follows the push, so the slot writes do not wait for the send decision or the filter.
Both outcomes of a pop are formed ahead of it, because the arbiter's issue arrives late in the cycle.
The filter of a bank queue is a shift register of the last 8 lines taken into the queue, with a valid bit each.
Every line of a bank queue holds the bank's index in its low bits, so the slots and the filter keep only the bits above it, and the offer puts the index back.
The round-robin pick over the 5 candidate heads comes first, and only the picked head is compared with the 8 lines of the filter.

The owed list of a port holds the entry that owes lines, the index of the last line sent (or the trigger's base before its first line is sent), the number of lines left and the limit, clipped to the page.
Its page, partition and stride are read from the entry, which no training changes while the list lives, since any training of that entry ends the list.
Each entry keeps a recency rank from 0 to ``PF_STREAMS`` - 1, reset to its index.
A trained entry takes rank 0 and the entries ranked above it move down by one, so the ranks stay a permutation and the least recently trained entry is the one of the highest rank once every entry is valid.

The register bits below are counted from the RTL at the default build (4 banks, 16 partitions, ``PF_STREAMS`` = 8).
They are not a synthesis figure.

.. list-table::
   :header-rows: 1

   * - Module
     - Copies
     - State
     - Register bits per copy
     - Register bits
   * - ``sbk_pf`` boundary
     - 1
     - 5 training records of 39 bits, the prefetch fields of 4 bank events, epoch end
     - 221
     - 221
   * - ``sbk_pf_stream``
     - 5
     - 8 entries of 54 bits (valid, page, partition, last, stride, confidence, furthest), 8 ranks of 3 bits, an owed list of 19 bits
     - 475
     - 2,375
   * - candidate buffer (``sbk_pf_fifo``)
     - 5
     - 2 lines of 38 bits (line, partition) and a count
     - 78
     - 390
   * - ``sbk_pf_queue``
     - 4
     - 4 requests of 39 bits (line above the bank index, partition, port), count, 8 filter lines of 32 bits with valid bits, round-robin pointer
     - 426
     - 1,704
   * - ``sbk_pf_throttle``
     - 1
     - per partition a level of 3 bits, a trigger count of 5 bits, issued and useful counts of 24 bits, 2 software counters of 32 bits and 48 bits of incremented upper halves
     - 2,688
     - 2,688

The unit holds 7,378 register bits in all.
The filters take 1,024 of them and the incremented upper halves of the counters 768.
The trigger count is kept only up to 16, because the rules compare it with 16 alone, so it behaves as the 24-bit count of the specification.

Critical path
~~~~~~~~~~~~~

The longest path of T1 starts at a registered training record.
It compares the page and partition with every entry of the port, picks the trained entry (a match, else the lowest-numbered takeover, else the replacement), forms the trigger from that entry's confidence and ends at the write enables of the entry and the owed list, at the candidate buffer's line and count, and at the trigger counts of the throttle.
The queueing path of the same cycle starts at the candidate buffers' heads, picks a port per bank, compares the picked line with the 8 lines of the filter and ends at the bank queue's count and the filter.
Whatever does not depend on that choice is formed beside it from registers, and the choice only selects among the results:

* Per entry, last + stride gives both the same-stride test and the takeover's line, so no subtraction lies on the path.
* The takeover's page test checks that the entry's page and the access's page differ in a run of low bits as an increment by one would leave them, without an incrementer.
* Per entry, the first line from the index and from the furthest index are formed and checked against the page and the limit of each level. A first line from the index always lies within its limit, and one from the furthest index does when furthest - index is no further than stride x (D + G - 2), so the check needs no sum with the index. The limit itself, clipped to the page, goes only into the owed list.
* The level of the access's partition, the replacement candidate and the line owed from the previous trigger are ready early.

Each entry forms its own send flag from its trigger, its check and the buffer's space, so the update of its furthest index does not wait for the selected list.

The triggers of a cycle reach only the five-bit trigger count.
The issued, useful and software counters take their events from the boundary registers.
Each of them adds the events to its lower 16 bits, and the carry picks the upper half plus one from a register formed in the cycle before.
A carry, a clear or an epoch end leaves the lower half with the few events of one cycle, so that register, which lags by a cycle after them, is never needed in that cycle.

The throttle's step is register to register.
The products I x LOW and I x HIGH are sums of copies of I shifted by the threshold's bits, compared with U x 16, and the rule and the clamp follow.
The thresholds and the PF_CFG range come from registers of the register block without a register in the unit, since the specification applies them in the cycle they change.

The read of PF_ISSUED and PF_USEFUL selects one of 32 counters by ``ctl.read_index`` in the same cycle, and it crosses the register block and the unit as the counter read of the monitors does.

Reset sweep
-----------

Reset clears control state only.
After reset each bank walks its rows, writing each tag row invalid with correct check bits and each LRU and directory row in identity order.
``sbk_bank_stat_if.init_done`` rises at the end, and each directory slice raises its own flag when its sweep ends.
``sbk_frontend_shared`` ANDs the flags of the banks and slices without a register, and every unit that waits for the sweep takes the result (``init_done``) in the same cycle.
Every port holds its ready low until it is set.

Same-cycle crossings
--------------------

Most signals between units leave one unit from a register and are captured by a register of the next.
The crossings below pass logic of two or three units in one cycle, and the constraints split that cycle between the units (test plan, section Layout).
Each split is given as the share of the cycle by which the driving unit presents the signal, and the receiving unit has the rest, the wire between them included.

A crossing is kept where a target or the specification needs the same-cycle path, where it starts at a register and passes only a gate or two, or where a register would cost more than the cycle.
The rows marked as having no target name what a register outside the bank would change.
The forwarded line (``eb_fwd*``) is registered in the eviction buffer after its data array's read, so it leaves the buffer from a register and no longer crosses.
The claiming miss entry waits for it, and a miss served from the buffer takes one cycle more, which no target counts.

.. list-table::
   :header-rows: 1
   :widths: 16 14 36 10

   * - Crossing
     - Units
     - Why it has no register
     - Split
   * - Arbitration (``queue_valid``, ``queue_req``, ``engine_q_*`` and ``pf_q_*`` to ``bank_req_*``, and ``queue_issue``, ``engine_q_issue``, ``pf_q_issue``)
     - port, engines, prefetcher, front end, bank
     - The 8-cycle hit latency. The first cycle holds the burst split, the queue bypass and stage A, so the arbiter's choice must reach the tag array address in that cycle.
     - 0.5, 0.71, valid 0.67, issue 0.75
   * - Bank ready (``req_ready``)
     - bank, front end, port, engines
     - The 8-cycle hit latency. The arbiter's issue strobes and its turn take the bank's ready in the cycle of the offer. The ready comes from registers but for the mask change of a fill pass or preload at D, which passes one compare and a one-hot select.
     - 0.5
   * - Responses (``rsp_*``, ``wdone_*`` to ``port_rsp``)
     - bank, eviction buffer, front end, port
     - The 8-cycle hit latency. In cycle 7 the line moves from the bank's E register through the response router into the port's R output register. The eviction buffer's write-done channel leaves from registers as well and shares the router.
     - 0.2, write-done 0.22
   * - Write buffer read (``wbuf_rd_port``, ``wbuf_rd_slot``, ``wbuf_data``, ``wbuf_strb`` to ``wbuf_rd_data``, ``wbuf_rd_strb``)
     - bank, port, write buffer multiplexer, bank
     - Stage C reads the collected write line of the request it holds. The bank's C register drives the port and slot, and the ports' slot registers drive their lines. Moving the read to T was not examined.
     - 0.2, multiplexer 0.8
   * - Counter reads (``umon_read_*``, ``pfctl_read_*``)
     - registers, counter block or prefetcher, registers
     - APB accesses complete without wait states, and ``paddr`` arrives at 0.4 of the setup phase, in which the read data is registered.
     - 0.53, 0.81
   * - Wake levels and grant (``wake``, ``stat_wake``, ``eb_grant_ready``)
     - eviction buffer, bank, port, engines
     - The levels are registers. The free flag of the eviction buffer is one gate past its registered grant, and the bank passes it on through one gate.
     - 0.2, 0.3
   * - Masks, quotas and prefetch limits (``cfg_mask``, ``cfg_quota``, ``cfg_pf_*``)
     - mask table, registers, bank
     - The masks and prefetch limits are registers, and the quota passes a clamp after its register. The one-cycle mask commit keeps the reallocation stall at 0.
     - 0.25
   * - Monitor update (``xmon_commit``, ``xmon_hold``)
     - bank, front end
     - No target. The monitor applies the decisions of D in their own cycle, so that its registered answer for the request behind is current. A registered update would leave that answer stale for an exclusive access to the same line one cycle behind, and the bypass that corrects it would put the commit back on the path into the answer register. The hold flag is formed from the bank's registers and leaves out the mask change, which only a fill pass or preload waits for.
     - 0.55, hold 0.5
   * - Decision result (``dres``, ``stat_dres``)
     - bank, port, engines
     - No target. A reject rewinds the source's queue in its own cycle, and the bank kills only the request that enters A in that cycle. A register in the port or the engines would let the source issue once more, and that request would have to be killed in the bank as well.
     - 0.55
   * - Victim allocation (``eb_alloc*``)
     - bank, eviction buffer
     - No target. A lookup at D in the next cycle must find the new entry, and the promise of a free entry must count it. A registered record would need a compare of every lookup with the held record and a correction of the promise, both on paths that already cross in the same cycle.
     - 0.63
   * - Lookup and claim (``eb_lookup_*``, ``eb_claim*``)
     - bank, eviction buffer
     - No target. A claim registered in the buffer would need the entry's free to check the held claim as well, or a B that arrives in the cycle between would free the entry before the miss entry has its data. Moving the lookup to C and correcting it at D, as the MSHR compare is, would change the bank.
     - 0.25, 0.6, claim 0.75
   * - Fill read grant (``fill_ar_*``)
     - bank, downstream master
     - Miss bandwidth. A grant registered from the offers of the cycle before would add one cycle to every miss and keep each miss entry one cycle longer, which would lower the miss bandwidth at 4 miss entries per bank (87.7%, ``top_dr9_miss_bandwidth_m4``), a figure bound by the entries' lifetime.
     - 0.35, 0.7
   * - Victim data (``eb_data*``)
     - bank, eviction buffer
     - No target. A grant registered from the offers of the cycle before would hold every victim in the bank's victim register one cycle longer, and a pass that needs that register while it is full is rejected, so the bank would reject more dirty misses.
     - 0.3, ready 0.65
   * - Partition error (``err_valid``, ``err_line`` to ``evt_part_err``, and ``err_ready``)
     - port, front end, registers
     - No target. Each port holds its oldest partition error in registers and offers it through an OR and a 2:1 select. The front end picks one port round robin, answers it with ``err_ready`` and sends the picked line to the register block as an error event in the same cycle, where it is the lowest-priority source of the error log. A register in the front end has not been added.
     - 0.2, event 0.45, ready 0.5
   * - Sweep flags (``init_flag_bank``, ``init_flag_directory`` to ``init_all``, ``init_done``)
     - bank, directory slice, front end, every unit that waits for the sweep
     - No target. The flags are registers and the AND of the eight flags is their only logic. Every unit that reads ``init_done`` takes it in the same cycle, so the AND has no register.
     - 0.15, AND 0.25
   * - Engine commands and slot clears (``ctl_lock_*``, ``ctl_maint_*``, ``umon_bind_write``)
     - registers, engines, counter block
     - No target. A write to UMON_BIND clears the slot's counters in the write's access phase, so that a counter read in the next transfer, whose data is taken in its setup phase, reads them cleared. A register in the counter block would leave that read with the old count. A register in the engines would start a lock or maintenance command one cycle later, which a status read in the next transfer still sees, since the status is read in its access phase. That register has not been added, and the commands meet setup in both units (see below).
     - 0.55

The slacks below are the worst setup slack at the slow corner of the paths that end at or start from the crossing's ports in each unit's layout (``make pnr``, ``6_crossings.txt`` of the unit's reports), and of the paths between the units in the synthesis timing report before repair (``make synth``, rows ``x_*`` of its summary).
The synthesis rows run from the registers of one unit to those of the other, and for the counter read and the commands from the APB inputs.
A synthesis row takes every path between its two units, so its worst path may belong to another crossing between them, and it times the wires by fan-out, without layout's repair.
The layout figures come from one ``make pnr`` on sources bcbd9aa (the same as on f4296af), the bank's at 16 ways and 8 sets, and the synthesis figures from ``make synth`` of the default build on sources 5063407, whose RTL and constraints are those of f4296af.
The layout reports no crossing for ``req_ready``, and it was not timed by hand on these sources.
The crossing report names its ports by prefix and holds no prefix for the prefetch queue (``pf_q_*``), the prefetch limits (``cfg_pf_*``), the prefetcher's counter read (``pfctl_read_*``) or the sweep flags (``init_flag_*``, ``init_all``), so those ports are timed by each unit's layout but their own slacks are not listed, except where a unit's worst path in ``6_finish.rpt`` runs through them.
The port is laid out at 16 partitions, where no partition error can arise, so its ``err_valid`` and ``err_line`` are constant and its side of the partition error crossing is not timed.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Crossing
     - Synthesis, worst path between the units (ns)
     - Layout, driving unit (ns)
     - Layout, receiving unit (ns)
   * - Arbitration
     - 1.580 (port queue to a tag array macro of the bank)
     - port 0.085 (``queue_valid``), 0.879 (``queue_req``), engines 0.271 (``engine_q_valid``)
     - front end 0.136 (``queue_valid`` in), 0.129 (``engine_q_valid`` in, its worst path, to ``bank_req_req``), 0.266 (``bank_req_valid`` out), 0.243 (``queue_issue`` out), bank 0.467 (``req_valid``), port 1.032 (``queue_issue``), engines 1.370 (``engine_q_issue``)
   * - Bank ready
     - no row
     - bank not reported (see above)
     - front end not reported
   * - Responses
     - 1.548 (bank response valid register into the context register of a port's R path), 1.594 (eviction buffer's write-done register into the same register)
     - bank 0.643 (``rsp_valid``), eviction buffer 0.436 (``wdone_*``)
     - front end 0.262 (``bank_rsp_valid`` in), 0.272 (``eb_rsp_*`` in), 0.247 (``port_rsp`` out), port 0.338 (``port_rsp``)
   * - Write buffer read
     - no row
     - port 0.283 (``wbuf_data``, ``wbuf_strb``), bank 0.295 (``wbuf_rd_port``, ``wbuf_rd_slot``)
     - multiplexer 0.920 (``wbuf_rd_port`` to ``wbuf_rd_strb``), bank 0.703 (``wbuf_rd_data``, ``wbuf_rd_strb``)
   * - Counter read
     - 1.408 (``paddr`` to ``read_q``, any read)
     - registers 0.020 (``umon_read_slot``), 0.023 (``umon_read_index``), 0.736 (``umon_read_data`` back in)
     - counter block 0.121 (``umon_read_slot`` to ``umon_read_data``), 0.405 (``umon_read_index``), prefetcher 0.344 (``pfctl_read_index`` to ``pfctl_read_data``, its worst path)
   * - Partition error
     - no row
     - port not timed (see above)
     - front end 0.706 (``err_*`` in to ``evt_part_err`` out), 1.739 (``err_ready`` out), registers 1.521 (``evt_part_err`` in)
   * - Sweep flags
     - no row
     - bank and directory slice not reported
     - front end not reported for setup (its worst hold path, +0.103 ns at the fast corner, runs from ``init_flag_bank`` to ``init_all``)
   * - Wake levels and grant
     - no row
     - bank 0.058 (``stat_wake``), eviction buffer 0.292 (``eb_grant_ready``)
     - port 0.085 (``wake``), engines 5.217 (``stat_wake``), bank 0.058 (``eb_grant_ready`` to ``stat_wake``)
   * - Masks, quotas and prefetch limits
     - no row
     - registers 0.950 (``cfg_mask``), 0.626 (``cfg_quota``), ``cfg_pf_*`` not reported
     - bank 0.245 (``cfg_mask``), 0.389 (``cfg_quota``), ``cfg_pf_*`` not reported
   * - Monitor update
     - no row
     - bank 0.400 (``xmon_commit``), 0.266 (``xmon_c_*``), 0.935 (``xmon_hold``)
     - front end 0.355 (``xmon_commit``, ``xmon_c_*``), 3.172 (``xmon_hold``)
   * - Decision result
     - 2.152 (bank miss entry round robin to a port queue's issue pointer)
     - bank 0.250 (``stat_dres``)
     - port 1.579 (``dres``), engines 2.020 (``stat_dres``)
   * - Victim allocation
     - 1.753 (bank reservation record to the eviction buffer's entry state, any crossing)
     - bank 0.247 (``eb_alloc``)
     - eviction buffer 0.271 (``eb_alloc``)
   * - Lookup and claim
     - 1.753 and 2.573 (each direction between bank and eviction buffer, any crossing)
     - bank 0.760 (``eb_lookup`` out), 0.455 (``eb_claim``)
     - eviction buffer 0.420 (``eb_lookup``), 0.435 (``eb_claim``), bank 0.455 (``eb_lookup`` in)
   * - Fill read grant
     - 2.398 (bank miss entry to the master), 2.515 (master to bank, any crossing)
     - bank 0.345 (``fill_ar`` out)
     - eviction buffer unit 0.959 (``fill_ar`` in), 1.455 (``fill_ar_ready`` out), bank 1.106 (``fill_ar_ready`` in)
   * - Forwarded line
     - 2.573 (eviction buffer to bank, any crossing)
     - eviction buffer 0.822 (``eb_fwd``, from its register, at the split of 0.4)
     - bank 0.966 (``eb_fwd``)
   * - Victim data
     - 1.753 (bank to eviction buffer, any crossing)
     - bank 1.232 (``eb_data`` out)
     - eviction buffer 0.330 (``eb_data`` in, ``eb_data_ready`` out), bank 2.664 (``eb_data_ready``)
   * - Engine commands and slot clears
     - 2.234 (APB inputs to the engines and the counter block)
     - registers 0.282 (``ctl_lock_*``), 0.193 (``ctl_maint_*``), 0.274 (``umon_bind_write``)
     - engines 2.242 (``ctl_lock_*``), 1.566 (``ctl_maint_*``), counter block 1.144 (``umon_bind_write``)

Budgets
-------

These figures are computed from the plan, not measured.
Measured figures are reported with the make target that produced them.

.. list-table::
   :header-rows: 1

   * - Target
     - How the plan meets it
   * - 8-cycle hit latency
     - the cycle table above, with no slack
   * - 3.2 read beats per cycle
     - the ports drain at most 5 beats per cycle and the banks accept 4 lines per cycle. A port needs about 3 reads in flight to cover the 8-cycle latency
   * - 90% downstream R busy
     - 0.225 lines per cycle at about 81 cycles per RRB slot needs 18 slots in flight (24 per port). An MSHR lives about 68 cycles and 64 are built. Builds with 16 MSHRs in all reach about 94% only with the early wake, and smaller builds report their own figure
   * - isolation
     - victims stay inside the mask, and other partitions' hits leave the relative LRU order of a partition's own ways unchanged
   * - no stall on reallocation
     - one-cycle mask commit, search in the background, one-cycle counter halving
