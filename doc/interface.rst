Sabik-LLC interface specification
=================================

Sabik-LLC is a shared last-level cache of 1 MiB with 64-byte lines, 16 ways and four banks.
It is write-back and write-allocate, and it sits on the memory side, so it holds no coherence state.
Five AXI4 slave ports (four cores and one I/O port) send requests that carry a partition ID.
One AXI4 master reaches memory, and an APB4 slave holds the configuration, commands, status and counters.
Each partition has a way mask that limits where its misses may allocate, while every lookup searches every way.
Utility monitors measure each bound partition's miss curve, and an allocation engine moves ways between partitions at the end of each epoch.
A lock engine preloads and locks address ranges for a partition, a maintenance engine cleans and invalidates, and a patrol scrubber walks the SECDED-protected arrays.

This document specifies what is seen at the ports and registers.
A transaction-level reference model is written from it, and where this document and the RTL disagree, this document decides.
Cycle numbers are given only where a test can rely on them.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_BANKS``
     - 4
     - 1, 2, 4
     - banks, interleaved by line address
   * - ``NUM_WAYS``
     - 16
     - 4 to 16
     - ways per set
   * - ``SETS_PER_BANK``
     - 256
     - 4, 8, 16, 32, 64, 128, 256
     - sets in each bank
   * - ``MSHRS_PER_BANK``
     - 16
     - 4 to 16
     - outstanding misses per bank
   * - ``UMON_SAMPLED_SETS``
     - 32
     - 16, 32, 64
     - sets sampled by each utility monitor, over all banks
   * - ``NUM_PARTITIONS``
     - 16
     - 8 to 16
     - valid partition IDs are 0 to ``NUM_PARTITIONS``-1
   * - ``PF_STREAMS``
     - 8
     - 4 to 8
     - stream table entries of the prefetcher per port

The following sizes are fixed: 5 slave ports (port 4 is the I/O port), 16 eviction buffer entries, 8 monitor slots, a 40-bit byte address, 128-bit AXI data and 64-byte lines.
Capacity is ``NUM_BANKS`` x ``SETS_PER_BANK`` x ``NUM_WAYS`` x 64 bytes, 1 MiB at the default build.
The build of 2 banks, 4 sets and 4 ways (2 KiB) is the one the formal proofs use, and it is simulated as well.
The BUILD0, BUILD1 and BUILD2 registers report the parameters of the build.

Ports
-----

Every signal is sampled on the rising edge of ``clk``.
The slave signals of the five ports are packed into one vector each, with port ``p`` in field ``[p*W +: W]``, where ``W`` is the width of one port's signal given below.

Clock, reset and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``irq_err``
     - out
     - 1
     - error interrupt, level
   * - ``irq_epoch``
     - out
     - 1
     - epoch interrupt, level
   * - ``irq_done``
     - out
     - 1
     - command-done interrupt, level

Slave ports
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width per port)
     - Dir
   * - AW
     - ``s_awvalid`` (1), ``s_awid`` (4), ``s_awaddr`` (40), ``s_awlen`` (8), ``s_awsize`` (3), ``s_awburst`` (2), ``s_awlock`` (1), ``s_awcache`` (4), ``s_awprot`` (3), ``s_awqos`` (4), ``s_awuser`` (4)
     - in
   * -
     - ``s_awready`` (1)
     - out
   * - W
     - ``s_wvalid`` (1), ``s_wdata`` (128), ``s_wstrb`` (16), ``s_wlast`` (1)
     - in
   * -
     - ``s_wready`` (1)
     - out
   * - B
     - ``s_bvalid`` (1), ``s_bid`` (4), ``s_bresp`` (2)
     - out
   * -
     - ``s_bready`` (1)
     - in
   * - AR
     - ``s_arvalid`` (1), ``s_arid`` (4), ``s_araddr`` (40), ``s_arlen`` (8), ``s_arsize`` (3), ``s_arburst`` (2), ``s_arlock`` (1), ``s_arcache`` (4), ``s_arprot`` (3), ``s_arqos`` (4), ``s_aruser`` (4)
     - in
   * -
     - ``s_arready`` (1)
     - out
   * - R
     - ``s_rvalid`` (1), ``s_rid`` (4), ``s_rdata`` (128), ``s_rresp`` (2), ``s_rlast`` (1)
     - out
   * -
     - ``s_rready`` (1)
     - in

AxCACHE, AxPROT and AxQOS are accepted and ignored.
The ports have no AxREGION and no WID.
AxUSER carries the partition ID.

Master port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width)
     - Dir
   * - AW
     - ``m_awvalid`` (1), ``m_awid`` (6), ``m_awaddr`` (40), ``m_awlen`` (8), ``m_awsize`` (3), ``m_awburst`` (2), ``m_awlock`` (1), ``m_awcache`` (4), ``m_awprot`` (3), ``m_awqos`` (4)
     - out
   * -
     - ``m_awready`` (1)
     - in
   * - W
     - ``m_wvalid`` (1), ``m_wdata`` (128), ``m_wstrb`` (16), ``m_wlast`` (1)
     - out
   * -
     - ``m_wready`` (1)
     - in
   * - B
     - ``m_bvalid`` (1), ``m_bid`` (6), ``m_bresp`` (2)
     - in
   * -
     - ``m_bready`` (1)
     - out
   * - AR
     - ``m_arvalid`` (1), ``m_arid`` (6), ``m_araddr`` (40), ``m_arlen`` (8), ``m_arsize`` (3), ``m_arburst`` (2), ``m_arlock`` (1), ``m_arcache`` (4), ``m_arprot`` (3), ``m_arqos`` (4)
     - out
   * -
     - ``m_arready`` (1)
     - in
   * - R
     - ``m_rvalid`` (1), ``m_rid`` (6), ``m_rdata`` (128), ``m_rresp`` (2), ``m_rlast`` (1)
     - in
   * -
     - ``m_rready`` (1)
     - out

APB
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``paddr``
     - in
     - 12
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
   * - ``pwdata``
     - in
     - 32
   * - ``pstrb``
     - in
     - 4
   * - ``pprot``
     - in
     - 3
   * - ``pready``
     - out
     - 1
   * - ``prdata``
     - out
     - 32
   * - ``pslverr``
     - out
     - 1

Address map
-----------

A byte address splits into a line offset, a bank, a set within the bank and a tag.
Consecutive lines rotate over the banks.
With B = log2(``NUM_BANKS``) and S = log2(``SETS_PER_BANK``), the bank is address bits [5+B:6] (none at one bank), the set within the bank is bits [5+B+S:6+B] and the tag is bits [39:6+B+S], so the tag is 34-B-S bits wide.
The table gives the split at 256 sets per bank.

.. list-table::
   :header-rows: 1

   * - ``NUM_BANKS``
     - Offset
     - Bank
     - Set within bank
     - Tag
     - Tag width
     - Global set index
   * - 1
     - [5:0]
     - none
     - [13:6]
     - [39:14]
     - 26
     - [13:6], 256 sets
   * - 2
     - [5:0]
     - [6]
     - [14:7]
     - [39:15]
     - 25
     - [14:6], 512 sets
   * - 4
     - [5:0]
     - [7:6]
     - [15:8]
     - [39:16]
     - 24
     - [15:6], 1,024 sets

The line address is byte address [39:6].
The global set index is {set within bank, bank}, which is the line address bits below the tag.
The monitors use it, and the tag is every line address bit above it.

Transfers on the slave ports
----------------------------

Bursts and line requests
~~~~~~~~~~~~~~~~~~~~~~~~

Every port accepts INCR, WRAP and FIXED bursts of 1 to 256 beats and sizes of 1 to 16 bytes, narrow and unaligned, as AXI4 defines them.
WRAP bursts have 2, 4, 8 or 16 beats.
An INCR burst must not cross a 4 KiB boundary. If it does, its addresses simply keep incrementing, and this is not checked.
Bursts that break other AXI4 rules (AxSIZE above 4, a WRAP of another length or an unaligned WRAP, AxBURST 3) are not allowed, and their outcome is not specified.

A burst is split into line requests, and each line request is performed as one indivisible step (see `Ordering and outcome`_).

* INCR: one line request for each 64-byte line that the burst touches, in beat order.
* WRAP: one line request for each 64-byte line that the burst touches, in the order of each line's first beat.
  A WRAP burst whose wrap window is larger than a line and whose start address is not line aligned ends in the line where it started, and those last beats belong to the first line request, so its line is looked up once.
* FIXED: one line request for every beat.

The bytes of a beat are its active byte lanes as AXI4 defines them for the beat's address and size.
A write line request writes the bytes whose WSTRB bit is set and that lie in an active lane of their beat.
A strobe set outside the active lanes is ignored.
A write line request whose strobes are all clear is still a write in every respect (lookup, allocation, dirty bit, exclusive monitor), and it changes no byte.
On R, every lane of a beat carries the line's bytes at the 16-byte aligned position of the beat's address, so lanes outside the active ones also carry cache data.

The port counts W beats from AWLEN and does not check WLAST.
It accepts W beats only for bursts whose AW it has accepted, so a master must not wait for WREADY before sending AW.

Partition ID
~~~~~~~~~~~~

AxUSER[3:0] is the partition ID of every line request of the burst.
A partition ID at or above ``NUM_PARTITIONS`` makes the burst fail without touching the cache.
A read then returns SLVERR with zero data on every beat, and a write accepts all its W beats and returns SLVERR on B.
Such a burst changes no cache line, no counter other than the error log, no monitor and no reservation.
It is logged with error type PART and the burst's start address, and it sets IRQ_STATUS.PART_ERR.
Its response keeps its place in the order within its ID.

Read responses
~~~~~~~~~~~~~~

R beats of one burst are sent in beat order, and the last has RLAST set.
The beats of one burst are never interleaved with beats of another burst on the same port.
Bursts with the same ID return in AR order, and bursts with different IDs may return in any order.
A burst may begin before all its line requests have been performed, so RVALID may drop between its beats.
Each beat carries its own RRESP (see `Responses and their causes`_).

An uncontended read hit returns its first beat 8 cycles after the AR handshake (handshake in cycle 0, first beat in cycle 8) when R is ready.

Write responses
~~~~~~~~~~~~~~~

B is sent when every line request of the burst has been performed.
A line request is performed when it is written into a cache line, merged into a miss that later installs its line, or, for a bypass write, when the downstream B for it has returned.
B responses with the same ID leave in AW order, and responses with different IDs may leave in any order.
BRESP is SLVERR when any line request of the burst failed, else EXOKAY for a successful exclusive write, else OKAY.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

The exclusive monitor holds 16 reservations, each a (port, AXI ID, line address).
It is shared by all ports and is checked and updated when a line request is performed.
A line request merged into a miss entry is checked against the monitor and updates it when it merges, even if the fill then fails.
Line requests of several banks that reach the monitor in the same cycle are all checked against it as it stood before that cycle, and they update it in bank index order.
With one exclusive access per cycle this is the plain serial rule, and the following only settles the rare cycle with several:

* A performed write clears the reservations of the line held by other pairs, and a successful exclusive write also clears its own pair's reservation, as the lower-numbered banks of the cycle left them.
* An exclusive read renews the entry that its (port, ID) held before the cycle, or the one that a lower-numbered bank gave that pair in the cycle.
  Otherwise it takes the next entry of the cycle's replacement order: free entries by index, then reservations from the one set longest ago, fixed before the cycle.
  That order skips the entries whose (port, ID) has an exclusive read in any bank in the cycle and the entries already taken in the cycle, so an entry freed by a write is not reused in the same cycle.
* Entries set in the cycle become the most recently set, in bank index order.

* An exclusive read (ARLOCK=1) whose bytes all lie in one line sets the reservation of its (port, ID) to that line, replacing that pair's previous reservation, and returns EXOKAY on every beat that has no error.
  When all 16 reservations belong to other pairs, the one set longest ago is replaced.
* An exclusive write (AWLOCK=1) whose bytes all lie in one line is performed only if its (port, ID) holds a reservation for that line when the monitor checks it.
  It then returns EXOKAY (unless the write fails) and clears its own reservation.
  Otherwise it performs nothing, changes no reservation and returns OKAY.
* Every performed write to a line, exclusive or not, clears the reservations that every other (port, ID) holds on that line.
  A bypass write clears them when its bank accepts it.
* Evictions, maintenance, preloads and scrubbing never clear a reservation.
  An exclusive write to a line that was evicted after its exclusive read therefore succeeds and allocates like any write miss.
* An exclusive access that touches more than one line is performed as a normal access, returns OKAY and neither sets nor checks a reservation.
  Its writes still clear other pairs' reservations.
* An exclusive access with a partition error fails as above and leaves the monitor alone.

Reset empties the monitor.

Responses and their causes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slave ports never return DECERR.

.. list-table::
   :header-rows: 1

   * - Cause
     - Response
     - Effect on the cache
     - Logged as
   * - partition ID at or above ``NUM_PARTITIONS``
     - SLVERR on every R beat, or on B
     - none
     - PART (8)
   * - uncorrectable data word read from the cache (including a poisoned word)
     - SLVERR on every beat with an active byte in that 64-bit word
     - the word stays poisoned
     - ECC_UNCORR_DATA (2)
   * - correctable data word
     - OKAY, corrected data
     - the line is rewritten when the bank's correction pass for reads is free (see `Data errors and poison`_)
     - ECC_CORR_DATA (1)
   * - downstream SLVERR or DECERR on a fill
     - SLVERR on every beat of that line for every read merged in the miss, and SLVERR on B of every write merged in it
     - nothing is installed and the merged writes are dropped
     - DN_FILL_ERR (6)
   * - downstream SLVERR or DECERR on the fill of a prefetch that no request merged into
     - none
     - nothing is installed
     - not logged
   * - uncorrectable tag entry in the set of a request
     - SLVERR on every beat of that line, or on B
     - the entry is invalidated and the request is not performed
     - ECC_UNCORR_TAG (4)
   * - correctable tag entry in the set of a request
     - none, one cycle later
     - the corrected entry is written back by the request's own tag write
     - ECC_CORR_TAG (3)
   * - partial-word write into a poisoned word
     - SLVERR on B
     - the bytes are merged and the word stays poisoned
     - ECC_UNCORR_DATA (2), or nothing for a write merged into a miss or a bypass write (see `Poison table`_)
   * - downstream SLVERR or DECERR on B of a bypass write
     - SLVERR on B of the port's write
     - the cache is unchanged, and memory holds whatever its error left
     - DN_WB_ERR (5)
   * - exclusive write without a reservation
     - OKAY
     - nothing performed
     - not logged
   * - exclusive access over more than one line
     - OKAY
     - performed as a normal access
     - not logged

Errors that reach no port response are listed under `Error log`_.

Cache behaviour
---------------

Lookup and allocation
~~~~~~~~~~~~~~~~~~~~~

Every lookup compares the line address with all ways of its set, whatever the partition.
A line that sits in a way outside the requester's mask still hits, and a line is never held in two ways.

A read hit returns the line.
A write hit merges the written bytes into the line and marks it dirty.
A miss allocates a miss entry for the line, and the entry fetches the line from memory unless all 64 bytes are written by the miss itself or the eviction buffer forwards it (see `Downstream master`_).
Later reads and writes to the same line merge into the entry until it installs the line.
Written bytes override the fetched bytes, and a line with any merged write is installed dirty.
A read merged into the entry sees exactly the writes ordered before it.

When the line has arrived, the entry makes a fill pass through its bank.
The fill pass chooses a victim way, writes the victim back if it is dirty, installs the line and answers every request merged into the entry.
The installed line is owned by the partition of the request that allocated the entry.

A write that misses while the active mask of its partition is empty is a bypass write.
It is sent downstream with its strobes, nothing is installed, and it is performed when its downstream B returns.

Replacement
~~~~~~~~~~~

Each set keeps a true-LRU rank per way, from 0 (most recent) to ``NUM_WAYS``-1 (oldest), always a permutation.
Touching way w with rank r sets its rank to 0 and adds one to every rank below r.

* A performed read or write hit from a port touches the hit way.
* Installing a line touches its way.
* A preload that locks a line on a hit touches its way, and a relocation touches the new way.
* A release moves the released ways to the oldest ranks and keeps the relative order of the released ways and of the others.
* Invalidation, clean, scrub, correction and failed exclusive writes leave the ranks alone.
* Reset sets the rank of way w to w.

The victim is chosen at the fill pass from the active mask M of the partition that owns the miss entry, as the mask stands when the pass reads it.
It is the lowest-indexed invalid way in M.
If every way of M is valid, it is the way in M with the highest rank whose line is not locked.
If M is empty, or every way of M in this set holds a locked line, the fill bypasses allocation.
Its read requests are answered, its merged writes are sent downstream as one write with their strobes, and nothing is installed.
Those writes are performed when their downstream B returns.

Way masks
~~~~~~~~~

Each partition has a shadow mask and an active mask.
Software writes MASK_SHADOW and then COMMIT, which copies every shadow mask to its active mask in the same cycle.
The allocation engine writes the active masks of its participants in one cycle.
When both happen in the same cycle, the engine's value wins for its participants and the shadow value is taken for every other partition.
A mask change moves no line and stalls no port.
Only victim choice follows the active mask.

Ownership and counters
~~~~~~~~~~~~~~~~~~~~~~

Every valid line has an owner partition.
The owner is the allocating partition when the line is installed and becomes the preloading partition when a preload locks it.
Hits and writes from other partitions leave the owner unchanged.

The per-partition counters count the following:

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - OCC[p]
     - valid lines owned by p, over all banks
   * - HIT[p]
     - port line requests of p whose line was in a way when they were performed
   * - MISS[p]
     - port line requests of p whose line was in no way, including requests merged into a miss entry and bypass writes
   * - WB[p]
     - dirty lines owned by p that were written back (victims, cleans and relocation victims), counted when the write-back is decided

HIT and MISS count every port line request that reaches a bank, including failed exclusive writes, and count each one once, however often it was retried.
Requests answered SLVERR for an uncorrectable tag entry count in neither.
Engine, fill, correction and scrub passes count in neither.
HIT, MISS and WB are 32-bit and wrap, and CNT_CLEAR clears them.
An event reaches its counter in time for a read whose setup phase is 2 cycles after the bank reported it.
CNT_CLEAR drops the events reported before the cycle of its access phase and keeps those reported in it or later.
An uncontended read hit is reported 5 cycles after its AR handshake.
The counters follow the serialization point by a few cycles, so software reads them after the traffic it counts has drained.
OCC is never cleared except by reset.
The valid bit and owner of an uncorrectable tag entry cannot be trusted, so when such an entry is invalidated OCC is decremented for the owner its stored bits give, only if its stored valid bit is 1 and that owner is below ``NUM_PARTITIONS``, and OCC never goes below 0.
After an uncorrectable tag error OCC can therefore differ from the lines actually held until reset.

Ordering and outcome
--------------------

A line request is performed in one indivisible step at its bank's serialization point.
A read returns the line as it stands at that point, and a write changes it there.
The order of these steps in a bank is the order of the cache for every line, for the exclusive monitor, the monitors and the counters.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - two ports on one line
     - Performed one after the other in serialization order.
       The order between ports is free, so a model must accept either order for requests in flight at the same time.
       A read returns the whole line either before or after a concurrent write, never a mix within one line request.
   * - one port, two requests to one bank
     - Performed in the order in which they enter the port's queue for that bank.
       Reads enter in AR order and writes in AW order, a write when all its beats for that line have arrived.
       The order between a read and a write of one port that are in flight at the same time is free.
       A master that needs a read to see its write waits for the write's B.
   * - one burst over several lines
     - Each line request is indivisible, but the burst is not.
       Another port's write can fall between two line requests of one burst.
   * - read and write on one line
     - The read returns every write performed before it and none after it.
       A write to a line whose miss entry already holds a read waits until the line is installed, so the merged read never sees it.
   * - request and a fill in flight for its line
     - The request merges into the miss entry or waits for the fill pass.
       It never allocates a second entry, and the line is never installed twice.
   * - request and an eviction of its line
     - A request performed after the evicting pass misses and reads the line back through the eviction buffer or from memory after the write-back.
       It never sees older data.
   * - request and maintenance of its line
     - Ordered by the serialization point.
       A maintenance request that meets a miss entry in flight for its line waits until the line is installed, so it acts on the installed line.
   * - two exclusive pairs on one line
     - The first exclusive write performed succeeds and clears the other pair's reservation, so the second fails with OKAY.
   * - mask commit and a fill in flight
     - The victim is chosen with the active mask read at the fill pass.
       A commit before the pass governs it, even if the miss was allocated under the old mask.
       Lines already installed stay in their ways.
   * - preload and a miss in flight for its line
     - The preload request waits until the miss has installed the line, then locks, relocates or fails by the rules of `Lock and preload`_.
       It never merges into the miss.
   * - miss and a locked line
     - A locked line is looked up like any other and hits.
       A fill never chooses a locked line as victim.
   * - release sweep and misses to the same sets
     - Each set is released in one pass, ordered with the fill passes of the set.
       A fill before the release pass sees the lines locked, and a fill after it may evict them.
   * - write-back and a later fill of the same line
     - Memory is read only after every older partial write of the line has its B, so the fill returns the written data (see `Downstream master`_).
   * - request waiting for a miss whose fill fails
     - A request that waits for a miss entry instead of merging into it (a write behind a read miss, a maintenance request, a preload) is performed after the entry is freed, and finds the line absent.
       A write then misses and sends a fill of its own, maintenance of the line has nothing to do, and a preload fetches the line as its own miss.
       Only the requests merged into the entry are answered SLVERR (see `Responses and their causes`_).
   * - data correction or scrub pass and a port request
     - The pass is performed at the serialization point like a line request.
       It rewrites the line as it stands there, so a write performed before the pass is kept and one performed after it changes the corrected line.

Fairness and progress
---------------------

A line request refused because its bank has no free MSHR, because its partition holds its quota of MSHRs in that bank, or because the eviction buffer has no entry for it, waits in the bank's order for that resource.
The order is by the time of the first such refusal of its source, and a source keeps its place when its wait changes from one of these resources to another.
While a source waits, a freed MSHR, quota unit or buffer entry is given to the source that has waited longest for it, and to no source that arrives later.
A source that waits for an MSHR competes for MSHRs with the first waiter for a quota whose quota is free, by age.
Quota orders are kept per partition, so a partition at its quota never holds another partition's misses, except those behind its own in one port's queue for the bank.
A source that waits for a miss entry of its own line (a merge into a full target list, a write to a line with a read in flight) keeps its place but holds no resource meanwhile.
The sources of a bank are the five ports and the engine input, and for the eviction buffer also the bank's fill passes.
The banks whose order has a first waiter for the buffer own it in turn, in bank order, and the owner keeps the last free entry until that first waiter has been decided.

Order bounds
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Resource
     - Units given to other sources while a source waits
   * - MSHR or quota unit
     - at most 5 (one per source that waited longer), then the next unit freed goes to it
   * - eviction buffer entry
     - at most 2 x 7 x ``NUM_BANKS`` - 1 entries taken when they were the last free one (55 at 4 banks, 27 at 2 banks)

Burst bound
~~~~~~~~~~~

A burst is answered within LINE + L x UNIT cycles of its port in which its master does not hold the port up (RVALID or BVALID held against a low ready, or W beats owed with WVALID low).
L counts the line requests of the burst and of every read and write burst of its port still open when it was accepted.
The bound holds whatever the arbitration between the sources does, because it rests only on the orders above and on the weighted round-robin round.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Term
     - Value
     - Reason
   * - M
     - the longest memory answer, from ARVALID or AWVALID to the last R beat or the B
     - the memory's own time
   * - W
     - the sum of the six round-robin weights, a weight of 0 counting 1
     - the grants other sources can take in one round
   * - ROUND
     - 4 (W + ``MSHRS_PER_BANK`` + 2)
     - a round of the arbiter, each grant holding stage A at most 4 cycles
   * - TRIP
     - ROUND + 8
     - from a unit free for the first waiter to its request decided at D
   * - EBF
     - 16 x 4 + M + 8
     - the buffer writes out the entries ahead of one, gets its answer and completes its targets
   * - TENURE
     - EBF + 2 TRIP
     - one bank's ownership of the buffer
   * - EB_WAIT
     - 7 x ``NUM_BANKS`` x TENURE
     - a waiter for a buffer entry, behind at most 6 sources of its bank, each served in one ownership of the bank
   * - FILL
     - ``MSHRS_PER_BANK`` (EB_WAIT + TRIP)
     - an MSHR's fill pass, offered round robin, each pass ahead possibly waiting for an entry
   * - MISS
     - 2 M + ``NUM_BANKS`` x ``MSHRS_PER_BANK`` + FILL + 8 + TRIP
     - an MSHR from its allocation to its release
   * - ALLOC_WAIT
     - 12 (MISS + TRIP)
     - a waiter for an MSHR or a quota unit, behind at most 5 sources, each served after at most two frees
   * - UNIT
     - 2 TRIP + the larger of ALLOC_WAIT and EB_WAIT + 2 MISS + 4
     - one line request: its trip, its wait for a resource, one wait for a miss of its line, its own miss and its beats
   * - LINE
     - 8 + ROUND
     - the hit latency and one round

At the default build with every weight 1 and M = 60 cycles, UNIT is 2,161,380 cycles and a burst of one line alone at its port is given 2,161,484 cycles (22.5 ms at 96 MHz).
At the proof build the same settings give 197,964 cycles.
The bound multiplies worst cases that the hardware overlaps, and the order bounds above are the tighter statement.

The bound assumes that the partition's way mask and quota do not change while its line request waits.
A commit that turns a waiting write into a bypass write or back moves it between the orders with its age, and adds one wait of the new kind.
A commit that makes a waiting preload choose its relocation way again adds one buffer entry to its bank's ownership.
A quota lowered below the MSHRs its partition holds adds up to ``MSHRS_PER_BANK`` x MISS.
A wait for a miss of the request's own line is counted once, and can repeat only if other sources bring the same line in and out again during it.

Prefetching
-----------

A stride prefetcher watches the line requests of every port and fetches lines that a stream is about to read into the partition's own ways.
A prefetch is a line read with no target and no response.
It only takes arbitration slots and miss entries that nothing else needs, so it never changes a response, the data returned or the order of any port request.
Each partition has its own prefetch level, which its PF_CFG range bounds and which a throttle moves by one step at each epoch end according to how useful its prefetches were.
PF_CFG resets with a maximum level of 0, so prefetching is off until software enables it for a partition.

Training
~~~~~~~~

Each port has a stream table of ``PF_STREAMS`` entries.
A line request of the port trains the table when the port pushes it into a bank queue, if it is a read or a write, it is not exclusive, its burst is not FIXED and PF_CTRL.ENABLE is 1.
When a port pushes a read and a write in the same cycle, only the read trains.
Requests with a partition error reach no bank queue and never train.
The table trains in the order of the pushes, a few cycles after them.

A line address splits into a 4 KiB page (line address bits 33:6) and a line index in the page (bits 5:0).
An entry holds a page, a partition, the last line index, a stride in lines (0 for none yet, else -63 to 63), a confidence from 0 to 3, and the furthest line index already sent.
A training access with page P, index i and partition q is applied as follows:

* If an entry holds page P and partition q, the access matches it, and d = i - last.
  If d is 0, nothing changes.
  If d equals the stride, the confidence rises by one, up to 3.
  Otherwise the stride becomes d, the confidence 0, and the furthest index i.
  In every case the last index becomes i.
* Otherwise, if an entry of partition q with a nonzero stride expects this line next (its page x 64 + last + stride equals the access's line address, so its stream has run off its page), the access takes over that entry.
  The entry moves to page P with its stride, its confidence rises by one, up to 3, and the last and furthest indexes become i.
  When several entries qualify, the lowest-indexed one is taken.
* Otherwise the access replaces the lowest-indexed invalid entry, or else the least recently trained one.
  The new entry holds P, q, last and furthest i, stride 0 and confidence 0.

Every training access makes its entry the most recently trained.
An access whose entry has a confidence of 2 or more after it is applied is a trigger of partition q.

Lines sent
~~~~~~~~~~

The level L of the trigger's partition sets its distance D and degree G.

.. list-table::
   :header-rows: 1

   * - Level
     - Distance D (strides ahead)
     - Degree G (lines per trigger)
   * - 0
     - prefetching off
     - 0
   * - 1
     - 2
     - 1
   * - 2
     - 4
     - 1
   * - 3
     - 8
     - 2
   * - 4
     - 16
     - 4

With stride s and index i, the trigger's limit is i + s x (D + G - 1), and its base is the furthest index if that lies beyond i in the direction of s, else i.
The trigger sends the lines of its page at base + s, base + 2s and so on, up to G lines, none beyond the limit and none outside the page, because physical pages are not contiguous.
A new stream therefore catches up with its distance over a few triggers instead of leaving a gap.
A stream that runs off its page continues on the next page through the takeover above, so a long stream trains once.
A trigger at level 0 sends nothing.

Each port sends one line per cycle at most, into a candidate buffer of 2 lines, and the furthest index of the entry moves to each line as it is sent.
A trigger at a level above 0 replaces the lines still owed by the port's previous trigger, and any training of the entry that owes lines ends them.
A line owed waits while the candidate buffer is full.
The candidate buffers of the five ports are served round robin into a prefetch queue per bank, one line per bank and cycle.
A candidate whose bank queue holds 4 prefetches, or whose line is one of the last 8 lines that entered that queue, is dropped.
Each bank queue offers its oldest prefetch to the bank.

A prefetch keeps the partition of its trigger.

In the bank
~~~~~~~~~~~

The bank takes a prefetch only in a cycle in which no port queue, engine input, fill pass or correction pass of the bank is eligible.
A prefetch is never retried and never waits in an order.
At the serialization point it is dropped, with no change to any array, rank, monitor or counter, when any of these holds:

* its line is in a way of its set, whatever the owner;
* a miss entry or an eviction buffer entry holds its line;
* a request would be refused there for any reason (see `Fairness and progress`_), or the set is held by an earlier operation;
* the active mask of its partition has no way in the set that is invalid or holds an unlocked line;
* a source waits in the bank's order for a miss entry, or the bank has PF_CTRL.RESERVE or fewer free miss entries;
* its partition holds its MSHR quota in the bank, a source waits in the partition's quota order, or the partition holds PF_CFG.MSHR_MAX prefetch miss entries in the bank.

The PF_CTRL.RESERVE floor and the PF_CFG.MSHR_MAX limit are tested one entry tighter whenever the request ahead of the prefetch could allocate a miss entry in the cycle before, while the quota and the waiters are tested as they stand.
The bank therefore never lets a prefetch take the last PF_CTRL.RESERVE free entries or a partition's entry beyond PF_CFG.MSHR_MAX, and it may drop a prefetch that would have fitted.
A prefetch that meets a tag error is dropped, and the set is corrected as for any request (see `Tag errors`_).

Otherwise the prefetch allocates a miss entry with no target, which counts in PF_ISSUED of its partition.
It counts toward the partition's quota, and it fetches the line from memory like any miss.

Prefetch miss entries and fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A port read or write that meets a prefetch miss entry merges into it by the rules of any miss entry (see `Lookup and allocation`_), and the entry becomes a demand entry.
The first merge counts as one useful prefetch of the entry's partition, and the entry then installs, answers and fails exactly as a miss of that partition would.

The fill pass of an entry that is still a prefetch chooses its victim in the active mask of its partition by the rule of `Replacement`_, writes a dirty victim back and installs the line owned by its partition.
The line takes the oldest rank of the set instead of the newest, and its prefetched flag is set.
When the mask has no way that is invalid or unlocked at the fill pass, nothing is installed and the entry is freed.

When the fill of an entry that is still a prefetch ends in a downstream error, the entry is freed at once.
Nothing is installed, nothing is logged and no interrupt is raised, because no request asked for the line.
From the cycle in which the entry is freed, a lookup no longer finds it, so a later request misses and fetches the line itself.
A request that merged before that cycle made the entry a demand entry, which fails with SLVERR and logs DN_FILL_ERR as any failed fill does.
Poisoned words of a prefetch fill are installed poisoned, as in any fill (see `Poison table`_).

Prefetched flag
~~~~~~~~~~~~~~~

Every line has a prefetched flag.
A prefetch fill installs its line with the flag set, and every other install clears it.
A performed read or write hit from a port on a flagged line clears the flag and counts as one useful prefetch of the line's owner, and the hit touches the line as usual.
Engine requests, scrub and correction passes and failed exclusive writes neither use nor change the flag.

What a prefetch never does
~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefetch never answers a port, never delays a port, engine, fill or correction request in the arbiter, never waits, and never takes a miss entry or quota unit while a source waits for one.
It never updates the utility monitors, never counts in HIT or MISS, never sets or clears a reservation, and installs only into a way of its own partition's active mask.
Its line counts in OCC of its partition once installed, and a dirty victim of its fill counts in WB of the victim's owner.
HIT and MISS count demand requests only, so a demand request that merges into a prefetch miss entry counts as a miss and one that hits a prefetched line as a hit.

Throttle
~~~~~~~~

Each partition has a level from 0 to 4.
During each epoch of the monitors' timer (see `Counters and epochs`_) the throttle counts per partition its triggers, whether or not the level let them send, up to 16, and its prefetches issued and its useful prefetches, each saturating at 2^24 - 1.
At each epoch end the level L of each partition moves by at most one step, by the first of these rules that applies, with T triggers, I issued and U useful in the epoch and the thresholds HIGH and LOW of PF_CTRL:

#. At L = 0, the level rises to 1 when T >= 16, and stays otherwise.
#. The level falls by one when T < 16 or U x 16 < I x LOW.
#. The level rises by one, up to 4, when I >= 16 and U x 16 >= I x HIGH.
#. Otherwise it stays.

The level is then held within [MIN_LEVEL, MAX_LEVEL] of the partition's PF_CFG, and the epoch counts restart from zero.
A write to PF_CFG moves a level outside its new range to the nearest end of the range at once, and a MIN_LEVEL above MAX_LEVEL acts as MAX_LEVEL.
Events in the cycle of the epoch end count in the new epoch.
A random, non-stride access pattern triggers rarely, so its level falls by one in each epoch to its minimum, and a stride stream whose prefetches are used rises by one in each epoch to its maximum.

Prefetch counters
~~~~~~~~~~~~~~~~~

PF_ISSUED[p] counts the prefetches of p that allocated a miss entry, and PF_USEFUL[p] the demand merges into p's prefetch entries and the demand hits on prefetched lines owned by p.
Both are 32-bit, wrap, and are cleared by CNT_CLEAR with the timing of HIT, MISS and WB.
Counted from reset, the sum of PF_USEFUL over all partitions never exceeds the sum of PF_ISSUED, because each prefetch is used at most once. One partition's PF_USEFUL can exceed its PF_ISSUED when a preload made it the owner of a prefetched line, and after a CNT_CLEAR by the prefetches issued before the clear and used after it.

Meetings with a prefetch
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - prefetch and a port read of its line
     - The first to reach the serialization point decides.
       A read first misses as usual and the prefetch is then dropped on its miss entry.
       A prefetch first allocates, and the read merges into it and is answered at the fill pass, or hits the prefetched line after the install.
   * - prefetch and a partial or full write of its line
     - As for a read. A write merges by strobe into the prefetch entry, which then installs the line dirty.
   * - prefetch and an exclusive pair
     - The exclusive read merges or hits as any read and sets its reservation.
       The prefetch and its install leave the monitor alone, so the exclusive write succeeds if no other write came between.
   * - prefetch and a preload of its line
     - The preload waits until the prefetch entry has installed the line, as for any miss in flight, then locks it by the rules of `Lock and preload`_.
       The line stays flagged until a port hits it.
       If the prefetch fill fails, the preload fetches the line as its own miss.
   * - prefetch fill and a release sweep of its set
     - Ordered by the serialization point like any fill pass.
   * - prefetch and maintenance of its line, set or partition
     - A prefetch entry is a miss entry for every maintenance rule, so maintenance of its line waits until the line is installed or the entry is freed.
       A prefetch dropped or allocated before the maintenance pass changes nothing the pass would see.
   * - mask commit during a prefetch fill
     - The victim is chosen with the active mask at the fill pass, as for any fill.
       A mask with no invalid or unlocked way in the set at the pass means no install.
   * - prefetch of a partition whose mask is empty or fully locked in the set
     - Dropped at the serialization point.
   * - prefetch and a scrub or correction pass
     - Ordered by the serialization point. The passes leave the prefetched flag alone.
   * - failed prefetch fill and a port request of its line
     - A request that merged before the entry was freed is answered SLVERR and the error is logged.
       A request that reaches the serialization point in the cycle the entry is freed or later misses and fetches the line itself.
   * - two prefetches of one line
     - The second is dropped on the first one's miss entry, or on the line once installed, or earlier by the bank queue's filter.

Reset and prefetching
~~~~~~~~~~~~~~~~~~~~~

Reset empties the stream tables, the candidate buffers, the bank queues and their filters, drops prefetch miss entries with every other miss entry, sets every level and every counter to 0, and restores PF_CTRL and PF_CFG.

Progress with prefetching
~~~~~~~~~~~~~~~~~~~~~~~~~

The orders and the bound of `Fairness and progress`_ hold unchanged with prefetching on.
A prefetch is granted only in a cycle in which no source of the bank is eligible and never holds D, so it adds no grant to a round. It holds C for one cycle only for the inline correction of a single tag error, as every request does.
It never takes a miss entry or quota unit while a source waits for one, so every order bound keeps its value.
A prefetch miss entry counts as one of the ``MSHRS_PER_BANK`` entries in MISS and FILL, and its fill pass is one of the bank's fill passes, including its wait for an eviction buffer entry.

Downstream master
-----------------

Burst shape and IDs
~~~~~~~~~~~~~~~~~~~

Every master burst moves one whole 64-byte line: AxBURST INCR, AxLEN 3, AxSIZE 4, with a line-aligned address.
AxCACHE is 4'b0011, AxPROT 0, AxQOS 0 and AxLOCK 0.
Fills use ARID[5:4] = bank and ARID[3:0] = miss entry index.
Write-backs, cleans and bypass writes use AWID[5:4] = 0 and AWID[3:0] = the eviction buffer entry index.
Each ID is used by at most one outstanding transaction, so the memory may return R and B in any order and may interleave R beats of different IDs.
A write-back of a whole line has all 64 strobes set except the words that are poisoned.
A bypass write carries the strobes of its merged writes.
A write may be sent with all strobes clear.
The master does not order AW against W beyond AXI4, so the memory must accept W before AW.
After INIT_DONE, ``m_rready`` and ``m_bready`` are always 1.
A fill that receives SLVERR or DECERR on any beat fails as a whole, and EXOKAY from memory is taken as OKAY.

Order of fills and write-backs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The eviction buffer holds lines on their way to memory.
An entry is made for every dirty victim, every clean of a dirty line and every bypass write.
It is full when all 64 strobes are set, otherwise partial.

* Two writes to one line are never outstanding downstream at once, and entries for one line are sent in the order they were made.
* A miss looks only at the newest entry for its line.
  If that entry is full, its data is forwarded into the miss and no fill is sent.
  If it is partial, the fill is sent after that entry's B has returned, and so after the B of every older entry of the line.
  With no entry for the line, the fill is sent at once.
* An entry leaves the buffer when its B has returned and no miss still waits to read it.
* A write whose B returns SLVERR or DECERR is not sent again. Its entry leaves as after OKAY, DN_WB_ERR is logged, and memory holds whatever its error left, so the data of a failed write-back or clean is lost. A miss forwarded from the entry, before or after that B, still takes the entry's data.
* A line forwarded from the buffer is installed clean unless a write merged into the miss.

Two examples follow from these rules.
A full victim entry X1 is waiting for its B when a bypass write makes a partial entry X2 of the same line.
A read of X then waits for X2's B and reads memory, so it sees the bypass bytes.
If the line is fetched, written and evicted again before X1's B, the newer full entry is forwarded, never the older one.

Poison table
~~~~~~~~~~~~

Memory carries no poison, so the master keeps a table of 8 entries, each a line address and a mask of its eight 64-bit words.

* A write-back that carries a poisoned word goes out with that word's strobes clear, and the word is added to the line's entry (a new entry is made if the line has none).
* A fill of a line with an entry installs each marked word as poisoned.
  Every later read of such a word returns SLVERR.
  A read answered from the fill itself also returns SLVERR for the marked word, and logs nothing, because the word is not read out of the cache.
  In the same way, a write merged into the miss that sets some but not all bytes of a marked word is answered SLVERR and logs nothing.
  Merged writes act in the order they were merged, so a write of all 8 bytes of the word makes it good for the writes merged after it, and a word that no single write covers stays poisoned.
* Both kinds of bypass write follow one rule: the bypass write of a fill pass that installs nothing, and a write that goes downstream directly because its partition's mask is empty and no miss entry holds the line.
  A marked word of which the bypass write sets some but not all eight bytes leaves with its strobes clear and keeps its mark, and the port's write is answered SLVERR when the bypass write's B returns.
  A marked word that the bypass write does not touch leaves with its strobes clear and keeps its mark, and is no reason for SLVERR.
  Nothing is logged for it.
  For a fill pass, the writes answered SLVERR are those named by the order of merging above.
* A downstream write that sets all eight strobes of a marked word clears the mark, and an entry with no marks left is freed.
  A write that sets only some of the strobes leaves the mark.
* When a new entry is needed and the table is full, the write-back still goes out with the poisoned strobes clear, POISON_FULL is logged and IRQ_STATUS.FATAL is set.
  A later fill of that line then returns the old memory content as good data.

The table is updated, and checked against the write's strobes, when the write is sent, and it is read when fill data arrives.
ERR_CLEAR leaves it alone, and reset empties it.

Utility monitors
----------------

Sampled sets
~~~~~~~~~~~~

A set is sampled when its set-within-bank index is a multiple of ``NUM_BANKS`` x ``SETS_PER_BANK`` / ``UMON_SAMPLED_SETS``, in every bank.
When ``NUM_BANKS`` x ``SETS_PER_BANK`` is below ``UMON_SAMPLED_SETS``, every set of the block is sampled.
The table gives the step at 256 sets per bank.

.. list-table::
   :header-rows: 1

   * - ``NUM_BANKS``
     - ``UMON_SAMPLED_SETS``
     - Set-within-bank step
     - Sampled sets per bank
   * - 4
     - 16, 32, 64
     - 64, 32, 16
     - 4, 8, 16
   * - 2
     - 16, 32, 64
     - 32, 16, 8
     - 8, 16, 32
   * - 1
     - 16, 32, 64
     - 16, 8, 4
     - 16, 32, 64

Partial tag
~~~~~~~~~~~

The monitors hold a 16-bit partial tag.
Let T be the tag of the line, that is the line address bits above the global set index, of width TW = 34-B-S (24, 25 or 26 at 256 sets per bank, 31 at the 2-bank, 4-set build).
T is cut into 16-bit chunks from bit 0 upward, the last chunk is zero-extended to 16 bits, and the chunks are XORed:

.. code-block:: text

   ptag = XOR over i = 0 .. ceil(TW/16)-1 of zext16( T[min(16*i+15, TW-1) : 16*i] )

For every build this is ``ptag = T[15:0] ^ zext16(T[TW-1:16])``.

.. list-table::
   :header-rows: 1

   * - Byte address
     - ``NUM_BANKS``
     - T
     - ptag
   * - 0x12_3456_7890
     - 4
     - 0x123456
     - 0x3444
   * - 0x12_3456_7890
     - 2
     - 0x2468AC
     - 0x6888
   * - 0x12_3456_7890
     - 1
     - 0x48D159
     - 0xD111
   * - 0xFF_FFFF_FFC0
     - 4
     - 0xFFFFFF
     - 0xFF00

Directory update
~~~~~~~~~~~~~~~~

Each of the 8 slots is bound by UMON_BIND[s] to one partition.
For each slot and sampled set the monitor keeps a directory of 16 entries (partial tag, valid) with true-LRU ranks 0 to 15, whatever ``NUM_WAYS`` is.
After reset every entry is invalid and entry i has rank i.

Every port line request that counts in HIT or MISS, whose set is sampled and whose partition is bound to an enabled slot, updates that slot's directory once, in serialization order.
A slot that is disabled, or bound to a partition at or above ``NUM_PARTITIONS``, sees no update.
When several enabled slots are bound to the same partition, only the lowest-numbered of them is updated, and the others keep their directories and counters unchanged.
The binding is read a few cycles after the serialization point, so a UMON_BIND write changes the slots that see a request only when no request of the partitions involved is in flight.

* When a valid entry holds the request's partial tag at rank k, counter C(k+1) is incremented and the entry is touched (rank 0, lower ranks plus one).
* Otherwise the miss counter is incremented and the partial tag replaces the entry of rank 15, which is then touched.

Invalid entries always hold the highest ranks, so they are used before any valid entry is replaced.
The directory outcome is independent of the cache's own hit or miss.

Counters and epochs
~~~~~~~~~~~~~~~~~~~

Each slot has 17 counters of 24 bits: C1 to C16 and the miss counter, readable as UMON_CNT[s][0..16].
They saturate at 0xFFFFFF.
An epoch lasts max(EPOCH_LEN, 65536) cycles, counted from INIT_DONE.
Writing EPOCH_LEN does not restart the running epoch.
The timer sees a new length two cycles after the register takes it, so if the running count already exceeds the new length, the epoch ends in the third cycle after the write's access phase.
The epoch end is the last cycle of the epoch.
At the end of every epoch each counter is copied to the allocation engine and then halved (shifted right by one) in the same cycle.
An event in that same cycle is applied to the halved value.
A write to UMON_BIND[s] clears that slot's counters and leaves its directory as it is, even when all its strobes are clear.
An event for that slot in the cycle of the clear is lost.

A request reaches its counter 8 cycles after its serialization point, so it counts in the epoch in which that update falls, and a request performed up to 8 cycles before a UMON_BIND write can still be counted after the clear.
The first epoch starts in the first cycle in which INIT_DONE is 1.

Allocation engine
-----------------

The engine runs at every epoch end while CTRL.AUTO_ALLOC_EN is 1.
It works on a snapshot taken at the epoch end: the copied counters, the active masks, ALLOC_POOL, ALLOC_PIN, UMON_BIND and PART_CFG.
STATUS.ALLOC_BUSY is 1 from the epoch end until the engine commits or gives up, about 300 cycles, and the ports are never stalled.

Participants and starting counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A participant is an enabled slot whose partition q is below ``NUM_PARTITIONS`` and has PART_CFG[q].AUTO set.
When several enabled slots hold the same partition, only the lowest-numbered one takes part.
Participants are taken in slot order wherever an order is needed.
With no participant, the engine does nothing, and IRQ_STATUS.EPOCH is set as when CTRL.AUTO_ALLOC_EN is 0 (see `Interrupts`_).

* The pool P is ALLOC_POOL limited to the low ``NUM_WAYS`` bits, and the pinned set is ALLOC_PIN within P.
* The current ways of participant q are cur(q) = MASK_ACTIVE[q] within P.
* Each pinned way goes to the first participant (in slot order) whose cur holds it.
  A pinned way held by no participant leaves the pool for this epoch and stays in no participant's mask.
* N is the number of pool ways left, and pin(q) the number of pinned ways given to q.
* Each participant starts with a(q) = max(PART_CFG[q].MIN_WAYS, pin(q)).
* If the sum of a(q) exceeds N, the engine changes no mask, sets STATUS.ALLOC_ERR and IRQ_STATUS.EPOCH and stops.
  ALLOC_ERR stays set until an epoch's allocation commits.

Way counts
~~~~~~~~~~

Let R be N minus the sum of a(q), and C_q(k) participant q's copied counter Ck.
While R is above zero the engine repeats the following:

1. For every participant q and every extent j from 1 to R, S(q, j) = C_q(a(q)+1) + ... + C_q(a(q)+j), where C_q(k) is 0 for k above 16.
   The utility of j is S(q, j) / j.
2. Each participant's best extent is the j with the largest utility, the smaller j on a tie.
   Utilities are compared by cross-multiplication: S(q, j) / j is larger than S(q, j') / j' exactly when S(q, j) x j' > S(q, j') x j.
3. The winner is the participant whose best utility is largest (compared the same way), the lower slot on a tie.
   If its utility is above zero, it gains its best extent j, and R drops by j.
4. If every best utility is zero, the remaining R ways are handed out one at a time in slot order, starting again at the first participant after the last, and the loop ends.

Way assignment
~~~~~~~~~~~~~~

Every way of the pool goes to exactly one participant, in three steps:

1. Pinned ways go to their owners as above.
2. In slot order, each participant keeps the ways of its cur(q) that no one has claimed, lowest index first, until it holds a(q) ways.
3. In slot order, each participant takes unclaimed pool ways, lowest index first, until it holds a(q) ways.

The new active mask of participant q is its old mask outside P together with the ways assigned to it.
All new masks are committed in one cycle, then ALLOC_ERR is cleared and IRQ_STATUS.EPOCH is set.
The masks of partitions that do not take part are not changed, even where they overlap the pool.
MASK_SHADOW is not changed.

For example, participants in slots 0 and 1 both start with mask 0xFFFF, the pool is 0xFFFF, no way is pinned, and the counts come out as 8 and 8.
Slot 0 keeps ways 0 to 7, slot 1 keeps ways 8 to 15, and the masks become 0x00FF and 0xFF00.

Lock and preload
----------------

The lock engine takes one command at a time through LOCK_CMD.
A PRELOAD or RELEASE written while LOCK_STATUS.BUSY is 1 is ignored.
A write with CMD 0 is ignored.
A command naming a partition at or above ``NUM_PARTITIONS`` completes at once without effect.
LOCK_STATUS.DONE and IRQ_STATUS.LOCK_DONE are set when a command completes.
DONE is cleared when a PRELOAD or RELEASE starts.
DONE rises, and BUSY falls, at least 3 cycles after the last line has been acted on, once no write-back of a clean is waiting for its B.
BUSY falls in the cycle in which DONE rises, 2 cycles after the last line or set of the command has its result.
A command written before INIT_DONE is held with BUSY set and starts when INIT_DONE rises, and every later command until then is ignored.

PRELOAD(q) works on every line from LOCK_START/64 to LOCK_END/64 inclusive (none when the end is below the start), one request per line.
In each bank its lines are requested in ascending address order.
LOCK_START and LOCK_END are read when a command starts, which is when INIT_DONE rises for a command held during the reset sweep, so a write to them while a command runs applies to the next command.
LOCK_FAIL_CNT is cleared when a PRELOAD starts and counts each line that could not be locked (saturating at 0xFFFFFFFF).
It holds the command's final count from the cycle in which DONE rises.
For each line:

* If the line is locked and owned by another partition, it is left alone and counts as a failure.
* On a hit in a way of q's active mask, the line is locked and q becomes its owner.
* On a hit in another way, the line moves to q's victim way in the same set, chosen by the replacement rule with q's active mask.
  The line keeps its data and dirty bit, is locked and owned by q, and the old way becomes invalid in the same step, so two copies never exist.
  A dirty line in the victim way is written back first.
* On a miss, the line is fetched like a read miss of q without a port request and installed locked and owned by q at its fill pass.
* When q's mask has no way in the set that is invalid or unlocked, the line is not locked and counts as a failure (for a miss, at its fill pass, which then bypasses).
* A preload request that finds a miss entry in flight for its line waits until that line is installed, then follows the rules above.
* A preload whose fill receives a downstream error installs nothing and counts as a failure.

The mask used is q's active mask as it stands when the preload request is performed.
A relocated line keeps its data word by word: correctable words are written corrected, uncorrectable words stay poisoned, and the move logs no data error.

A port request that misses on a line the preload is fetching merges into the preload's miss entry and is answered at its fill pass.

RELEASE(q) visits every set of every bank once.
In each set it clears the lock bit of every line locked and owned by q and moves those ways to the oldest ranks as described under `Replacement`_.
The lines stay valid, dirty as they were, and owned by q.

SUSPEND(q) leaves every locked line locked.
If a PRELOAD or RELEASE of q is running, it stops after the line or set in progress and the command completes.
Otherwise it completes at once without effect.
SUSPEND is accepted while the engine is busy.
A SUSPEND of a partition that is not running completes at once without effect, even while another command runs, so DONE and BUSY can both read 1.
Up to 4 line or set requests per bank that were already queued when the SUSPEND arrived are still performed.

A locked line is read and written like any other line.
Only victim choice, maintenance and release treat it differently.

Maintenance
-----------

The maintenance engine takes one command at a time through MAINT_CMD, with OP and SCOPE.
A command written while MAINT_STATUS.BUSY is 1, or with OP 0 or SCOPE 3, is ignored.

.. list-table::
   :header-rows: 1

   * - OP
     - Effect on a valid line
   * - CLEAN
     - a dirty line is written back and becomes clean, and it stays valid and locked as it was
   * - INVALIDATE
     - the line becomes invalid and unlocked, and dirty data is dropped without a write-back
   * - CLEAN_INVALIDATE
     - a dirty line is written back, then the line becomes invalid and unlocked

.. list-table::
   :header-rows: 1

   * - SCOPE
     - Lines acted on
   * - RANGE
     - every line from MAINT_START/64 to MAINT_END/64 inclusive that is present (none when the end is below the start)
   * - SET_WAY
     - the line in way WAY of set SET of bank BANK, or nothing when BANK, SET or WAY is outside the build
   * - PARTITION
     - every valid line owned by PARTITION, or nothing for a partition at or above ``NUM_PARTITIONS``

Range and partition operations run in all banks at once.
A partition operation visits every way of every set, so it takes ``SETS_PER_BANK`` x ``NUM_WAYS`` engine requests in each bank.
A range request whose line has a miss entry in flight waits until the line is installed and then acts on it, or finds the line absent when the fill fails.
MAINT_START and MAINT_END are read when a command starts, which is when INIT_DONE rises for a command held during the reset sweep, so a write to them while a command runs applies to the next command.
MAINT_STATUS.DONE and IRQ_STATUS.MAINT_DONE are set when every line has been acted on and every write-back that the command made has its B, so cleaned data is in memory when DONE is seen.
DONE is cleared when the next command starts.

Error correction and scrubbing
------------------------------

Codes
~~~~~

Every 64-bit data word has 8 check bits, and every tag entry has 7.
A tag entry holds the tag, valid, dirty and lock bits and the 4-bit owner, 41-B-S bits (31 at the default build, 38 at the 2-bank, 4-set build).
Both codes are Hsiao SECDED codes: a single flipped bit is corrected, and two flipped bits are detected.

* Data column i (0 to 63) is the i-th 3-of-8 vector in lexicographic order of its bit positions (56 vectors), followed by the eight 5-of-8 vectors with bits k to k+4 modulo 8, k = 0 to 7.
* Tag columns are the 3-of-7 vectors in lexicographic order, leaving out {0,1,2}, {0,3,4}, {1,3,5} and {2,4,6}, then those four, then the 5-of-7 vectors (complements of the 2-of-7 vectors in lexicographic order), then the all-ones vector.
* Check bit r is the XOR of the data bits whose column has bit r set.
* A poisoned word is stored with its correct check bits XORed with 8'b0000_0011, which always decodes as uncorrectable.

Tag errors
~~~~~~~~~~

A request whose set holds a tag entry with a single-bit error is corrected in flight, takes one cycle longer and continues with the corrected set.
The tag write that the request makes when it is performed also writes the corrected entry back.
A stuck bit therefore costs one cycle on each access that reads its set from the array (an access right behind a tag write of the set takes the written row and sees no error), and it never blocks the set.
An uncorrectable tag entry is invalidated when a request meets it, and that request is answered SLVERR without being performed.
A fill or engine pass that meets one invalidates it and goes on with that way invalid.

Data errors and poison
~~~~~~~~~~~~~~~~~~~~~~

Data is checked when it is read out of the cache for a response, a write-back, a partial-word write or a scrub.
A correctable word is corrected on its way out.
A partial-word write stores every correctable word of its line corrected.
Each bank keeps two waiting correction passes, one for port reads and one for the scrubber, and rewrites the line of each in turn.
A port read that finds a correctable word while the read pass is taken by another line leaves the word as it is, and a later read or scrub of the word asks again.
Every correctable word that a scrub request finds is rewritten (see `Scrubbing`_).
An uncorrectable word stays poisoned in the cache: it answers SLVERR on every read, a partial-word write into it keeps it poisoned, and a write of all its 8 bytes makes it good again.
A poisoned word is never written to memory as good data (see `Poison table`_).

Scrubbing
~~~~~~~~~

While CTRL.SCRUB_EN is 1, the scrubber sends one request into every bank every SCRUB_INTERVAL cycles (0 acts as 1).
Each request checks the tag set and, if the way is valid, the data of one (set, way), way index fastest, so one patrol takes ``SETS_PER_BANK`` x ``NUM_WAYS`` x SCRUB_INTERVAL cycles when SCRUB_INTERVAL is 8 or more.
It corrects what it can, logs what it finds, and invalidates uncorrectable tag entries.
Every correctable data word that a scrub request finds is rewritten by its bank's correction pass for the scrubber, so a patrol leaves no single-bit error behind in the ways it visits, unless the word fails again.
A bank refuses a scrub request while that pass is held: from the data check of the previous scrub request until the check is done, and, if it found a correctable word, until that line's pass has been performed.
The refused request waits in the bank's engine input, with the lock and maintenance requests behind it, and is taken again once the pass is free.
It waits for at most the pass of the previous scrub request and one pass for port reads ahead of it, so no stream of reads can hold it back.
Because of this hold, a bank takes requests of valid ways less often than every cycle, and at a SCRUB_INTERVAL below 8 a patrol over valid lines takes longer than the interval gives: with the ports idle, up to ``SETS_PER_BANK`` x ``NUM_WAYS`` x 8 cycles, plus the correction passes of the errors it finds.
STATUS.SCRUB_BUSY rises one cycle after SCRUB_EN and INIT_DONE are both 1 and stays 1 while they are, and it falls after SCRUB_EN is cleared and the last request in flight completes.
The first request comes one interval after scrubbing is enabled, and the patrol keeps its position while scrubbing is off.
A bank whose engine input is full delays its scrub requests, and ticks that pass meanwhile are merged, so the patrol slows but skips no way.
A new SCRUB_INTERVAL takes effect at once: the next request comes when the cycles since the last one reach the new value, or in the next cycle if they already have.

Error log
~~~~~~~~~

Every error event updates the log.
The first event after reset or ERR_CLEAR is captured in ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI with ERR_INFO.VALID set, and later events leave them alone until ERR_CLEAR.
When several events arrive in one cycle, the one from the lowest-numbered bank is captured, then the downstream master, then the ports.

.. list-table::
   :header-rows: 1

   * - TYPE
     - Event
     - Address
     - BANK, SET, WAY
     - Count
     - IRQ bit
   * - 1 ECC_CORR_DATA
     - correctable data word
     - line
     - where found
     - ERR_CORR_CNT
     - ECC_CORR
   * - 2 ECC_UNCORR_DATA
     - uncorrectable data word
     - line
     - where found
     - ERR_UNCORR_CNT
     - ECC_UNCORR
   * - 3 ECC_CORR_TAG
     - correctable tag entry
     - set only, tag bits 0
     - where found
     - ERR_CORR_CNT
     - ECC_CORR
   * - 4 ECC_UNCORR_TAG
     - uncorrectable tag entry
     - set only, tag bits 0
     - where found
     - ERR_UNCORR_CNT
     - ECC_UNCORR
   * - 5 DN_WB_ERR
     - downstream error on B of any write
     - line
     - bank and set of the line, WAY 0
     - ERR_UNCORR_CNT
     - DN_ERR
   * - 6 DN_FILL_ERR
     - downstream error on a fill
     - line
     - bank and set of the line, WAY 0
     - ERR_UNCORR_CNT
     - DN_ERR
   * - 7 POISON_FULL
     - poison table full
     - line
     - bank and set of the line, WAY 0
     - ERR_UNCORR_CNT
     - FATAL
   * - 8 PART
     - partition ID at or above ``NUM_PARTITIONS``
     - burst start, line aligned
     - bank and set of that line, WAY 0
     - none
     - PART_ERR

Every detection is an event, so a word read twice before its correction is logged and counted twice.
Both counts are 32 bits and saturate, and ERR_CLEAR clears them together with the captured error.
The clear comes before the events of its own cycle, so such an event is captured and counted afresh.

Registers
---------

Access rules
~~~~~~~~~~~~

Registers are 32 bits wide at byte offsets, and ``paddr[1:0]`` is ignored.
Every access completes without wait states, and ``pslverr`` is always 0.
``pprot`` is ignored.
A write honours ``pstrb`` byte by byte.
A write to a command register (COMMIT, ERR_CLEAR, LOCK_CMD, MAINT_CMD, CNT_CLEAR) acts once, with the bytes whose strobe is clear taken as 0.
RO registers ignore writes, WO registers read 0, and RW1C bits clear where a 1 is written.
When an event sets an RW1C bit in the same cycle as software clears it, the bit stays set.
A field reads back the value written, also where that value acts as another.
Offsets that the map does not list read 0 and ignore writes.
Bits outside the fields of a listed register read 0 and ignore writes.
Array entries for partitions at or above ``NUM_PARTITIONS`` read 0 and ignore writes.
Way bits at or above ``NUM_WAYS`` in MASK_SHADOW, MASK_ACTIVE, ALLOC_POOL and ALLOC_PIN read 0.
A write takes effect in the cycle after its access phase.
A read returns the value a register held in the cycle of the setup phase, except STATUS, IRQ_STATUS, LOCK_STATUS and MAINT_STATUS, which return their value in the access phase.

Register map
~~~~~~~~~~~~

The register table below is the single source for the software header and the register package.
Reset values are those of the default build, and fields are given as NAME[msb:lsb].
Array entry i is at offset + i x stride, and UMON_CNT[s][k] is at 0x400 + s x 0x48 + k x 4.

.. csv-table::
   :file: ../sw/registers.csv
   :header-rows: 1

Field behaviour
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register.field
     - Behaviour
   * - BUILD0, BUILD1, BUILD2
     - the build's parameters as plain numbers
   * - STATUS.INIT_DONE
     - 0 from reset until the reset sweep of every bank has ended, then 1
   * - STATUS.LOCK_BUSY, MAINT_BUSY
     - copies of LOCK_STATUS.BUSY and MAINT_STATUS.BUSY
   * - STATUS.ALLOC_BUSY, ALLOC_ERR
     - see `Allocation engine`_
   * - STATUS.SCRUB_BUSY
     - see `Scrubbing`_
   * - CTRL.AUTO_ALLOC_EN
     - runs the allocation engine at each epoch end
   * - CTRL.SCRUB_EN
     - runs the patrol scrubber
   * - COMMIT.COMMIT
     - writing 1 copies every MASK_SHADOW to MASK_ACTIVE in one cycle
   * - WEIGHT.PORTn, ENGINE
     - weighted round-robin weight of each port and of the engine input at every bank. A requester with weight w gets up to w grants per round, and 0 acts as 1
   * - EPOCH_LEN.LENGTH
     - see `Counters and epochs`_
   * - ALLOC_POOL, ALLOC_PIN
     - see `Allocation engine`_
   * - MASK_SHADOW[p], MASK_ACTIVE[p]
     - see `Way masks`_; both reset to the low ``NUM_WAYS`` bits set
   * - PART_CFG[p].MSHR_QUOTA
     - the most miss entries partition p may hold in each bank. A value of 0 acts as 1, values above ``MSHRS_PER_BANK`` act as ``MSHRS_PER_BANK``, and the field resets to ``MSHRS_PER_BANK``. A request over quota waits and is never dropped
   * - PART_CFG[p].MIN_WAYS, AUTO
     - see `Allocation engine`_
   * - UMON_BIND[s]
     - see `Utility monitors`_
   * - LOCK_*, MAINT_*
     - see `Lock and preload`_ and `Maintenance`_. Addresses are 40-bit byte addresses split into LO (bits 31:0) and HI (bits 39:32)
   * - ERR_*
     - see `Error log`_
   * - OCC, HIT, MISS, WB, CNT_CLEAR
     - see `Ownership and counters`_
   * - UMON_CNT[s][k]
     - see `Counters and epochs`_. Index k = 16 is the miss counter
   * - BUILD2.PF_STREAMS
     - ``PF_STREAMS``
   * - PF_CTRL.ENABLE
     - 1 lets port line requests train the stream tables. At 0 nothing trains, so no trigger is counted and no prefetch is formed, while prefetches already formed are still sent
   * - PF_CTRL.RESERVE
     - free miss entries of each bank that no prefetch takes (see `In the bank`_). A value of ``MSHRS_PER_BANK`` or more lets no prefetch allocate
   * - PF_CTRL.HIGH, LOW
     - accuracy thresholds of the throttle in sixteenths (see `Throttle`_). Values above 16 act as 16
   * - PF_CFG[p].MIN_LEVEL, MAX_LEVEL
     - the range of the level of partition p. Values above 4 act as 4, and a MIN_LEVEL above MAX_LEVEL acts as MAX_LEVEL
   * - PF_CFG[p].MSHR_MAX
     - the most prefetch miss entries partition p may hold in each bank. At 0 no prefetch of p allocates
   * - PF_LEVEL[i].Pk
     - the level of partition 8i + k, or 0 for a partition at or above ``NUM_PARTITIONS``
   * - PF_ISSUED[p], PF_USEFUL[p]
     - see `Prefetch counters`_

Interrupts
----------

IRQ_STATUS bits are set by events and cleared by writing 1.
The outputs are levels that follow the registers in the same cycle:

.. code-block:: text

   irq_err   = |(IRQ_STATUS[4:0] & IRQ_ENABLE[4:0])
   irq_epoch =   IRQ_STATUS[5]   & IRQ_ENABLE[5]
   irq_done  = |(IRQ_STATUS[7:6] & IRQ_ENABLE[7:6])

When CTRL.AUTO_ALLOC_EN is 0, EPOCH reads 1 from the second cycle after each epoch end.
When it is 1, EPOCH is set when the allocation engine commits, gives up or finds no participant (see `Allocation engine`_).

Reset
-----

``rst_n`` is synchronous and active low, and it resets the whole block, which has one clock and one reset domain.
While ``rst_n`` is low every ready and valid output and ``pready`` are 0, and the interrupts are 0.
These outputs are gated by ``rst_n`` without a register, so they fall in the cycle in which ``rst_n`` falls, and no port accepts a transfer while the logic behind it is in reset.

``rst_n`` must be driven from a register clocked by ``clk``, normally the last stage of the SoC's reset synchronizer, placed near the block.
The constraints allow it 1.0 ns after the clock edge at the maximum and 0.3 ns at the minimum, which leaves the rest of the cycle for the reset tree inside the block and for the path through the output gating to the ports.
A reset driven from logic or from another clock does not meet these constraints.

The AXI masters and the memory on the master port must be reset together with the block.
Transactions in flight are dropped without a response, and a response to a master transaction issued before the reset must not arrive after it.

Reset drops the whole cache content, dirty lines included, without writing anything back.
It empties the miss entries, the eviction buffer, the poison table, the exclusive monitor and the directories, and it sets every register to its reset value.
Memory keeps whatever it held.

After ``rst_n`` rises, each bank sweeps its arrays.
The sweep writes every tag entry invalid with correct check bits and every LRU and directory row as the identity order, one row of each per cycle.
It lasts as many cycles as the larger of ``SETS_PER_BANK`` and the directory rows per bank (``UMON_SLOTS`` x ``UMON_SAMPLED_SETS`` / ``NUM_BANKS``, 64 at the default build), plus a few cycles, and all banks sweep at once.
Until every bank has finished, every ``s_awready``, ``s_wready`` and ``s_arready`` is 0, the master issues nothing, and STATUS.INIT_DONE is 0.
A testbench waits for INIT_DONE or for a ready and may treat more than 600 cycles without it as a hang.

The APB slave works from the first cycle after ``rst_n`` rises, so software can poll STATUS.INIT_DONE and write the configuration during the sweep.
Commands written during the sweep start when it ends.
The epoch count starts at INIT_DONE.

An access presented in the first cycle in which STATUS.INIT_DONE reads 1 is accepted in that cycle.
It sees an empty cache: every lookup misses, the first victim in a set is the lowest-indexed way of the requester's mask, every mask is the low ``NUM_WAYS`` bits, every quota is ``MSHRS_PER_BANK``, no reservation exists (so an exclusive write fails with OKAY), and every counter reads 0.

Performance targets
-------------------

The targets hold for the default build.

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
   * - first R beat of a read hit 8 cycles after the AR handshake
     - no other traffic, R ready
   * - aggregate read data of at least 3.2 beats per cycle
     - five ports issue random 64-byte reads to a resident working set, every R ready
   * - downstream R busy in at least 90% of cycles
     - one port streams misses, memory latency 60 cycles, each line's four beats back to back, downstream always ready
   * - zero extra misses for a partition whose working set fits its ways
     - fixed disjoint masks, four other partitions streaming through their own ways
   * - no stall cycle on any port from an automatic reallocation
     - reallocation at every epoch end
