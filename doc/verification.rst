Sabik-LLC verification
======================

Sabik-LLC is verified at two levels.
A C++ harness drives the whole block (``sbk_llc``) at its pins and checks it against a transaction-level reference model.
Testbenches of their own check the units with the most state: the port front end, the bank with its MSHRs, the eviction buffer with the downstream master, the register block with the counters, the utility monitors, the allocation engine, the lock, maintenance and scrub engines, the prefetcher, and the shared leaves.
The reference model and the benches' own models are written from the interface specification, so no expected value is taken from the RTL.
The checker modules of ``rtl/sbk_sva.f`` are bound in every simulation, and a failed assertion fails the test.

Every test is a make target (``make test-NAME``), and ``make test`` runs them all but the long forms of `Long forms`_, which ``make test-long`` runs outside CI.
In CI most top-level tests of the default and min builds run once, in the coverage run, which gives their result (see `Simulators`_).
The status of each test is the result of the last full ``make test`` run, as reported in the README.

Testbenches
-----------

Top-level harness
~~~~~~~~~~~~~~~~~

The harness in ``dv/tb`` compiles ``sbk_llc`` with the simulator into a C++ model and drives every port from C++ once per cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Part
     - Source
     - Role
   * - AXI4 masters (five)
     - ``axi_master.cpp``
     - Issue bursts with random address and W gaps and random R and B backpressure. They check RLAST, that R bursts are not interleaved, and that R and B arrive only for an outstanding ID and in order within it.
   * - APB4 master
     - ``apb_master.cpp``
     - Register reads and writes with byte strobes.
   * - Memory model
     - ``mem_slave.cpp``
     - Downstream slave with programmable read and write latency, random AR, AW and W ready, interleaved R beats, injected SLVERR and DECERR (on every write of a line, or on its next writes only), and EXOKAY answers. It keeps every write answered with an error, in the order of the B responses. It can fail only the next fill of a line, and it records the last R beat of every fill and every B. It checks the burst shape of every request and fails a fill sent while a write of its line has no B. In overtake mode a read takes memory contents at its AR, so a fill that overtook a write would return old data.
   * - Reference model
     - ``dv/model/sbk_model.cpp``
     - Predicts for each line request its outcome (hit, miss, bypass, fill error, failed exclusive write, partition error), the read data and responses, the victim way, and the fills and write-backs sent downstream. It holds the masks, quotas, exclusive monitor, error log, locks, utility monitor counters and per-partition counters, performs preloads, releases and maintenance operations, computes the allocation engine's masks at an epoch end, and checks that no line sits in two ways. Its prefetch part holds PF_CTRL, PF_CFG and the levels with the rules of their fields, the stream table of every port trained in the order of the address handshakes, the triggers and the lines each trigger may send, and the throttle's step at an epoch end from its own trigger counts and the issued and useful counts of the epoch. Poisoned words enter the model only where a test marks them in its poison table or in a cached line, and it then predicts their responses, their error log events and the strobes of their write-backs (the POISON_FULL case is not modelled). A test can hold the model's installs until the fills it has timed, so that requests looked up during a fill merge into the miss as they do in the block, and a mask commit or a preload made meanwhile can leave the fill pass without a way, which then bypasses and sends the merged writes as one write with their strobes, and it can tell the model that the next miss of a line finds a full eviction buffer entry, whose data is then forwarded without a fill.
   * - Scoreboard
     - ``scoreboard.cpp``
     - Checks read data under concurrent traffic. A read byte must equal a value that was the latest write of that byte at some point between the AR handshake and the R beat, and the bytes of one read line request must together be one state of the line.
   * - Traffic
     - ``traffic.cpp``
     - Random bursts over a pool of lines per port, with partition IDs, write share, burst shapes and exclusive pairs per port. A share of the writes can be sent with every strobe clear, which is 0 unless a test sets it and then draws no random number, so the traffic of every other test is unchanged.
   * - Array access
     - ``harness.cpp``
     - Flips, sticks and reads single bits of the data and tag macro models, to inject errors and to check rows against the model.
   * - Tests
     - ``tests_directed.cpp``, ``tests_review.cpp``, ``tests_perf.cpp``, ``tests_umon.cpp``, ``tests_alloc.cpp``, ``tests_engine.cpp``, ``tests_errors.cpp``, ``tests_counters.cpp``, ``tests_models.cpp``, ``tests_cover.cpp``, ``tests_fairness.cpp``, ``tests_progress.cpp``, ``tests_fixes.cpp``, ``tests_gaps.cpp``, ``tests_verify.cpp``, ``tests_release.cpp``, ``tests_wberr.cpp``, ``tests_reset.cpp``, ``tests_collide.cpp``, ``tests_patrol.cpp``, ``tests_prefetch.cpp``, ``tests_zero_strobe.cpp``
     - Registered by name and chosen with ``+test=NAME``.

A test checks in one of two modes.
In model order the harness issues one transaction at a time and compares data, responses and the downstream traffic with the prediction of the model.
Under concurrent traffic the scoreboard checks data, and responses are checked by rules that hold in any order: SLVERR for a partition ID at or above ``NUM_PARTITIONS``, EXOKAY for an exclusive read within one line, OKAY otherwise, with SLVERR also allowed where a fill error was injected.

With prefetching on, prefetch fills install lines and evict others that the model cannot predict, because whether the bank takes a prefetch depends on timing.
Model order then keeps the comparison of data and responses and the model's invariants, but not that of victims and downstream traffic.
Every write sent downstream must instead carry the line as the model holds it before or after the operation, and every fill of a line that the operation does not request must lie in the window of a trigger of the model's stream tables, that is on the stride from the trigger's line up to D + G - 1 strides ahead within its page.
The model's hit and miss outcomes and its LRU state are not checked there.
The harness counts the line requests of each partition at their address handshakes, and after the traffic has drained a test compares them with HIT + MISS of the partition.
It also requires PF_USEFUL at most PF_ISSUED for each partition, PF_USEFUL at most the line requests of all partitions, the prefetches issued at most the downstream reads, the downstream reads at most the misses and prefetches issued (in tests without engine fills), and no prefetch from a partition whose settings allow none.

Every run starts from random state, with the seed of the test.
The harness resets the block, checks that no ready or valid output is high during reset and the sweep, and waits for STATUS.INIT_DONE.
A test can have the masters and the memory model drive the first cycle of a reset as registered logic on the same synchronous reset would, so that the block sees their valids and an APB access phase in the cycle in which ``rst_n`` falls.
A cycle watchdog fails the run after 20,000 cycles without a response while transactions are outstanding, and a run that ends with transactions outstanding fails.
``top_model`` checks the reference model alone against cases worked out by hand from the specification.

.. list-table:: Harness builds
   :header-rows: 1

   * - Build
     - Parameters
   * - ``default``
     - the default build
   * - ``m4``
     - ``MSHRS_PER_BANK`` = 4
   * - ``p8``
     - ``NUM_PARTITIONS`` = 8
   * - ``min``
     - ``NUM_BANKS`` = 1, ``NUM_WAYS`` = 8, ``MSHRS_PER_BANK`` = 4, ``UMON_SAMPLED_SETS`` = 16, ``NUM_PARTITIONS`` = 8
   * - ``max``
     - ``UMON_SAMPLED_SETS`` = 64
   * - ``umon_b1``
     - ``NUM_BANKS`` = 1, ``UMON_SAMPLED_SETS`` = 64
   * - ``umon_s16``
     - ``NUM_WAYS`` = 8, ``UMON_SAMPLED_SETS`` = 16
   * - ``b2s4``
     - ``NUM_BANKS`` = 2, ``NUM_WAYS`` = 4, ``SETS_PER_BANK`` = 4, ``MSHRS_PER_BANK`` = 4, ``UMON_SAMPLED_SETS`` = 16, ``NUM_PARTITIONS`` = 8 (the proof build)

Tests written for 256 sets name sets by index, and in a build with fewer sets the harness carries the index bits above ``SETS_PER_BANK`` into the tag.
Lines with one set index then still share a set, and lines with distinct (set, tag) pairs stay distinct.

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit testbench runs in the simulator with the unit's checkers bound, and several tests start the unit's registers from random values.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Folder
     - Unit under test
     - Testbench
   * - ``dv/unit/frontend``
     - ``sbk_frontend`` (five ports, bank arbiters, response router, exclusive monitor)
     - AXI4 masters with their own burst model, and a bank model with stages T to D, random ready, rejects with every reason, wake levels held low for random times, out-of-order completion and errors by address. Every R and B beat is checked, and written memory is compared and read back. ``tb_xmon`` drives ``sbk_xmon`` alone with checks and updates from every bank in one cycle.
   * - ``dv/unit/bank``
     - ``sbk_bank`` with its MSHRs
     - A model of the bank (tags, LRU ranks, locks, MSHRs, correction slots, reject reasons) that predicts every response, eviction and counter event and the outcome of every preload, release, maintenance and scrub request, models of the port queues with the reject and wake rules, of the eviction buffer and of memory, and probes that flip or stick bits in the tag and data arrays. Builds are the default bank of four and a small one (one bank, 8 ways, 4 MSHRs).
   * - ``dv/unit/bank_smoke``
     - ``sbk_bank``
     - A directed bench with its own memory model and eviction buffer model.
   * - ``dv/unit/evict``
     - ``sbk_evict`` and ``sbk_dnm``
     - Models of the banks' reservations, claims and MSHRs and of an AXI memory. It checks every lookup against the newest entry of its line, every release, forward and write-back (order, strobes, poison), the poison table, error events and the final memory.
   * - ``dv/unit/regs``
     - ``sbk_regs``, ``sbk_mask`` and ``sbk_perf``
     - A register model built from the register table through ``sbk_regs_pkg``, with the access rules, the error log, the interrupt outputs, the commands and settings passed to the engines, the monitors and the allocation engine, and a model of the per-partition counters fed with random bank events. A stand-in for the monitor counter block answers counter reads.
   * - ``dv/unit/umon``
     - ``sbk_umon_atd`` (one bank's monitor slice) and ``sbk_umon_ctr`` (counters and epoch timer)
     - Reference directories and counters written from the rules of the monitor, checked against the outcome of every event and every counter in every cycle, with worked cases from the specification. ``umon_lint`` and ``umon_elab`` run lint and synthesis lint of both blocks at every build.
   * - ``dv/unit/pf``
     - ``sbk_pf`` (stream tables, candidate buffers, bank queues, throttle and counters)
     - A reference prefetcher written from the rules of the specification with the unit timing of the architecture, stepped once per cycle with the unit's inputs. It predicts every request that each bank queue offers (line, partition, port and order), every level register in every cycle and every counter read, with pops at random backpressure so that queues fill and candidates drop. The directed tests also check the model against cases worked by hand.
   * - ``dv/unit/alloc``
     - ``sbk_alloc``
     - A C++ bench that drives epoch ends with directed and random snapshots and checks the commit, the masks, ALLOC_ERR, the busy level and the interrupt against the reference model's allocation.
   * - ``dv/unit/alloc_smoke``
     - ``sbk_alloc``
     - Directed cases worked by hand from the specification, and random cases against a behavioural model in the bench.
   * - ``dv/unit/pf_smoke``
     - ``sbk_pf``
     - Directed cases worked by hand from the specification: level 0, a stride of 1 at level 4, the page end and takeover at level 1, a stride of -3 at level 3, the filter against a second port on the same stream, the throttle's rise and fall, and the counters with CNT_CLEAR. The tests ``pf_smoke`` and ``pf_smoke_small`` (one bank, 8 partitions, 4 stream entries) start from random register contents (seeds 51 and 52). ``pf_smoke_clear_timing`` and ``pf_smoke_range_timing`` check the register timing of CNT_CLEAR against PF_ISSUED and of a PF_CFG range against the level register, which still holds the old level in the cycle the range changes and the clamped one from the next.
   * - ``dv/unit/engine``
     - ``sbk_lock``, ``sbk_maint``, ``sbk_scrub`` and the engine queues
     - Bank models with random acceptance, rejects with wake levels, preload misses with fill passes, and cleans with slow write responses. Every accepted request is checked against the set of requests the command must make, each exactly once, with the status, completion and LOCK_FAIL_CNT outputs.
   * - ``dv/unit/common``
     - SECDED codecs, RAM wrappers, FIFO
     - Code checks against the construction rule, array models, a queue model and one proof.

Simulators
~~~~~~~~~~

The simulator of ``make test`` runs every test and gives its result.
Verilator runs the top-level tests of the coverage builds for line, branch and cover point coverage, because the simulator records none.
Both compile the harness with the checker modules of ``rtl/sbk_sva.f`` bound and concurrent assertions on, and a failed assertion fails the run in either.

Only the unit testbenches run in four states, because they run in the simulator's own event-driven mode.
The top-level harness is a C++ model in both tools, built with Verilator's options (``--x-assign unique``, ``--x-initial unique`` and a random start), and holds two states in both.
An assertion that uses ``$isunknown`` therefore always passes at the top level.
This was seen in a small probe, not kept in the repository: an unreset register and an undriven net read as 0 in the simulator's Verilator-compatible build, and an assertion of ``!$isunknown`` on them passed there, while the simulator's own mode failed it on the same module.
Unknown values are checked by the unit testbenches and, outside CI, by the netlist test of the top level (``make pnr-top-sim``, see `Layout`_), which checks the outputs in and after reset.

CI runs each top-level test of the default and min builds once where that gives both the result and the coverage.
``.ci/run`` passes ``TEST_COVERED_BUILDS="default min"`` to ``make test``, which then leaves every harness test of those two builds to the coverage run of the same builds, except the tests of ``TESTS_SIMULATOR`` (``dv/coverage.mk``).
The coverage run uses the seed of ``make test``, binds the same checkers and fails the coverage step on a failed run, and both runs hold two states, so a test that moves keeps every check.
A test of ``dv/known_issues.txt`` is reported there as known, as in ``make test``, and its coverage is not counted.
It loses only its second run in another tool.
The tests of ``TESTS_SIMULATOR`` keep that second run for each of the two builds, for the state where the two tools would most likely part (resets under traffic, transfers from the first cycle after reset, error responses from memory, random traffic, an allocation commit at an epoch end).
Outside CI, ``make test`` without ``TEST_COVERED_BUILDS`` runs every test in the simulator as before.

.. list-table:: Top-level tests of the default and min builds kept in the simulator in CI
   :header-rows: 1
   :widths: 32 12 56

   * - Test
     - Build
     - State it brings
   * - ``top_smoke``, ``top_smoke_min``
     - default, min
     - the first accesses after reset and the initialization sweep, a short run that checks the harness build
   * - ``top_random``, ``top_random_min``
     - default, min
     - random traffic on five ports with backpressure, reordering memory and injected fill errors, at four banks and at one
   * - ``top_errors``
     - default
     - SLVERR and DECERR on fills, errors on a write-back and a bypass write, and the error log
   * - ``top_reset_traffic``, ``top_reset_access``
     - default
     - four resets at random points of busy traffic, and transfers presented from the first cycle after reset
   * - ``top_alloc_commit_fill``, ``top_alloc_commit_fill_min``
     - default, min
     - a software commit and an allocation engine commit at an epoch end while a fill is in flight

Every top-level test of the m4, p8, max and b2s4 builds runs in the simulator in ``make test``, CI included.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Runs
     - Tool
     - Assertions
   * - ``make test``, top-level harness at the m4, p8, max and b2s4 builds, and at the default and min builds the tests of ``TESTS_SIMULATOR`` (all of them outside CI)
     - the simulator, through its Verilator-compatible build, in two states
     - every checker of ``rtl/sbk_sva.f``, bound into the design of each build. The assertions that use ``$isunknown`` always pass.
   * - ``make test``, unit testbenches
     - the simulator, in four states
     - the checkers of the unit under test, bound by each bench, ``$isunknown`` included
   * - ``make test-long``
     - the simulator, as ``make test``
     - as ``make test``
   * - ``make coverage-run``, in CI at the default and min builds, the only CI run of their other top-level tests and of nine long forms
     - Verilator (``--assert``, ``--coverage-line``, ``--coverage-user``), in two states
     - every checker of ``rtl/sbk_sva.f``, and the cover properties are counted. The assertions that use ``$isunknown`` (in the allocation, bank, FIFO, handshake, counter, register and RAM wrapper checkers) always pass, as in ``make test``.
   * - ``bank_verilator`` in ``make test``
     - Verilator (``--assert``)
     - the checkers of the bank bench
   * - ``make formal``
     - SymbiYosys
     - the properties of the proof harnesses (see `Formal proofs`_)

The checkers use only implications, ``##1``, ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$onehot``, ``$countones`` and ``$isunknown``, which both tools run, and ``$sampled`` in messages.
Apart from the checks of reset itself, they are disabled while ``rst_n`` is low.
The specification allows a reset of a single cycle, after which ``rst_n`` is already high when the reset values are first sampled, so an assertion whose ``$fell`` or ``$past`` would compare those values with the cycle before the reset also requires ``$past(rst_n)``.
The concurrent forms of the proofs' invariants and of the progress bound (``sbk_invariant_bind``, see `Formal proofs`_) are bound into every top-level test, so the simulator runs them in every top-level test of ``make test``, at the proof build (b2s4) among others.
The tests that CI runs only in the coverage run therefore leave no checker without a run in the simulator in CI, and ``top_alloc_commit_fill`` and ``top_alloc_commit_fill_min`` keep an engine commit at an epoch end in the simulator at the top level.

Miss entry writes
~~~~~~~~~~~~~~~~~

``sbk_mshr_write_sva``, bound into every bank by ``sbk_bank_bind``, keeps its own copy of the write targets of each miss entry.
A target is added when a write allocates or merges into the entry, with its port, tag and exclusive flag, and it is removed when the entry answers it or when a bypassing fill pass hands it to the eviction buffer.
A write counts by its merge alone and never by its strobes, so a write whose strobes are all clear is checked like any other (specification, section Bursts and line requests).
The checker also notes a downstream error on any beat of the entry's fill.
Its assertions read only its own registers, taken one cycle after the event, so that both tools sample them alike.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Requirement
   * - ``write_pass_installs_dirty``
     - A fill pass that installs, of an entry with a write target and a fill without error, writes its line dirty.
   * - ``write_pass_bypass_buffered``
     - A fill pass that bypasses allocation, of an entry with a write target, makes in that pass an eviction buffer entry of kind bypass for the entry's line that carries exactly its write targets, each in its slot with its port, tag and exclusive flag (the flag is not compared for a poisoned target).
   * - ``read_pass_installs_clean``
     - A fill pass that installs, of an entry with no write target, writes its line clean.
   * - ``read_pass_bypass_unbuffered``
     - A fill pass that bypasses allocation, of an entry with no write target, makes no eviction buffer entry.
   * - ``write_answer_owed``
     - Every write response of an entry answers one of its write targets that was neither answered nor handed over before.
   * - ``failed_fill_write_error``
     - A write response of an entry whose fill failed is SLVERR.
   * - ``write_target_answered_before_free``
     - An entry goes idle or is allocated again only after each of its write targets was answered, with SLVERR after a failed fill, or handed to the eviction buffer.

The checker was run on a copy of ``rtl/`` outside the repository that held the four bank files of commit 75cb00b, from before writes with every strobe clear counted at the fill pass.
There ``bank_zero_strobe`` and ``bank_zero_strobe_small`` failed on ``write_pass_installs_dirty`` at the first fill pass of such a write, before the bench's own checks of the missing write-back, and the bench stopped at its tenth error before its bypassing passes.
``bank_rand_masks``, ``bank_rand_errors`` and ``bank_rand_oneway`` failed on the same assertion.
With only the bypass half of that design in the copy (the buffer entry of a bypassing pass decided from the byte mask), both zero-strobe tests failed on ``write_pass_bypass_buffered`` and ``write_target_answered_before_free`` at the first bypassing pass of such a write, six cycles after the bench's own check of the missing buffer entry and about 4,000 cycles before its watchdog.
The Verilator build of ``bank_verilator``, run with ``+test=zero_strobe``, stopped on the same first assertion in both copies and passed on the current design.
On the current design every ``bank_*`` test passed with the checker bound, and so did ``top_smoke``, ``top_errors`` and ``top_reset_access``.

Tests
-----

A seed sets the stimulus and, where the test starts from random state, the initial register values.

Top level
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_model``
     - none
     - none
     - the reference model alone against worked cases
   * - ``top_smoke``
     - default
     - 1
     - read miss, write hit and read back on one port
   * - ``top_pf_smoke``, ``top_pf_smoke_b2s4``
     - default, b2s4
     - 1301, 1302
     - prefetching on for partition 3 (PF_CFG MIN_LEVEL 2, MAX_LEVEL 4) under paced stride streams of reads (strides 1 and -3) and a stride-2 stream of full-line writes read back, with partition 0 left at level 0, in free order: the scoreboard's data, PF_ISSUED of partition 3 above 0, PF_USEFUL not above it, both counters of partition 0 at 0, and both cleared a few cycles after CNT_CLEAR
   * - ``top_pf_clear_timing``
     - default
     - 1303
     - PF_ISSUED, PF_USEFUL and HIT of a prefetching partition, each read in the cycle after a CNT_CLEAR access phase, must read 0
   * - ``top_directed``
     - default
     - 2
     - every way of a set filled and hit, partial write hits, evictions with write-backs, partial and full-line write misses, every burst type within a line, a four-way mask, bypass reads and writes under an empty mask, a hit in another partition's way, in model order
   * - ``top_bursts``
     - default
     - 3
     - 400 random INCR, WRAP and FIXED bursts of every length and size, unaligned and narrow, with sparse strobes, and the 256-beat and 16-beat WRAP extremes, in model order. A burst that touches two lines of one set runs at a fill latency of 1,200 cycles, and an INCR burst of that kind is shortened one line at a time until it holds at most 24 lines and at most ``MSHRS_PER_BANK`` misses in each bank, so that every lookup of the burst comes before its first fill pass
   * - ``top_bursts_b2s4``, ``top_bursts_b2s4_2``
     - b2s4
     - 415, 416
     - ``top_bursts``, where one burst of more than eight lines touches two lines of one set
   * - ``top_exclusive``
     - default
     - 4
     - exclusive pairs and their failures, a reservation kept across eviction of a clean and a dirty line, bursts over two lines, 17 pairs replacing the oldest, two ports racing with exactly one success
   * - ``top_regs``
     - default
     - 5
     - reset values (BUILD0 to BUILD2 from the harness's build parameters), read-back, byte strobes, unlisted offsets, COMMIT copying every shadow mask, no interrupt without a cause
   * - ``top_errors``
     - default
     - 6
     - SLVERR and DECERR on fills, errors on a write-back and a bypass write, ERR_INFO, ERR_ADDR, ERR_UNCORR_CNT, IRQ_STATUS, ``irq_err`` and ERR_CLEAR
   * - ``top_random``
     - default
     - 7
     - random traffic on five ports with backpressure everywhere, reordering memory, injected fill errors, exclusive pairs, a two-way and an empty mask
   * - ``top_mask_commit``
     - default
     - 8
     - a commit while a fill is outstanding to a set whose ways change owner, then random traffic with a commit every 1,500 cycles and MASK_ACTIVE read after each
   * - ``top_mask_storm``, ``top_mask_storm_2``
     - default
     - 333, 334
     - partition 0's mask committed anew every 4 cycles, as fast as the APB allows, while five ports miss over four crowded sets per bank and partition 0 preloads and releases ranges of those lines. Every transaction must finish under the cycle watchdog with its data checked by the scoreboard, every lock command must report DONE within 20,000 cycles, the commits must come 4 cycles apart at the closest, and every line is read back at the end
   * - ``top_mask_storm_min``
     - min
     - 335
     - ``top_mask_storm``
   * - ``top_isolation``
     - default
     - 9
     - isolation target (see `Measurements`_)
   * - ``top_dr1_two_reads_same_line``
     - default
     - 10
     - two reads of one missing line 0 to 6 cycles apart, one fill
   * - ``top_dr2_read_behind_eviction``
     - default
     - 11
     - a read of a dirty victim around the pass that evicts it, with an overtaking memory
   * - ``top_dr3_store_then_fill_one_way``
     - default
     - 12
     - byte stores to one word from four ports beside a fill under a one-way mask
   * - ``top_dr4_target_overflow``
     - default
     - 13
     - up to 20 stores and 20 reads to one missing line, one fill
   * - ``top_dr10_all_banks_evict``
     - default
     - 14
     - dirty evictions in every bank with slow write responses, at least 12 writes outstanding
   * - ``top_dr11_random_initial_state``
     - default
     - 15
     - first fills and first victims of a set from random state against the model
   * - ``top_dr12_bypass_write_after_victim``
     - default
     - 16
     - a bypass write behind a full victim entry, and a read that must return its bytes
   * - ``top_reset_traffic``
     - default
     - 17
     - four resets at random points of busy traffic, then traffic again
   * - ``top_reset_access``
     - default
     - 18
     - transfers presented from the first cycle after reset on every port, with the first address handshake in the first cycle a ready rises, and an exclusive write after reset failing with OKAY
   * - ``top_reset_engine_states``
     - default
     - 601
     - Six resets under random traffic on the five ports, one in each of these states: a preload running (fills answered in 150 to 300 cycles), a release running, a maintenance walk by range, maintenance by set and way, a walk by partition, and the scrubber running at SCRUB_INTERVAL 1. The command is either written so that rst_n falls in the cycle in which it takes effect, or left to run for up to 400 cycles and read BUSY just before the reset, and the test fails when the state was not reached. Registers are moved off their reset values before each reset, rst_n stays low for 2 to 12 cycles, and in half of the resets the masters and the memory drive the first reset cycle as registered logic on the same reset would, with their valids and an APB access phase held. From the first cycle after each reset every port presents one access to its own line (whole-line read and write on ports 0 and 1, random bursts within a line on the others, random IDs and partitions). The first address handshake must come in the first cycle that an address ready is high and no later than the cycle after STATUS.INIT_DONE reads 1, the responses must match the reference model on an empty cache and the memory as it stood at the reset, and the downstream traffic up to then must be exactly the model's, so no fill or write-back from before the reset appears. Every register of the map must then read its reset value for the build (interface specification, sections Register map and Reset), with OCC and WB as in the model and HIT plus MISS equal to the model's request count with at least its misses, because a request merged into a pending fill counts as a miss. The interrupt outputs must be low, the lines are read back against the model, and 24 random bursts per port follow under the scoreboard. The harness checks at every reset that the readies, valids, ``pready`` and interrupts are 0 from the first reset cycle and that no R or B arrives for an ID with nothing outstanding
   * - ``top_reset_port_states``
     - default
     - 602
     - the checks of ``top_reset_engine_states`` after resets with every eviction buffer entry holding a write-back that waits for its B (answered in 1,500 to 2,500 cycles), with at least 12 fills outstanding (answered in 1,000 to 1,500 cycles), with an exclusive reservation held on every port, and with write bursts half accepted (AW taken and no W beat on ports 0, 2 and 4, one to three of four W beats taken on ports 1 and 3, and W free to lead AW by 20 cycles on the other bursts). After the reservations the same port and ID write the same bytes exclusively from the first cycle after the reset, which must fail with OKAY and change nothing. After the half bursts ports 1 to 4 write other lines with the same ID, whose data are read back
   * - ``top_reset_register_states``
     - default
     - 603
     - the checks of ``top_reset_engine_states`` after resets with a COMMIT pending (new shadow masks, COMMIT written so that rst_n falls in the cycle in which it takes effect or in its access phase), with the error log captured and interrupts pending (fill errors injected, IRQ_ENABLE all set, ``irq_err`` high and ERR_INFO.VALID read 1), with an APB write taking effect in the first reset cycle, and with an APB write in its access phase in the first reset cycle, which must not complete. The write is chosen at random among IRQ_ENABLE, CTRL, WEIGHT, SCRUB_INTERVAL, MASK_SHADOW, PART_CFG, UMON_BIND, MAINT_START_HI, COMMIT, LOCK_CMD, MAINT_CMD, CNT_CLEAR and ERR_CLEAR
   * - ``top_reset_engine_states_b2s4``, ``top_reset_port_states_b2s4``, ``top_reset_register_states_b2s4``
     - b2s4
     - 604, 605, 606
     - ``top_reset_engine_states``, ``top_reset_port_states`` and ``top_reset_register_states``
   * - ``top_reset_one_cycle_engines_b2s4``
     - b2s4
     - 607
     - the states of ``top_reset_engine_states`` with rst_n low for a single cycle, which the specification allows, with the same checks
   * - ``top_reset_one_cycle_ports_b2s4``
     - b2s4
     - 608
     - the states of ``top_reset_port_states`` and ``top_reset_register_states`` with rst_n low for a single cycle
   * - ``top_reset_epoch``
     - default
     - 609
     - Three resets, each at the first epoch end after the previous reset, with EPOCH_LEN 0, CTRL.AUTO_ALLOC_EN set and slots 0 and 1 bound to participating partitions 0 and 1: within two cycles of the epoch end, in the allocation engine's work, after the first, second or third STATUS read from the epoch end that gives ALLOC_BUSY 1, and in the cycle in which ``irq_epoch`` rises after the engine's commit. IRQ_STATUS.EPOCH and ALLOC_BUSY must read 0 24 cycles before each epoch end, counted from the last INIT_DONE, and the checks of ``top_reset_engine_states`` follow each reset. A long form (see `Long forms`_)
   * - ``top_reset_epoch_b2s4``
     - b2s4
     - 610
     - ``top_reset_epoch``, a long form
   * - ``top_perf_hit_latency``
     - default
     - 19
     - hit latency target
   * - ``top_perf_hit_bw``
     - default
     - 20
     - hit bandwidth target
   * - ``top_dr9_miss_bandwidth``
     - default
     - 21
     - miss bandwidth target
   * - ``top_dr5_quota_one_random``
     - m4
     - 22
     - random traffic at MSHR quota 1 under the watchdog
   * - ``top_dr9_miss_bandwidth_m4``
     - m4
     - 23
     - miss bandwidth at 4 MSHRs per bank, reported
   * - ``top_part_range``
     - p8
     - 24
     - partition IDs 8 to 15 on reads, writes and exclusive accesses: SLVERR, zero read data, error log, PART_ERR and ``irq_err``
   * - ``top_regs_p8``
     - p8
     - 25
     - ``top_regs`` with 8 partitions
   * - ``top_smoke_min``
     - min
     - 26
     - ``top_smoke``
   * - ``top_directed_min``
     - min
     - 27
     - ``top_directed``
   * - ``top_random_min``
     - min
     - 28
     - ``top_random``
   * - ``top_smoke_max``
     - max
     - 29
     - ``top_smoke``
   * - ``top_smoke_b2s4``
     - b2s4
     - 30
     - ``top_smoke``
   * - ``top_random_b2s4``
     - b2s4
     - 31
     - ``top_random``
   * - ``top_dr11_random_initial_state_b2s4``
     - b2s4
     - 32
     - ``top_dr11_random_initial_state``
   * - ``top_engine_random_b2s4``
     - b2s4
     - 33
     - ``top_engine_random``
   * - ``top_umon_counters_b2s4``
     - b2s4
     - 34
     - ``top_umon_counters`` where every set is sampled
   * - ``top_regs_min``
     - min
     - 324
     - ``top_regs``
   * - ``top_regs_b2s4``
     - b2s4
     - 325
     - ``top_regs``
   * - ``top_banks_interleave``
     - default
     - 313
     - bank interleaving in model order: a run of consecutive lines written in part and read back, one set index in every bank filled past its ways in alternation so that each bank evicts only its own lines, and bursts over 2 to 64 lines (INCR, narrow and unaligned, WRAP windows of two and four lines) written and read by two partitions, with every fill's ARID[5:4] naming the bank of its line
   * - ``top_banks_interleave_min``
     - min
     - 314
     - ``top_banks_interleave``
   * - ``top_banks_interleave_b2s4``
     - b2s4
     - 316
     - ``top_banks_interleave``
   * - ``top_banks_random``
     - default
     - 315
     - random traffic of three partitions with different masks over six runs of consecutive lines, with more long INCR bursts and a reordering, interleaving memory, then every line read back, with every fill's ARID[5:4] naming the bank of its line
   * - ``top_banks_random_b2s4``
     - b2s4
     - 317
     - ``top_banks_random``
   * - ``top_banks_random_b2s4_2``
     - b2s4
     - 318
     - ``top_banks_random``
   * - ``top_line_atomic_b2s4``
     - b2s4
     - 320
     - ``top_line_atomic``

Monitors and allocation at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Requests to one sampled set are issued one at a time, so that the model sees them in the order of the monitor.
Eleven of these tests are long forms, which ``make test`` leaves to ``make test-long``, and six of them run in CI in the coverage run (see `Long forms`_).

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_umon_counters``
     - default
     - 41
     - every slot's 17 counters against the model after mixed traffic on five ports with repeated, disabled and out-of-range bindings, after an epoch end, after a rebind, and after an EPOCH_LEN write below the running count, which must end the epoch within 8 cycles
   * - ``top_umon_counters_max``
     - max
     - 42
     - ``top_umon_counters``
   * - ``top_umon_counters_min``
     - min
     - 43
     - ``top_umon_counters``
   * - ``top_umon_counters_p8``
     - p8
     - 44
     - ``top_umon_counters``
   * - ``top_umon_counters_b1``
     - umon_b1
     - 45
     - ``top_umon_counters``
   * - ``top_umon_counters_s16``
     - umon_s16
     - 46
     - ``top_umon_counters``
   * - ``top_dr7_sampling_all_banks``
     - default
     - 47
     - DR-7 partitions that each use one bank only, with their counters as the model predicts and C6 not 0 in every bank
   * - ``top_dr7_sampling_all_banks_max``
     - max
     - 48
     - ``top_dr7_sampling_all_banks``
   * - ``top_alloc_epochs``
     - default
     - 49
     - active and shadow masks, ALLOC_BUSY, ALLOC_ERR and the counters against the model over six epochs of automatic allocation, with a pinned way, a repeated slot, a monitored partition without AUTO, minima above the pool, a recovery and ties
   * - ``top_alloc_epochs_min``
     - min
     - 50
     - ``top_alloc_epochs``
   * - ``top_alloc_epochs_b2s4``
     - b2s4
     - 58
     - ``top_alloc_epochs``, where the last epoch's pool holds only 4 ways, so slot 0 gets all of them and slot 1 none
   * - ``top_alloc_commit_fill``
     - default
     - 51
     - a software commit and an engine commit at an epoch end while a fill is in flight to a set whose ways change owner, with the read data, the victim and the downstream traffic against the model
   * - ``top_alloc_commit_fill_min``
     - min
     - 52
     - ``top_alloc_commit_fill``
   * - ``top_perf_realloc_stall``
     - default
     - 53
     - reallocation stall target (see `Measurements`_)
   * - ``top_isolation_umon``
     - default
     - 54
     - isolation target with the monitors running (see `Measurements`_)

Engines at the top level
~~~~~~~~~~~~~~~~~~~~~~~~

In the maintenance tests with traffic, the target lines sit in ways that only the target partitions allocate, and the ports read them through a partition with an empty mask, so that no target is evicted by traffic and the model follows every target exactly.
An INVALIDATE under traffic is given to the scoreboard as a write of the memory content of each line it drops, open from the command write until DONE is read.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_lock_relocate``
     - default
     - 43
     - a preload of a line held in another partition's way, relocated with clean and dirty victims and kept under pressure, and a read sent 0 to 30 cycles after the command returning the same data (DR-3)
   * - ``top_lock_all_ways``
     - default
     - 44
     - every way of a two-way mask locked in every set, with a third preload per set failing, read and write misses bypassing, and another partition's fills evicting no locked line
   * - ``top_lock_release_race``
     - default
     - 45
     - a release sent under random misses of the same partition to the locked sets, then one fill for two reads of a new line in each tested set
   * - ``top_lock_preload_vs_miss``
     - default
     - 46
     - DR-16 preloads sent 0 to 150 cycles into a port miss's fill, and port reads and writes sent into a preload's fill, with one fill, the line locked in the preloading partition's way and LOCK_FAIL_CNT 0
   * - ``top_lock_suspend``
     - default
     - 47
     - SUSPEND while idle, in the middle of a preload (the lines before it locked, none after) and in the middle of a release, and a PRELOAD ignored while the engine is busy
   * - ``top_lock_other_partition``
     - default
     - 48
     - a preload of a line that another partition holds locked fails and leaves the line locked by its owner
   * - ``top_lock_ranges``
     - default
     - 49
     - unaligned, one-line, empty and inverted ranges, and a range of 17 lines per set into a one-way mask (LOCK_FAIL_CNT 16 per set, OCC one per set)
   * - ``top_maint_ops``
     - default
     - 50
     - every operation and scope against dirty, clean, locked, locked dirty and absent lines and another partition's line in the same sets, in model order. Each combination of operation and scope takes its own tag, and the test requires its four present lines to be held by the combination's partition and the absent line to be absent before the command
   * - ``top_maint_traffic``
     - default
     - 51
     - range and partition operations under port reads of the same lines and writes of other lines in the sets, with memory holding every cleaned line when DONE is read
   * - ``top_maint_set_way_outside``
     - min
     - 52
     - SET_WAY naming a bank or way outside the build acts on nothing
   * - ``top_maint_partition_mask``
     - default
     - 53
     - partition operations while the partition's mask is committed four times, with the downstream traffic against the model
   * - ``top_maint_exclusive``
     - default
     - 54
     - an exclusive write whose line was evicted by maintenance by range, by set and way or by partition after the exclusive read succeeds
   * - ``top_engine_random``
     - default
     - 55
     - random traffic on five ports with at least 20 preloads, releases and maintenance commands mixed in, checked by the scoreboard
   * - ``top_engine_random_min``
     - min
     - 57
     - ``top_engine_random``
   * - ``top_reset_engines``
     - default
     - 56
     - three resets while the scrubber, the lock and maintenance engines and the ports are busy, then reset values, the counters, an empty cache and an access in the first cycle after the sweep
   * - ``top_maint_set_way_traffic``
     - default
     - 303
     - CLEAN, INVALIDATE and CLEAN_INVALIDATE by set and way while three ports read the target lines through an empty mask and two ports write other lines of the same sets, with the targets' write-backs, their data in memory when DONE is read, and their presence and data afterwards against the model
   * - ``top_maint_set_way_traffic_2``
     - default
     - 321
     - ``top_maint_set_way_traffic``
   * - ``top_maint_set_way_traffic_min``
     - min
     - 304
     - ``top_maint_set_way_traffic``
   * - ``top_maint_set_way_traffic_m4``
     - m4
     - 305
     - ``top_maint_set_way_traffic``
   * - ``top_maint_invalidate_dirty``
     - default
     - 306
     - INVALIDATE of clean and dirty lines by range, by set and way and by partition, with the ports idle and under the traffic of ``top_maint_set_way_traffic``: no write-back, and every later read of a dropped line returns what memory holds
   * - ``top_maint_invalidate_dirty_2``
     - default
     - 322
     - ``top_maint_invalidate_dirty``
   * - ``top_maint_invalidate_dirty_min``
     - min
     - 307
     - ``top_maint_invalidate_dirty``
   * - ``top_lock_suspend_walk``
     - default
     - 308
     - SUSPEND of a preload over misses, hits, relocations and lines locked by another partition, at a random point of its walk under a miss quota of 1 or 2: the lines that survive pressure are those that the model locks for one prefix of each bank's share of the walk, LOCK_FAIL_CNT and the fills follow those prefixes, each bank fetches at most 5 lines more than 16 cycles after the SUSPEND and none after DONE, and the locked lines give way to pressure after a RELEASE
   * - ``top_lock_suspend_walk_2``
     - default
     - 309
     - ``top_lock_suspend_walk``
   * - ``top_lock_suspend_walk_3``
     - default
     - 310
     - ``top_lock_suspend_walk``
   * - ``top_lock_suspend_walk_min``
     - min
     - 311
     - ``top_lock_suspend_walk``
   * - ``top_lock_suspend_walk_m4``
     - m4
     - 312
     - ``top_lock_suspend_walk``
   * - ``top_lock_suspend_walk_b2s4``
     - b2s4
     - 323
     - ``top_lock_suspend_walk`` with one-way masks. Each bank's share of 4 lines fits its engine queue, so the SUSPEND never cuts the walk and only the outcome of a completed walk is checked

Errors, counters and interrupts at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests inject errors through the array access of the harness, whose bit placement ``top_array_map`` checks.
The access reaches the SRAM macro models and, in builds whose arrays are small enough for flops, the flop form of the RAM wrapper through the same calls.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_array_map``
     - default
     - 40
     - the bit placement of the data and tag arrays on lines written into known ways of every bank, and a flipped bit seen by the row checks
   * - ``top_array_map_min``
     - min
     - 41
     - ``top_array_map``
   * - ``top_line_atomic``
     - default
     - 42
     - whole-line reads and writes of three lines per bank from five ports, with every read line one state of the line and at least 500 reads meeting writes in play
   * - ``top_ecc_data``
     - default
     - 60
     - single and double data errors in model order: correction and correction pass, poison, byte and full-word writes into a poisoned word, a corrected dirty victim and the error log
   * - ``top_ecc_tag``
     - default
     - 61
     - single and double tag errors in model order: in-flight correction with one extra cycle of hit latency, invalidation met by a read, a write and a fill pass, and OCC within the capacity
   * - ``top_dr8_poison_round_trip``
     - default
     - 62
     - DR-8 a dirty line with a double error written back with the word's strobes clear and refilled poisoned from the poison table until a whole-word write
   * - ``top_tag_stuck``
     - default
     - 63
     - DR-14 a stuck tag bit that adds one cycle to each of 20 single accesses and never blocks its set under traffic
   * - ``top_scrub_idle``
     - default
     - 64
     - one patrol without port traffic correcting, invalidating and logging planted errors in patrol order, and SCRUB_BUSY. The correctable tag error is in way 0 of set 0 of bank 1 (bank 0 at one bank), so that it is the event the log captures, the uncorrectable tag error in set 0 of bank 2 (set 1 of the last bank below three banks, so that it never shares a set with the first), the correctable data error in way 3 of set 0 of bank 0, and the uncorrectable data error in the last way of the last set of the last bank
   * - ``top_scrub_traffic``
     - default
     - 65
     - patrols under port traffic, with every planted error in an untouched line corrected and no uncorrectable error
   * - ``top_scrub_traffic_min``
     - min
     - 68
     - ``top_scrub_traffic``
   * - ``top_scrub_every_way``
     - default
     - 1101
     - a dirty line in every way of one set, each with a single error in word 0, then one patrol at SCRUB_INTERVAL 1 with the ports idle. Every way must then hold the model's data as codewords, and every line must read back (specification, section Scrubbing). Release 1.0 left the errors of ways 5, 8, 11 and 14 in the array (DR-21)
   * - ``top_scrub_every_way_interval8``
     - default
     - 1102
     - ``top_scrub_every_way`` at SCRUB_INTERVAL 8, at which the one patrol must correct every way as well
   * - ``top_scrub_every_way_b2s4``
     - b2s4
     - 1103
     - ``top_scrub_every_way`` at the proof build, where the set has 4 ways and one patrol at interval 1 corrects them all
   * - ``top_scrub_stuck_bit``
     - default
     - 1201
     - DR-21 two lines of bank 0, one dirty and one clean, each with a data bit stuck against its stored value (one of them a check bit), are read in a loop by ports 0 and 1 with 8 reads open on each. A patrol at SCRUB_INTERVAL 2 meets a single error planted in a line of partition 1 in every set of bank 0 that nothing else reads, and a clean by range and then a clean by partition run through the same engine queue. Every read must return the model's data, each command must set DONE within 4 patrols and 20,000 cycles, and every planted error must be corrected within as long again and in patrol order. The write-backs of both cleans must match the model's, ERR_CORR_CNT must reach at least the reads of the stuck lines and the planted errors, and SCRUB_BUSY must fall within 2,000 cycles of clearing SCRUB_EN. It failed on release 1.0 and passes on release 1.0.1
   * - ``top_scrub_stuck_bit_b2s4``
     - b2s4
     - 1202
     - ``top_scrub_stuck_bit`` at the proof build, where the range and the partition each hold a line in every set of both banks
   * - ``top_scrub_every_way_reads``
     - default
     - 1203
     - ``top_scrub_every_way`` under reads. Every way of set 5 of bank 0 holds a single error in another word, one of them in the check bits, in dirty and clean lines in turn, and every other set of bank 0 holds one in a line that only the patrol reaches. Ports 0 to 3 read the first quarter of the ways in a loop. The engine input has weight 15 and each port 1, because at equal weights the reads slow the patrol until it no longer meets errors faster than they drain. At SCRUB_INTERVAL 1 every error must be corrected within 4 patrols and 5,000 cycles, those that the ports do not read in patrol order, and ERR_CORR_CNT must reach the number planted. A further patrol after ERR_CLEAR must log nothing, and a clean by partition must write back the model's data. It failed on release 1.0 and passes on release 1.0.1
   * - ``top_scrub_every_way_reads_b2s4``
     - b2s4
     - 1204
     - ``top_scrub_every_way_reads`` at the proof build, where set 1 has 4 ways and the ports read one of them
   * - ``top_scrub_from_reset``
     - default
     - 1205
     - a patrol whose first request is due in the first cycle after INIT_DONE. SCRUB_INTERVAL 1 and SCRUB_EN are written in the first cycles of the reset sweep, and from the first cycle after reset port 4 presents reads of 8 lines in each bank while ports 0 to 3 read set 0 of every bank and set 1 of bank 0 in a loop. Tag entries given double errors before the reset must log nothing after it. SCRUB_BUSY must be 0 in every STATUS read before INIT_DONE and 1 in every read after the first one that shows INIT_DONE, and the first read must be taken in the first cycle of an address ready. Single data errors then planted in the lines of port 4, and a single tag error in an invalid way of their last set in each bank, must each be logged once (ERR_CORR_CNT exact, ERR_INFO one of them) and corrected, the data errors in patrol order
   * - ``top_scrub_from_reset_b2s4``
     - b2s4
     - 1206
     - ``top_scrub_from_reset`` at the proof build, with the lines of port 4 in sets 2 and 3
   * - ``top_ecc_traffic``
     - default
     - 66
     - single tag and data errors under random traffic and double errors in lines that are only read, with no data lost and no downstream, fatal or partition error
   * - ``top_array_map_b2s4``, ``top_ecc_data_b2s4``, ``top_ecc_tag_b2s4``, ``top_dr8_poison_round_trip_b2s4``, ``top_tag_stuck_b2s4``, ``top_scrub_idle_b2s4``, ``top_scrub_traffic_b2s4``, ``top_ecc_traffic_b2s4``
     - b2s4
     - 401 to 408
     - the tests of the same names without the suffix, in the build whose tag array is built from flops. Where a test names a set or way past this build, it takes the set of its line, and for an invalid way the highest way of the build. ``top_scrub_traffic`` and ``top_ecc_traffic`` keep their lines apart in a build whose sets do not fill a 4 KiB page by placing the quiet or read-only lines in the last set and keeping every burst inside one line. ``top_scrub_idle`` places its errors from the build's banks and sets (see its entry)
   * - ``top_dr6_tag_flip_fills_pending``
     - m4
     - 67
     - DR-6 a tag bit flipped in a set with four fills pending at 4 MSHRs per bank, with the set drained, the entry rewritten and the error logged
   * - ``top_poison_merge``
     - default
     - 301
     - partial writes into a word that the poison table marks while the line's fill is out (a partial write miss, a partial write merged behind a write miss, a write behind a read miss) answer SLVERR on B, and the word stays poisoned until a whole-word write. The model is told of the table's mark and holds the installs while the fill is out, so it predicts the responses and the error log, which is read over APB after each case from a cleared log: nothing for a write merged into the miss, and an uncorrectable data error at the installed line's way for the write that waits behind the read. The reads and byte writes of the word after the merge are compared with the model's log in the same way
   * - ``top_poison_merge_min``
     - min
     - 302
     - ``top_poison_merge``
   * - ``top_poison_direct_bypass``
     - default
     - 331
     - bypass writes of a partition with an empty mask into a word that the poison table marks: writes that set the word only in part answer SLVERR on B, log nothing and leave with the word's strobes clear while their other bytes reach memory, the word still fills poisoned, and a write of all its bytes clears the mark
   * - ``top_poison_direct_bypass_min``
     - min
     - 332
     - ``top_poison_direct_bypass``
   * - ``top_counters``
     - default
     - 70
     - OCC, HIT, MISS and WB against the model after misses, hits, evictions, bypasses, failed exclusive writes, preloads, a relocation, maintenance and CNT_CLEAR
   * - ``top_irq_sources``
     - default
     - 71
     - every IRQ_STATUS source set by its event, the outputs gated by IRQ_ENABLE and the bit cleared by a 1 (PART_ERR only at builds with fewer than 16 partitions)
   * - ``top_irq_sources_p8``
     - p8
     - 72
     - ``top_irq_sources``
   * - ``top_irq_sources_min``
     - min
     - 73
     - ``top_irq_sources``
   * - ``top_wb_error_traffic``, ``top_wb_error_traffic_2``
     - default
     - 531, 532
     - Failed write-backs of dirty victims under traffic. Partition 1 fills two set indices of every bank (both sets of each bank at the proof build) with target lines that five ports write and read at once. Each line has one writer port, so its content follows that port's AW order, and a quarter of the lines are only read. The first line of each set is written alone beforehand, so that it lies in way 0. The write-backs of about 40% of the lines, clean ones included, are armed to fail once, in turn with SLVERR and DECERR, and two dirty lines in way 0 get a double error in one data word, one of them armed to fail. A read through a partition whose mask is way 0 evicts the first target line alone, so that its failed write-back is the event that the log captures. Two other partitions then send random traffic over ``NUM_WAYS`` + 4 fresh lines of each target set and over lines of other sets, with one read of every fresh line mixed in, so that every target line is evicted exactly once whatever the order. The model evicts the same lines and predicts, compared exactly: the write-back of every dirty target line (strobes and data, with the poisoned word's strobes clear), no write for a clean one, ERR_INFO, ERR_ADDR, ERR_CORR_CNT and ERR_UNCORR_CNT (one DN_WB_ERR per failed write-back, one ECC_UNCORR_DATA per poisoned word read out), IRQ_STATUS, ``irq_err``, and OCC and WB of partition 1. The interrupt bits are then cleared one at a time, with ``irq_err`` checked against IRQ_ENABLE, and the log with ERR_CLEAR. Every target line is read once, beside traffic on other sets, and the data and response of each beat must match the model: the old memory content where the write-back failed, the written data where it succeeded, and SLVERR on the beat of a word that the poison table marks, a failed write-back included. Each line must be filled once, and nothing may be logged. A second round writes most lines again, arms a new set of failures and evicts and reads them in the same way, and there the log must hold the line of the first failed B that the memory sent. HIT and MISS are not checked, because merges into a miss under traffic make them depend on timing
   * - ``top_wb_error_traffic_b2s4``, ``top_wb_error_traffic_b2s4_2``
     - b2s4
     - 533, 534
     - ``top_wb_error_traffic`` at the proof build, with every burst inside one line
   * - ``top_wb_error_forward``
     - default
     - 535
     - A full eviction buffer entry whose write fails is forwarded into the next miss of its line, in model order. A dirty line in way 0 is evicted through a partition whose mask is way 0, memory answers its write-back after 400 cycles with SLVERR (three cases) or DECERR (three cases), and a read, a partial write or a full-line write of the line is issued as soon as the evicting read has its answer. The test requires that access to be answered before the failed B. The model is told that the miss finds the full entry, so it predicts no fill and the written data in the line (interface specification, Order of fills and write-backs), installed clean after the read and dirty after a write. The access's data or BRESP, the downstream traffic, the error log (DN_WB_ERR of the line) and ``irq_err`` are compared. The line is then evicted once more, written back only where a write made it dirty, and read from memory: the old content after the read, since the forwarded data was lost, and the written data after a write
   * - ``top_wb_error_forward_b2s4``
     - b2s4
     - 536
     - ``top_wb_error_forward``

Counterexamples of the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test sends the trace of one counterexample of the protocol models, as described in Protocol models, section Counterexamples and directed tests, which also gives the stimulus and the expected result in full.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_model_cex_1``
     - default
     - 201
     - two dirty evictions in one bank a few cycles apart, from a read miss and a full-line write miss
   * - ``top_model_cex_1_min``
     - min
     - 224
     - ``top_model_cex_1``
   * - ``top_model_cex_2``
     - default
     - 202
     - reads of four victims from an empty mask around their write-back B
   * - ``top_model_cex_3``
     - default
     - 203
     - a write from an empty mask merged into the MSHR of a write miss of its line
   * - ``top_model_cex_4``
     - default
     - 204
     - DR-2 a read behind a bypass write with an overtaking memory
   * - ``top_model_cex_5``
     - default
     - 205
     - DR-2 a read of a dirty victim around the pass that evicts it
   * - ``top_model_cex_6``
     - default
     - 206
     - DR-4 12 to 18 requests to one missing line from two ports
   * - ``top_model_cex_7``
     - default
     - 207
     - DR-10 ``top_model_cex_1`` in every bank at once
   * - ``top_model_cex_8``
     - default
     - 208
     - a read of a line with a full and a newer partial eviction buffer entry
   * - ``top_model_cex_9``
     - default
     - 209
     - ``top_model_cex_2`` with dirty evictions needing entries while the Bs return
   * - ``top_model_cex_10``
     - default
     - 210
     - a preload of a line that another partition's miss is fetching
   * - ``top_model_cex_11``
     - default
     - 211
     - a write behind a read target waiting for the fill pass
   * - ``top_model_cex_12``
     - default
     - 212
     - a read miss waiting for the B of a bypass write of its line
   * - ``top_model_cex_13``
     - default
     - 213
     - two partial writes of one line from an empty mask going downstream in order
   * - ``top_model_cex_14``
     - default
     - 214
     - writes of one queue around a reject for quota or for a full MSHR table keeping their order
   * - ``top_model_cex_14_m4``
     - m4
     - 223
     - ``top_model_cex_14``
   * - ``top_model_cex_15``
     - default
     - 215
     - DR-1 two misses of one line 0 to 6 cycles apart, one fill and one way
   * - ``top_model_cex_15_min``
     - min
     - 225
     - ``top_model_cex_15``
   * - ``top_model_cex_16``
     - default
     - 216
     - DR-3 stores and a read of a line around its eviction
   * - ``top_model_cex_17``
     - default
     - 217
     - DR-5 a second miss at quota 1 around the first one's last response
   * - ``top_model_cex_18``
     - default
     - 218
     - a read right behind the fill pass that installs its line, one fill and one way
   * - ``top_model_cex_18_min``
     - min
     - 226
     - ``top_model_cex_18``
   * - ``top_model_cex_19``
     - default
     - 219
     - a write and a read right behind the fill pass that installs their line
   * - ``top_model_cex_20``
     - default
     - 220
     - a read hit around the fill pass that chooses between two dirty ways
   * - ``top_model_cex_21``
     - default
     - 221
     - the writes of ``top_model_cex_14`` 0 to 8 cycles apart while the first is blocked
   * - ``top_model_cex_22``
     - default
     - 222
     - hits behind a fill pass with a dirty victim and behind byte and full-word stores
   * - ``top_victim_register_rush``
     - default
     - 411
     - DR-10 48 rounds of full-line write misses with dirty victims from five ports into distinct sets, landing two ports per bank, every port of a slot in one bank, or in random banks, so that fill passes with dirty victims follow each other in one bank while other banks hold the buffer's write port, with the write-backs and memory against the model after every round
   * - ``top_victim_register_rush_m4``
     - m4
     - 412
     - ``top_victim_register_rush``
   * - ``top_partial_write_pairs``
     - default
     - 413
     - DR-3 two stores to disjoint bytes of one resident dirty line from two ports 0 to 6 cycles apart (in one word, in two words, a byte and a full word, seven bytes and the eighth), the line read back in model order after each pair, then three byte stores one cycle apart and a clean compared with memory
   * - ``top_partial_write_pairs_min``
     - min
     - 414
     - ``top_partial_write_pairs``
   * - ``top_fill_same_set``
     - default
     - 419
     - Bursts that meet a fill of their own set, in model order, in a set full of dirty lines with fills answered in 300 cycles. A partial write misses on X, and while its fill is out port 2 sends with one ID a burst of two lines whose first line misses in the same set, a hit on the oldest line of the set and a read of X, which merges into X's miss, while port 3 hits a third line of the set with another ID. The test requires every one of these bursts to be accepted at least 100 cycles before X's data returns. The hits come before X's fill pass and move its victim, so the model holds the installs until the fills and takes the hits first. The responses and data of every burst (those of one ID in AR order), the write-backs of the victims and the set read back afterwards are compared with the model
   * - ``top_fill_same_set_b2s4``
     - b2s4
     - 420
     - ``top_fill_same_set``, then a write burst from line L to the next line of L's set (nine lines, partial strobes in each), with its W beats held before that line until the fill of L has installed L and evicted that very line and its write-back has its B. The later line request must miss on the line its own burst evicted (one write-back and then one fill of it), and the response, the downstream traffic and the nine lines read back are compared with the model, which installs the earlier misses before that line request. The default build has too many sets for one burst to reach a set twice, and the test skips this part there
   * - ``top_release_mix``
     - default
     - 501
     - Every feature at once under the scoreboard. Five ports send random bursts with exclusive pairs while the test commits masks (empty ones included) and quotas, runs the allocation engine with 4 participants, preloads, releases and suspends lines, runs maintenance by range, set/way and partition, injects single and double errors into tag entries and data words with the scrubber toggled, changes weights, holds back every channel and answers some downstream reads and writes with errors. Lines that lose data by the specification (invalidation, uncorrectable errors, failed downstream writes) lie in sets or partitions that no port write reaches, so the scoreboard stays exact. After the traffic a patrol must leave every tag row and every data word of a valid way a codeword, a clean must leave memory at values the scoreboard allows, every line is read back, the registers are checked for sanity, and a short run in model order follows against a reset model. The test found two checkers stricter than the specification: a write completion of the eviction buffer carrying EXOKAY for an exclusive write that became a bypass write, and the occupancy bound after an uncorrectable tag entry
   * - ``top_release_mix_b2s4``
     - b2s4
     - 502
     - ``top_release_mix`` at the proof build, with 2 participants of the allocation engine
   * - ``top_release_mix_kept``, ``top_release_mix_kept_2``
     - default
     - 503, 504
     - ``top_release_mix`` with no traffic partition's mask ever emptied, two seeds
   * - ``top_release_mix_kept_3``
     - default
     - 1001
     - ``top_release_mix_kept`` on the seed of the seed sweep at which the final patrol of release 1.0 left a single data error in the array (DR-21)
   * - ``top_release_mix_kept_b2s4``, ``top_release_mix_kept_b2s4_2``
     - b2s4
     - 505, 506
     - ``top_release_mix_kept`` at the proof build, two seeds
   * - ``top_release_exclusive_bypass``
     - default
     - 507
     - Partition 0's mask emptied by COMMIT, then an exclusive read of one beat of an uncached line and an exclusive write of it from the same port and ID. The read must return EXOKAY, the write must go downstream as one bypass write and return EXOKAY, and a second exclusive write must return OKAY (specification, sections Exclusive accesses and Lookup and allocation). Before the eviction buffer checker allowed EXOKAY on a write completion, its ``wdone_is_write`` assertion ended the run at the downstream B
   * - ``top_release_exclusive_bypass_b2s4``
     - b2s4
     - 508
     - ``top_release_exclusive_bypass``
   * - ``top_release_occ_after_tag_error_b2s4``
     - b2s4
     - 509
     - Partition 0 fills all 32 lines, then the tag entry of one line has its valid bit and a tag bit flipped. The first read of the line must return SLVERR, and the entry is invalidated without a decrement of OCC because its stored valid bit reads 0 (specification, section Ownership and counters). The second read refills the line, so OCC[0] must read 33 and ERR_UNCORR_CNT 1. Before the counter checker allowed a row of ways per uncorrectable tag event above the capacity, its ``a_occupancy_within_capacity`` assertion ended the run at the refill
   * - ``top_progress_starvation``
     - default
     - 417
     - Ports 1 to 4 keep bank 0 full of read misses of partition 0, each with up to twice ``MSHRS_PER_BANK`` reads open, while port 0 sends 64 misses of partition 1 into the same bank one at a time, reads and one-beat partial writes in turn. Its first 32 bursts follow each other back to back, so that port 0 always has a request waiting, and the last 32 are sent 0 to 7 cycles after a fill of bank 0 returns on the master port. The partitions own disjoint halves of the ways, and fills are answered in 300 cycles. The test runs three phases, at the reset weights, at weight 4 for ports 1 to 4, and at weight 15 for them. Each wait of port 0 (AR handshake to the first R beat, AW handshake to B) must stay within the bound on a burst's wait that the reservation of freed entries brings, LINE + L x UNIT with L = 1, which the test computes from the build, the weights and the longest downstream answer that it sees on the master port. The fills of bank 0 sent after port 0's handshake and ahead of its own fill must number at most the weights of the other sources (one round before its request reaches the bank), plus the 5 units that the sources ahead of it in the wait order may take, plus one fill allocated before the handshake. The data is checked by the scoreboard, the downstream traffic against the model, and every seventh line of port 0 is read back in model order. The number of times a request is refused is not visible at the ports, and the fills sent ahead of it stand for it. On the design before the reservation change it measured, in 129,896 cycles: at the reset weights a longest wait of 595 cycles for a read and 571 for a write, with at most 8 fills ahead (11 allowed). At weight 4, 1,593 and 1,230 cycles, with up to 68 fills ahead of one read and 11 of the 64 bursts past the 23 allowed, so the test fails. At weight 15, 986 and 937 cycles, with at most 42 fills ahead (67 allowed). The cycle bound, between 3.9 and 6.8 million cycles, was never approached
   * - ``top_progress_starvation_m4``
     - m4
     - 418
     - ``top_progress_starvation`` at 4 MSHRs per bank. On the design before the reservation change it measured at the reset weights a longest wait of 952 cycles for a read and 634 for a write with at most 9 fills ahead (11 allowed), and at weight 4, 1,585 and 1,250 cycles with at most 19 (23 allowed). At weight 15 the progress checker ended the run in cycle 130,949 (``write_within_bound``), with a write of port 0 open for 7,305 counted cycles against its bound of 7,304 (L = 1, M = 310)
   * - ``top_progress_quota``
     - default
     - 441
     - Ports 1 to 4 keep the MSHR quota of partition 0 in bank 0 used with read misses into sets 0 to 127 of that bank, each port with one or two reads queued and up to 8 open, while port 0 sends 32 misses of the same partition into sets of its own in bank 0, one at a time, reads and one-beat partial writes in turn. Its first 16 bursts follow each other back to back, and the last 16 are sent 0 to 7 cycles after a fill of bank 0 returns on the master port, when a quota unit is about to be freed. Fills are answered in 200 cycles. The test runs three phases: quota 2 at the reset weights, quota 2 at weight 15 for ports 1 to 4, and quota 1 at the reset weights. Each wait of port 0 (AR handshake to the first R beat, AW handshake to B) must stay within the burst bound of the interface specification (Fairness and progress), LINE + L x UNIT with L = 1, which the test computes from the build, the weights and the longest downstream answer that it sees on the master port, and a burst still open past that bound ends the run. The fills of bank 0 sent after port 0's handshake and ahead of its own fill must number at most the weights of the other sources, plus the 5 units that the sources ahead of it in the wait order may take, plus one fill allocated before the handshake (11 at the reset weights, 67 at weight 15). The data is checked by the scoreboard, the downstream traffic and memory against the model, and one line of port 0 is read back in model order. On the design before the wait order it failed in cycle 31,941: in the first phase port 0 waited at most 860 cycles, and in the second phase its first read, and reads of ports 3 and 4, were still open after 6,281 counted cycles while ports 1 and 2 were answered, and ``read_within_bound`` of the progress checker ended the run. The test's own bound (3.1 to 5.9 million cycles) was not reached. With the wait order it passed in 112,715 cycles, with longest waits of 849 and 850 cycles (quota 2, reset weights), 857 and 850 (weight 15) and 1,280 and 1,283 (quota 1), and at most 5, 6 and 5 fills ahead
   * - ``top_progress_quota_m4``
     - m4
     - 442
     - ``top_progress_quota`` at 4 MSHRs per bank. On the design before the wait order it failed in the same way in cycle 31,509, with port 0's first read of the second phase open for 5,849 counted cycles. With the wait order it passed with the same waits and fills ahead as at the default build, since the quota and not the MSHR count limits the partition
   * - ``top_progress_eb``
     - default
     - 443
     - Ports 1 and 2 send full-line bypass writes of partition 2, whose mask is empty, to every bank, and ports 3 and 4 full-line write misses of partition 3, whose mask is one way, into sets 0 to 63 of every bank that hold one of their dirty lines, so that every miss makes a dirty victim. Each of these ports keeps one or two bursts queued and up to 8 open, which keeps the 16-entry eviction buffer full. Memory answers writes in 300 cycles. Port 0 sends 32 bursts into bank 0 one at a time, the first 16 back to back and the last 16 sent 0 to 7 cycles after a B returns on the master port, when a buffer entry is about to be freed. The test runs four phases: port 0's bypass writes of partition 2 at the reset weights and at weight 15 for ports 1 to 4, then its full-line write misses of partition 1 (one way) that evict its own dirty lines, at the same two weight settings. Each wait of port 0 (AW handshake to B) must stay within the burst bound computed as in ``top_progress_quota``. The master writes sent after port 0's handshake and ahead of its own bypass write or write-back are counted and printed but not checked, because the order bound for buffer entries counts only entries taken as the last free one, which the ports do not show. The downstream writes and memory are checked against the model after each phase. On the design before the wait order it failed in cycle 13,059 of the first phase: port 0 waited at most 1,884 cycles, and a bypass write of port 2 was still open after 11,853 cycles when ``write_within_bound`` of the progress checker ended the run. With the wait order it passed in 209,586 cycles. Port 0 waited at most 638 and 639 cycles for its bypass writes, with at most 17 and 18 master writes ahead of each, and at most 3,205 and 3,147 cycles for its dirty-victim misses, with up to 163 and 156 master writes sent between its handshake and the write-back of its victim
   * - ``top_progress_eb_m4``
     - m4
     - 444
     - ``top_progress_eb`` at 4 MSHRs per bank. On the design before the wait order it failed in cycle 11,624 of the first phase, with a bypass write of port 0 open for 5,247 counted cycles (``write_within_bound``), after its earlier writes had waited up to 4,200 cycles. With the wait order it passed in 140,539 cycles, with longest waits of 640, 644, 1,562 and 1,588 cycles in the four phases and at most 17, 18, 76 and 79 master writes ahead

Cover point tests at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests reach cover points that no other harness test reached.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_cover_weights``
     - default
     - 80
     - WEIGHT read back after writing every field as 0 and then as 15, and under each setting random traffic on five ports with long bursts and cleans over 1,024-line ranges, checked by the scoreboard, with every line read back at the end

Meetings on one line at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the order of two requests is free, these tests tell the order from what the ports or the memory show and take the expected values of that order from the reference model.
Each sweeps the distance between the requests, and none confirms which cycle of the bank the second request reached.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_collide_exclusive``
     - default
     - 601
     - An exclusive read of port 1 and a normal write of port 2 to the same 16 bytes, sent 0 to 3 cycles apart in either order, on a resident line and on an absent one. The read's data must be the line before or after the write, and the model, given that order, predicts the exclusive write that follows: EXOKAY when the write came first, OKAY and no change when it came between the pair. Then the exclusive write races a normal write of half its bytes and the next 8, and its BRESP gives the order in which the line read back must hold them. On an absent line the later request merges into the earlier one's miss, and the counters are compared with the model at the end
   * - ``top_collide_exclusive_b2s4``
     - b2s4
     - 602
     - ``top_collide_exclusive``
   * - ``top_collide_maint_miss``
     - default
     - 603
     - CLEAN, INVALIDATE and CLEAN_INVALIDATE by range written 0 and 200 cycles after the fill of a read miss or of a partial write miss of the same line left, with fills answered in 300 cycles. DONE must not be read before the fill's data can have arrived, the write-backs must be those of the installed line (the merged write's bytes included), a clean's data must be in memory when DONE is read, and a read afterwards must hit after CLEAN and miss after the others
   * - ``top_collide_maint_miss_b2s4``
     - b2s4
     - 604
     - ``top_collide_maint_miss``
   * - ``top_collide_relocate_write``
     - default
     - 605
     - a partial port write of a line held dirty or clean in partition 1's ways, sent from 6 cycles before to 18 cycles after the LOCK_CMD write of a PRELOAD by partition 0 that relocates it, with a clean or dirty victim. Both orders end in the same state, which the model gives: BRESP OKAY, the line locked, owned by partition 0, dirty and in its ways, LOCK_FAIL_CNT 0, no fill, the victim's write-back, the line read back, and the write-back of a clean afterwards
   * - ``top_collide_relocate_write_b2s4``
     - b2s4
     - 606
     - ``top_collide_relocate_write``, with a RELEASE after each line so that the few sets keep an unlocked way
   * - ``top_collide_correction_write``
     - default
     - 607
     - A single error in one data word of a resident line, found by a read, and a write of another whole word of the line sent 0 to 8 cycles after the read. The stored row must then be the codeword of the model's line, the read must return one state of the line, a read and a clean afterwards follow the model, and ERR_INFO and ERR_CORR_CNT must give exactly one correctable data error at the line's way. Then the first 8 ways of set 0 of every bank (all ways of the first two sets at the b2s4 build) hold a line with a single error each, the scrubber is enabled at an interval of 64 cycles, and at each of those patrol steps the line of one bank is written from 12 cycles before to 12 cycles after the step's expected cycle. Every row must be a codeword of the model's line afterwards, the error log must count one event per planted error with the first in patrol order captured, and the written lines are read back
   * - ``top_collide_correction_write_b2s4``
     - b2s4
     - 608
     - ``top_collide_correction_write``
   * - ``top_collide_fill_error_merge``
     - default
     - 609
     - A partial write miss whose fill is answered SLVERR or DECERR, with a write and then a read of other ports merged into its miss. All three must answer SLVERR, with one fill, no downstream write, one DN_FILL_ERR in the log, nothing installed and memory unchanged. A write that waits behind a failing read miss must be performed afterwards as a miss of its own (OKAY, a second fill, the line installed with its bytes). A CLEAN_INVALIDATE by range or a PRELOAD that meets a failing read miss must complete, the maintenance leaving the line absent, and the preload either fetching the line itself (LOCK_FAIL_CNT 0, two fills) or failing (LOCK_FAIL_CNT 1, one fill), which the test reports
   * - ``top_collide_fill_error_merge_b2s4``
     - b2s4
     - 610
     - ``top_collide_fill_error_merge``
   * - ``top_collide_invalidate_write``
     - default
     - 611
     - INVALIDATE and CLEAN_INVALIDATE of a dirty line, by range and by set and way, while a partial port write of the line is sent 0 to 15 cycles after the command starts. The downstream traffic must be exactly that of one order in the model (the write's bytes dropped or written back with the line, or the write a miss of its own after the invalidation), and the line read back, the counters and a clean's data in memory at DONE must follow that order
   * - ``top_collide_invalidate_write_b2s4``
     - b2s4
     - 612
     - ``top_collide_invalidate_write``

The table below lists the places where the interface specification lets requests meet on one line or resource, and the tests that create each meeting.
A test is named where its code was read and found to send the requests within the window where they meet and to check the outcome that the specification gives, against the reference model or the specification itself.
Unit tests are named only where no top-level test creates the meeting.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Meeting
     - Interface specification
     - Tests
   * - two ports on one line, reads never a mix of two states
     - Ordering and outcome
     - ``top_line_atomic``, ``top_line_atomic_b2s4`` (at least 500 reads with writes in play), ``top_partial_write_pairs`` (stores 0 to 6 cycles apart), ``top_dr3_store_then_fill_one_way``
   * - one port, two requests to one bank, around a reject
     - Ordering and outcome
     - ``top_model_cex_14``, ``top_model_cex_14_m4``, ``top_model_cex_21``
   * - another port's write between two line requests of one burst
     - Ordering and outcome
     - allowed, not required: the scoreboard checks each line request of a burst on its own in the random tests, and no test asserts that such a write fell between them
   * - a write behind a read of its line in flight
     - Ordering and outcome, Lookup and allocation
     - ``top_model_cex_11``, ``top_poison_merge``, ``top_collide_exclusive`` (absent line)
   * - a request and a fill in flight for its line
     - Ordering and outcome
     - ``top_dr1_two_reads_same_line``, ``top_model_cex_15``, ``top_dr4_target_overflow``, ``top_model_cex_6``, ``top_model_cex_18``, ``top_model_cex_19``, ``top_fill_same_set``
   * - a request and an eviction of its line
     - Ordering and outcome, Order of fills and write-backs
     - ``top_dr2_read_behind_eviction``, ``top_model_cex_5``, ``top_model_cex_2``, ``top_model_cex_9``, ``top_model_cex_16``
   * - a fill behind a write-back or bypass write of its line
     - Order of fills and write-backs
     - ``top_dr12_bypass_write_after_victim``, ``top_model_cex_4``, ``top_model_cex_8``, ``top_model_cex_12``, ``top_model_cex_13``
   * - maintenance of a present line under port reads
     - Ordering and outcome, Maintenance
     - ``top_maint_traffic``, ``top_maint_set_way_traffic`` and its builds
   * - maintenance by range and a miss in flight for its line
     - Ordering and outcome, Maintenance
     - ``top_collide_maint_miss``, ``top_collide_maint_miss_b2s4``
   * - INVALIDATE or CLEAN_INVALIDATE and a port write of the line
     - Ordering and outcome, Maintenance
     - ``top_collide_invalidate_write``, ``top_collide_invalidate_write_b2s4``
   * - two exclusive pairs on one line
     - Ordering and outcome, Exclusive accesses
     - ``top_exclusive`` (exclusive writes 2 to 4 cycles apart, exactly one EXOKAY)
   * - an exclusive pair and a normal write of another port
     - Exclusive accesses
     - ``top_exclusive`` (in model order), ``top_collide_exclusive``, ``top_collide_exclusive_b2s4``
   * - exclusive accesses performed in several banks in one cycle
     - Exclusive accesses
     - ``frontend_xmon``, ``frontend_xmon_two_banks`` (unit); no top-level test places them in one cycle
   * - an exclusive write after eviction or maintenance of its line, and one that becomes a bypass write
     - Exclusive accesses
     - ``top_exclusive``, ``top_maint_exclusive``, ``top_release_exclusive_bypass``
   * - a preload and a miss in flight for its line, in both orders
     - Ordering and outcome, Lock and preload
     - ``top_lock_preload_vs_miss``, ``top_model_cex_10``
   * - a relocating preload and a port read or write of the line
     - Lock and preload
     - ``top_lock_relocate`` (reads), ``top_collide_relocate_write``, ``top_collide_relocate_write_b2s4`` (writes)
   * - a miss and a locked line
     - Ordering and outcome
     - ``top_lock_all_ways``
   * - a release sweep and misses to the same sets
     - Ordering and outcome
     - ``top_lock_release_race`` (the meeting is not confirmed, see `Known weaknesses`_)
   * - SUSPEND and a running preload or release, and a PRELOAD written while busy
     - Lock and preload
     - ``top_lock_suspend``, ``top_lock_suspend_walk`` and its builds
   * - MAINT_CMD written while a command runs
     - Maintenance
     - ``engine_maint_ignore`` (unit); no top-level test
   * - a mask commit and a fill in flight
     - Ordering and outcome, Way masks
     - ``top_mask_commit``, ``top_alloc_commit_fill``, ``top_alloc_commit_fill_min``
   * - a software commit and an allocation engine commit in one cycle
     - Way masks
     - ``regs_commit_race`` (unit); at the top level ``top_alloc_commit_fill`` makes both commits, not in one cycle
   * - a mask commit during a partition maintenance or a preload
     - Maintenance, Lock and preload
     - ``top_maint_partition_mask``; ``top_mask_storm`` (preloads, checked only by the scoreboard and DONE)
   * - a failing fill and the requests merged into its miss
     - Responses and their causes
     - ``top_collide_fill_error_merge``, ``top_collide_fill_error_merge_b2s4``; ``top_random`` allows SLVERR there but checks no merge
   * - a poison table mark and the writes merged into the fill
     - Poison table
     - ``top_poison_merge``, ``top_poison_merge_min``, ``top_poison_direct_bypass``
   * - an uncorrectable tag entry met by a read, a write or a fill pass
     - Tag errors
     - ``top_ecc_tag``, ``top_dr6_tag_flip_fills_pending``, ``top_release_occ_after_tag_error_b2s4``
   * - a correction pass and a port write of the line
     - Data errors and poison, Ordering and outcome
     - ``top_collide_correction_write``, ``top_collide_correction_write_b2s4``
   * - a scrub request and a port write of its line
     - Scrubbing
     - ``top_collide_correction_write``, ``top_collide_correction_write_b2s4``; ``top_scrub_traffic`` keeps its errors in untouched lines
   * - error events and ERR_CLEAR, or RW1C clears, in one cycle
     - Error log, Access rules
     - ``regs_error_log``, ``regs_status`` (unit)
   * - CNT_CLEAR and counter events
     - Ownership and counters
     - ``regs_counters`` (unit)
   * - an epoch end, a UMON_BIND write or an EPOCH_LEN write and monitor events
     - Counters and epochs
     - ``top_umon_counters`` (a rebind and a length below the running count), ``umon_ctr_random``, ``umon_ctr_epoch`` (events in the cycle of an epoch end and of a bind write)
   * - reset and traffic or engines in flight
     - Reset
     - ``top_reset_traffic``, ``top_reset_access``, ``top_reset_engines``
   * - a write that waits behind a read whose fill fails
     - not stated: the write waits for an install that never comes
     - ``top_collide_fill_error_merge``, which requires the write to be performed afterwards as a miss of its own
   * - maintenance or a preload waiting for a miss whose fill fails
     - not stated, for the same reason
     - ``top_collide_fill_error_merge``, which requires completion and accepts a preload that fetches the line or fails
   * - LOCK_START, LOCK_END, MAINT_START or MAINT_END written while a command runs
     - not stated: whether the engine takes them at the start of the command
     - none
   * - SCRUB_INTERVAL written while the scrubber runs
     - not stated
     - none
   * - a preload and maintenance of one line at once
     - follows from the serialization point, with the lock, maintenance and scrub engines sharing the engine input of a bank
     - ``top_engine_random`` mixes them under the scoreboard, which does not see lock state; no test checks the outcome

Writes with every strobe clear at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write line request whose strobes are all clear changes no byte and is a write in every other respect: lookup, allocation, dirty bit and exclusive monitor (interface specification, sections Bursts and line requests, Lookup and allocation, and Replacement).
These tests send such writes on each path on which the block handles a write: a hit, a miss alone, a miss with a read merged behind it, a write merged into a preload's miss, a miss forwarded from the eviction buffer, a bypass write, and a fill pass that bypasses allocation.
Expected traffic, data, responses and counters come from the reference model in model order.
Where a request or a command must meet a fill, the memory answers fills in 300 cycles, and the test checks afterwards that the fill returned after the meeting.
In the bypass tests the memory answers writes in 60 cycles, so that a port B sent before the downstream B is seen.
Every wait has a cycle limit well inside the harness's watchdog, and where a request meets a fill, a transaction still open 3,000 cycles after the fill returned fails the test with the downstream writes of the line.

In the tests whose fill passes bypass allocation, each case requires exactly one downstream write of the line, with every strobe clear unless a write that sets some merged behind, sent after the fill returned, BRESP OKAY with the port's B after that write's B, and a whole-line write of the same port and ID to another line, issued behind it, answered OKAY after it.
In the four miss tests and the hit test, each case ends with CLEAN by range of the line, which must write the line back once with all 64 strobes and the model's data, have that write's B before MAINT_STATUS.DONE is read, and leave WB of the line's owner one higher.
Every directed case also compares the downstream traffic and OCC, HIT, MISS and WB of every partition with the model.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_zero_strobe_bypass_commit``
     - default
     - 701
     - Partition 2's mask is committed empty 30 cycles after the fill of a zero-strobe write of port 1 left, first for a one-beat INCR write at byte 16 of the line, then for a whole-line write. The line read back afterwards misses and holds memory's data
   * - ``top_zero_strobe_bypass_commit_b2s4``
     - b2s4
     - 702
     - ``top_zero_strobe_bypass_commit``
   * - ``top_zero_strobe_bypass_locked``
     - default
     - 703
     - Every way of the line's set is locked by partition 1 with one single-line PRELOAD each, before the zero-strobe write of partition 0, and then while its fill is out (fills answered in 300 + 100 x ``NUM_WAYS`` cycles for that case). LOCK_FAIL_CNT must be 0 after each preload, and a RELEASE ends each case
   * - ``top_zero_strobe_bypass_locked_b2s4``
     - b2s4
     - 704
     - ``top_zero_strobe_bypass_locked``
   * - ``top_zero_strobe_bypass_read``
     - default
     - 705
     - A whole-line read of port 2 and partition 0 merges behind the zero-strobe write of partition 2 while the fill is out, and partition 2's mask is then committed empty. The read must be answered with the model's data, which is the line as memory holds it, with its address before the fill returned and its last beat after
   * - ``top_zero_strobe_bypass_read_b2s4``
     - b2s4
     - 706
     - ``top_zero_strobe_bypass_read``
   * - ``top_zero_strobe_bypass_merged_write``
     - default
     - 721
     - As ``top_zero_strobe_bypass_commit``, with a whole-line write of port 3 that sets some strobes merged behind the zero-strobe write before the commit. The one downstream write must carry that write's strobes and data, both ports' B must come after its B, and the line read back must hold the merged bytes. This checks the model's bypassing fill pass on a case that needs no zero-strobe rule
   * - ``top_zero_strobe_bypass_merged_write_b2s4``
     - b2s4
     - 722
     - ``top_zero_strobe_bypass_merged_write``
   * - ``top_zero_strobe_direct_bypass``
     - default
     - 719
     - Partition 2's mask is empty at the lookup, so the zero-strobe write is a bypass write. No fill may be sent, and the downstream write and the B are checked as for a fill pass that bypasses
   * - ``top_zero_strobe_direct_bypass_b2s4``
     - b2s4
     - 720
     - ``top_zero_strobe_direct_bypass``
   * - ``top_zero_strobe_miss``
     - default
     - 707
     - A 4-beat INCR write of a whole line with WSTRB 0 on every beat, then a one-beat write, each to an absent line of partition 0. Each must be answered OKAY after one fill
   * - ``top_zero_strobe_miss_b2s4``
     - b2s4
     - 708
     - ``top_zero_strobe_miss``
   * - ``top_zero_strobe_miss_read``
     - default
     - 709
     - A whole-line read of port 2 merges behind a zero-strobe write miss while the fill is out. The read's data and responses must be the model's, with its address before the fill returned and its last beat after
   * - ``top_zero_strobe_miss_read_b2s4``
     - b2s4
     - 710
     - ``top_zero_strobe_miss_read``
   * - ``top_zero_strobe_miss_preload``
     - default
     - 711
     - A zero-strobe write of partition 0 merges into the miss entry of a PRELOAD of partition 0 while the fill is out. BRESP must be OKAY, LOCK_FAIL_CNT 0 and the line locked. The model performs the write before the preload, which gives the same fill, way, ranks and counts, so a write that waited for the fill pass instead of merging would count as a hit and fail the counter check. A RELEASE ends each case
   * - ``top_zero_strobe_miss_preload_b2s4``
     - b2s4
     - 712
     - ``top_zero_strobe_miss_preload``
   * - ``top_zero_strobe_miss_forward``
     - default
     - 713
     - A dirty line is evicted through a one-way partition while the memory holds the write-back's B for 400 cycles, and a zero-strobe write of the line is sent before that B. The full buffer entry is forwarded into the miss, so no fill may be sent, and the line read back afterwards must hold the forwarded data
   * - ``top_zero_strobe_miss_forward_b2s4``
     - b2s4
     - 714
     - ``top_zero_strobe_miss_forward``
   * - ``top_zero_strobe_hit``
     - default
     - 715
     - A zero-strobe write that hits a clean line must mark it dirty, and it must clear the reservation that an exclusive read of port 3 set on the line, so that port 3's exclusive write then fails with OKAY
   * - ``top_zero_strobe_hit_b2s4``
     - b2s4
     - 716
     - ``top_zero_strobe_hit``
   * - ``top_zero_strobe_random``
     - default
     - 717
     - 250 random bursts on each of the five ports over two set indices of every bank, ``NUM_WAYS`` + 4 lines each, from partitions 0 to 2, with 8% of the writes sent with every strobe clear and busy masters and memory. Partition 2 sends half of the bursts, and its mask is committed empty and full in turn every 100 cycles, so that some of its fill passes bypass. The scoreboard checks the data, the watchdog the answers, every line is read back at the end, and at least one zero-strobe write and one downstream write with no strobe must have been sent
   * - ``top_zero_strobe_random_b2s4``
     - b2s4
     - 718
     - ``top_zero_strobe_random``

The tests were run with ``make test-NAME`` at two sets of design sources.
With the bank before its zero-strobe change (design of commit 75cb00b with the tests as this section gives them), every bypass, miss and random test failed at both builds, and the controls ``top_zero_strobe_hit``, ``top_zero_strobe_direct_bypass`` and ``top_zero_strobe_bypass_merged_write`` passed.
The bypass tests saw no downstream write of the line and no B for the zero-strobe write 3,000 cycles after its fill returned, the merged read of ``top_zero_strobe_bypass_read`` being answered, and the miss tests saw no write-back at the CLEAN and WB unchanged.
Both random forms ended at the watchdog.
With the bank's change merged (commit 311dc9a), all 22 tests passed at their own seeds, and the directed ones also at seeds 21 and 22.
The random test's check that a downstream write with no strobe was sent failed at seed 21 while partition 2 sent a third of the bursts and its mask changed every 150 cycles, and with the present stimulus the test passed at its own seed and seeds 21 to 30 of the default build and 21 to 24 of the b2s4 build.

The reference model dropped the merged writes of a held fill pass that found no way and reported a violation of its own invariants.
It now bypasses there as the specification requires, and ``top_model`` checks that case with the other zero-strobe cases of the model: a miss installed dirty and cleaned with all 64 strobes, a hit that marks a clean line dirty, a cleared reservation, a bypass write with no strobe, and held fill passes that bypass with a merged read or with a merged write that sets some strobes.

Prefetching at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The prefetch tests check the interface specification, section Prefetching, at the pins and registers.
A prefetch fill is told from a demand fill by time: a fill of a line sent before any port request of that line had its address handshake can only be a prefetch.
A stream reads each of its lines once from an empty cache, so such a fill also shows that the line was not resident otherwise.
Prefetch entries held at once are counted from the downstream read IDs, each from its AR to its last R beat or to the first port request of its line, which is never longer than the block holds the entry.
A meeting test sweeps the other request over the cycles around the prefetch of its line and fails when the sweep gives only one order, the prefetch's fill first or the other request first.
Every epoch of the throttle tests lasts 65,536 cycles, the shortest EPOCH_LEN allows, and the traffic stops 3,000 cycles before each end, so that the counts read after the traffic has drained are those of the epoch.

.. list-table::
   :header-rows: 1
   :widths: 34 8 6 52

   * - Test
     - Build
     - Seed
     - Checks
   * - ``top_pf_regs``
     - default
     - 1201
     - Reset values of PF_CTRL, PF_CFG, PF_LEVEL, PF_ISSUED and PF_USEFUL and BUILD2.PF_STREAMS, the fields that read back, levels moved at once by PF_CFG writes (values above 4, MIN_LEVEL above MAX_LEVEL, a range that excludes the level), PF_CFG, PF_LEVEL, PF_ISSUED and PF_USEFUL entries at and above ``NUM_PARTITIONS`` reading 0, the read-only counters, and CNT_CLEAR of both counters. A stride stream of 96 lines sends no prefetch with PF_CFG at reset, at MSHR_MAX 0, at RESERVE ``MSHRS_PER_BANK`` and at ENABLE 0, and does at level 4 and at level 1 with RESERVE ``MSHRS_PER_BANK`` - 1, with the counter checks above. Each line of the stream is fetched exactly once, except with prefetching in a build of fewer than 1,024 lines, where a prefetched line at the oldest rank of its set may be evicted by a later prefetch before it is read. PF_LEVEL is read back to back after two PF_CFG writes that move the level, and every read must give the new level
   * - ``top_pf_regs_b2s4``
     - b2s4
     - 1202
     - ``top_pf_regs`` at 8 partitions, where PF_LEVEL[1] and PF_CFG[8] to PF_CFG[15] read 0
   * - ``top_pf_stream``, ``top_pf_stream_down``, ``top_pf_stream_stride3``
     - default
     - 1211 to 1213
     - One port reads 512 whole lines at a stride of 1, -1 or 3 lines over 8 or 24 pages of 4 KiB, one read open at a time, with 60-cycle memory and its partition at PF_CFG MIN 4 and MAX 4. At least 90% of the reads after the first 8 must be covered: the fill of the line sent before the read's AR handshake. No line is read twice from memory, every prefetch lies in a trigger's window, and the counters pass the checks above. PF_USEFUL's share of the reads is reported. With ``+pf_max=0`` the test leaves the partition's level at 0 and fails
   * - ``top_pf_throttle_rise``
     - default
     - 1221
     - Four epochs. A partition at MIN 0 and MAX 4 under a used stride-1 stream is at levels 1, 2, 3 and 4 after them, and one moved to level 4 by MIN 4 and MAX 4 and then set to MIN 1 and MAX 4 falls to 3, 2, 1 and 1 under random accesses, each to a page that no other access touches, so that its trigger count is 0 in any order. After each epoch end PF_LEVEL must equal the model's step from its trigger counts and the PF_ISSUED and PF_USEFUL deltas
   * - ``top_pf_throttle_fall``
     - default
     - 1222
     - Four epochs, a long form. A partition at level 4 with MIN 2 falls to 3 and is held at 2, one at MIN 0 and MAX 4 under random accesses stays at 0, and one at MIN 0 and MAX 2 under a used stream rises to 2 and is held there, with the model's step as above
   * - ``top_pf_limits_m4``
     - m4
     - 1231
     - Streams at a stride of ``NUM_BANKS`` lines, so that every line of a trigger falls in one bank, with 150 to 250-cycle memory, in three phases: RESERVE 1 with two partitions at MSHR_MAX 2, and RESERVE 1 and RESERVE 2 with one partition at MSHR_MAX 31. The prefetch entries held at once per bank and partition never exceed MSHR_MAX, those per bank never exceed ``MSHRS_PER_BANK`` - RESERVE, and each phase must reach the limit it tests (MSHR_MAX in the first, RESERVE in the others), so that the limit is tested. The first four lines of every page are read beforehand by a partition at level 0, so that the training reads hit and hold no entry when the first trigger sends its four lines
   * - ``top_pf_fill_error``
     - default
     - 1241
     - A stream's prefetch of a line fails with SLVERR on its only failing fill, with a read of the line from another port whose AR handshake is swept over 37 cycles around the failed fill's last beat, one trial each. A read that saw the failed fill gets SLVERR on every beat, sends no fill and logs DN_FILL_ERR with the line, and a later read fetches the line itself and gets OKAY with its data, with nothing logged. The reads that failed must all come before those that fetched, the sweep must give both, and a trial without a read logs nothing and raises no interrupt
   * - ``top_pf_collide_read``, ``top_pf_collide_write_partial``, ``top_pf_collide_write_full``, ``top_pf_collide_exclusive``
     - default
     - 1281 to 1284
     - A stream's trigger sends lines 4 to 7 of a fresh page, and a read, a partial or full write, or an exclusive pair of line 4 follows the trigger by 0 to 64 cycles, one trial every 4 cycles. The line is fetched at most once, the exclusive pair answers EXOKAY twice, a request that came after the prefetch's fill adds exactly one useful prefetch, and a clean after a write writes back the memory's line with the write's bytes, so a write merged into a prefetch entry installed the line dirty. The counter checks above apply to every trial
   * - ``top_pf_collide_preload``
     - default
     - 1285
     - As above with a preload of line 4. LOCK_FAIL_CNT stays 0, the line is fetched once, a read after the preload hits, and it adds at most one useful prefetch. The test does not require that read to be useful when the prefetch installed the line, because the pins do not show whether the preload found the prefetch's entry
   * - ``top_pf_collide_maint_range``, ``top_pf_collide_maint_partition``
     - default
     - 1286, 1287
     - As above with an invalidation of line 4 by range (0 to 48 cycles after the trigger) or of the partition (0 to 168 cycles, every 24). When the prefetch's fill was sent before a range command, DONE must not be read before its last beat and the line must be absent after DONE (probed by a read of a partition with an empty mask). A partition operation visits ways and does not wait for miss entries (interface specification, Maintenance), so there the line must be absent only when its fill ended more than 64 cycles before the command
   * - ``top_pf_collide_mask_commit``
     - default
     - 1288
     - As above with a commit that empties the partition's mask, 0 to 96 cycles after the trigger. A prefetch whose fill ends after the commit installs nothing
   * - ``top_pf_collide_no_way``
     - default
     - 1289
     - A partition at level 4 with an empty mask, and with a single-way mask whose way is locked in every set of the stream's page, sends no prefetch and issues none
   * - ``top_pf_collide_scrub``
     - default
     - 1290
     - Prefetched lines under a whole patrol at SCRUB_INTERVAL 1, with a single-bit error in the set of one of them. The patrol must correct, and a read of every prefetched line afterwards must hit and count as useful, so the passes left the flags alone
   * - ``top_pf_reset``
     - default
     - 1251
     - Three resets in the middle of streams at level 4 on three ports and random traffic on two, with fills open downstream and prefetches queued, and two accesses presented through the sweep, which the first ready cycle takes. After each reset every prefetch register is at its reset value, a stream over the same pages with PF_CFG at reset fetches exactly its own lines, so nothing queued before the reset is sent, and a stream at level 4 prefetches again
   * - ``top_pf_random``, ``top_pf_random_b2s4``, ``top_pf_random_m4``
     - default, b2s4, m4
     - 1261 to 1263
     - Random PF_CTRL and PF_CFG of every partition, two ports streaming reads and writes at random strides through partitions 0 to 3 and three sending random bursts with exclusive pairs over a pool of conflicting lines in partitions 4 and 5, with busy memory, injected fill errors and backpressure, under the scoreboard and the bound checkers, then the counter checks above
   * - ``top_pf_perf_hit_latency``, ``top_pf_perf_hit_bw``, ``top_pf_perf_miss_bw``
     - default
     - 1271 to 1273
     - ``top_perf_hit_latency``, ``top_perf_hit_bw`` and ``top_dr9_miss_bandwidth`` with their requirements, every partition prefetching at level 4, in model order with prefetching where they use it
   * - ``top_pf_perf_isolation``
     - default
     - 1274
     - ``top_isolation`` with the four streaming partitions prefetching at level 4
   * - ``top_pf_perf_progress``
     - default
     - 1275
     - ``top_progress_starvation`` with every partition prefetching at level 4 and without its final comparison of the downstream traffic with the model, a long form

The reallocation stall target (``top_perf_realloc_stall``) has no form with prefetching, because its runs reset the block, which restores PF_CFG.

The runs against the integrated design gave the figures below (``make test-NAME`` on the shared machine at a load average of 20 to 40, so the CPU times are those of a loaded machine).
``top_pf_regs_b2s4``, ``top_pf_collide_maint_partition``, ``top_pf_collide_write_full``, ``top_pf_perf_hit_bw``, ``top_pf_perf_isolation``, the three stream tests, ``top_pf_fill_error``, ``top_pf_reset``, ``top_pf_random`` and the meeting tests ran at sources 8f835fd, ``top_pf_limits_m4``, ``top_pf_random_b2s4``, ``top_pf_random_m4``, ``top_pf_throttle_rise``, ``top_pf_perf_hit_latency``, ``top_pf_perf_miss_bw`` and ``top_pf_stream`` with ``+pf_max=0`` at the RTL of 410c6a0 with the test sources of their time, and ``top_pf_regs`` and ``top_pf_stream`` passed again at b39f9ee. Where a test ran more than once, the table gives its last run.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Target
     - CPU (s)
     - Result
   * - ``top_pf_regs``
     - 82
     - passed
   * - ``top_pf_regs_b2s4``
     - 41
     - passed
   * - ``top_pf_stream``
     - 41
     - 465 of 504 reads covered (92.3%), PF_USEFUL 469 of the 512 reads. The uncovered reads are line 0 of every page and lines 22 to 25 of every page, which the demand fetched itself
   * - ``top_pf_stream_down``
     - 31
     - 465 of 504 reads covered (92.3%), PF_USEFUL 469
   * - ``top_pf_stream_stride3``
     - 37
     - 481 of 504 reads covered (95.4%), PF_USEFUL 485
   * - ``top_pf_stream`` with ``+pf_max=0``
     - not measured
     - 0 of 504 covered, and the test fails
   * - ``top_pf_throttle_rise``
     - 796
     - levels 1, 2, 3 and 4 for the stream and 3, 2, 1 and 1 for the random traffic, each the model's step, the random traffic with no trigger
   * - ``top_pf_limits_m4``
     - 99
     - at most 2 prefetch fills of one partition open in one bank at MSHR_MAX 2, 3 in one bank at RESERVE 1 and 2 at RESERVE 2, each limit reached
   * - ``top_pf_fill_error``
     - 78
     - reads whose AR handshake came 3 or more cycles before the failed fill's last beat saw the failed fill (22 trials), and those from 2 cycles before on fetched the line again (15 trials)
   * - ``top_pf_reset``
     - 59
     - passed
   * - ``top_pf_random``, ``top_pf_random_b2s4``, ``top_pf_random_m4``
     - 71, 94, not measured
     - passed, with 931, 51 and 139 prefetches issued
   * - ``top_pf_collide_read``, ``top_pf_collide_write_partial``, ``top_pf_collide_write_full``, ``top_pf_collide_exclusive``
     - 49, 48, 50, 46
     - passed
   * - ``top_pf_collide_preload``, ``top_pf_collide_maint_range``, ``top_pf_collide_maint_partition``, ``top_pf_collide_mask_commit``, ``top_pf_collide_no_way``, ``top_pf_collide_scrub``
     - 44, 31, 142, 38, 26, 24
     - passed
   * - ``top_pf_perf_hit_latency``
     - 17
     - 8 cycles on all 80 hits
   * - ``top_pf_perf_hit_bw``
     - 85
     - 5.0 beats per cycle, no downstream read in the window
   * - ``top_pf_perf_miss_bw``
     - 82
     - downstream R busy in 100% of the 20,000 cycles
   * - ``top_pf_perf_isolation``
     - 101
     - 0 extra misses of the isolated partition, 7,508 fills of the four streaming partitions

Bank
~~~~

The bank tests run at the default build unless the name ends in ``_small``, and ``bank_dr6`` runs at the small build as well, because it needs 4 MSHRs.
Every test ends by reading back every line it touched and by comparing the bank's counter events with the model.
The bench's exclusive monitor registers its answer one cycle ahead from the request at C, or from the request at D while the bank holds D, and each cycle the answer is compared with a lookup of the request at D in the bench's reservations.

The bench keeps its own model of the bank's wait order (interface specification, section Fairness and progress), built only from the outcomes at D that it sees at the bank's ports.
A port, the engine input or the fill requester joins as the youngest on its first refusal for an MSHR, a quota unit or a buffer entry.
It keeps its age when its wait changes between these or becomes a wait for its own line, which suspends it, and it leaves when it is accepted.
The first of an order is its oldest waiter that is not suspended.
Quota orders are kept per partition, and the first of a quota order is a member of the MSHR order while its quota is free.
The bank's quota wake level is registered and may rise early, so the model counts a quota as surely free after three cycles in which even the MSHRs that may still be held stay below it, and as surely not free after four cycles in which the MSHRs still waiting for their data fill it.
In between, the first of that quota order may or may not be a member, and a check that depends on it becomes a bound.
Every outcome at D is checked against the order as it stood before it, in every bank test:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Exact or bound
   * - an MSHR is given to no source while another is first of the MSHR order
     - exact when the quota levels are sure, otherwise only when another source is first whatever they are
   * - a quota unit is given to no source while another is first of its partition's quota order
     - exact
   * - a buffer entry is given to no source while another is first of the buffer order, at D and in a relocating preload's first cycle at D
     - exact
   * - a refusal for an MSHR or a quota unit is legal only when every MSHR or the partition's quota may be held, or when another source is or may be first of the order, so the first is never refused while the resource is free
     - bound, because the bench knows an MSHR's release only to within a few cycles after its last response
   * - a refusal for a buffer entry is legal only when no entry was promised in the cycle of D (for a relocating preload also in the cycle before), when the victim register may be full (an entry still waits for its line, or a line went into the buffer in the last two cycles), or when another source is first of the buffer order
     - bound
   * - ``eb_done`` is high exactly in the cycle in which the first of the buffer order is decided at D: accepted, refused on another reason, or refused after taking an entry in a relocating preload's first cycle
     - exact
   * - ``eb_want`` is high when the buffer order has a first
     - bound, the order of this or of the previous cycle
   * - ``behind`` of the wake levels is high for a waiter that is not first of its buffer or quota order, or that another source surely precedes in the MSHR order, and low for a source that holds no wait or a suspended one
     - bound, the order of this or of the previous cycle. The first of a quota order whose quota is free while another source is first of the MSHR order may show either, because the specification leaves it open

The bench is one bank, and its eviction buffer grants entries at random and ignores ``eb_want``, so the ownership of the buffer across banks is not checked here.
The bench's arbiter ignores ``behind``, so sources that are not first retry at D and meet the gates of the order.
The counts of the order bounds (interface specification, section Order bounds) are not checked in the bank bench.
A refusal on ``RSN_CORRECT_BUSY`` is a wait for the patrol's correction slot, not for a unit of the order, and suspends the source's wait as a line wait does.
Each test prints the joins, the refusals of a hidden resource, the refusals of a first, the units taken by a waiter while others waited, the ``eb_done`` pulses and the cycles of ``eb_want`` it saw.
The planted faults 43 to 45 break the order, and ``bank_rand_mix_small`` catches 43 and 44 and ``bank_rand_engine`` catches 45 through these checks.

The bench offers a prefetch source below every other source, and judges each prefetch at D against the drop rules and limits of the specification (section In the bank).
The bank reports an allocation only by its event a cycle later, so the decision is judged then.
A drop is certain when a rule surely holds and possible when it may hold, and the bench fails an allocation in spite of a certain drop and a drop with no possible one.
The rules on the line, the miss entries, the buffer, the tag errors and the wait order are exact.
The limits are exact when every MSHR's state is sure, as on an idle bank, and otherwise bound by the few cycles after its last response in which the bench cannot tell whether an MSHR is still held.
The holds of the set are not visible to the bench, so a drop within five cycles of another decision on the same set is always possible, and the victim candidates are then possible too.
The bench model also keeps each line's prefetched flag and each MSHR's prefetch flag, and compares the issued and useful events per partition with it at the end of every test.

The bench also keeps its own model of the two correction slots (microarchitecture manual, section ECC), from the same outcomes at D and the words that its model of the array holds in error.
A port read hit and a scrub request of a valid way meet their slot at E two cycles after their decision, with a single error when the model's line holds one, and a scrub request holds the patrol's slot from its decision.
A correction pass that leaves D frees the head slot, and a stuck data bit, which the probes keep against every write, leaves its word in error after the pass.
In every bank test the bench requires, from the model as it stood after the cycle before, exactly the valid of the correction requester and the level ``correct_free``, a refusal on ``RSN_CORRECT_BUSY`` exactly while the patrol's slot is held, the set and way of every pass issued and decided, and no slot held or waiting when the bank is idle.
A partial-word write rewrites every corrected word of its line, and a correction pass every one of its way, whatever line the way holds by then, so both clear the model's single errors there.
Each run of the slot tests prints the refusals, the patrol passes queued, the reads that found the read slot taken and the requests dropped as duplicates.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``bank_basic``
     - 1
     - reads, then reads and writes of random strobes to six sets
   * - ``bank_dr1``
     - 1
     - DR-1 pairs of reads and writes to one missing line in consecutive cycles
   * - ``bank_dr2``, ``bank_dr2_small``
     - 1, 2
     - DR-2 victim read one cycle behind the evicting pass, and entry reuse with a full buffer (``_small`` run alone)
   * - ``bank_dr3``
     - 1
     - DR-3 byte stores to one word, a full-word store behind them, a fill pass one cycle after a byte store
   * - ``bank_dr4``
     - 1
     - DR-4 target-list overflow with reads, writes and both
   * - ``bank_dr5``, ``bank_dr5_small``
     - 1, 2
     - DR-5 quota release around the next miss's check, then random traffic at quota 1
   * - ``bank_dr6``
     - 1
     - DR-6 tag bit flip with every MSHR's fill pending, small build
   * - ``bank_tag_stuck``
     - 1
     - DR-14 stuck tag bit under 300 random requests to its set
   * - ``bank_tag_uncorrectable``
     - 1
     - double-bit tag errors met by reads and writes: SLVERR, entry invalidated, four events logged
   * - ``bank_ecc_data``
     - 1
     - single and double data errors, correction passes, byte writes into corrected and poisoned words, eviction with poison
   * - ``bank_poison_merge``, ``bank_poison_merge_small``
     - 1, 2
     - writes merged into a miss whose fill brings a poisoned word: a partial write before and after a full-word write, two partial writes that cover the word, and the same writes leaving as a bypass write. Expect SLVERR for each partial write into the still poisoned word, the word poisoned or good in merge order, and its strobes clear in the bypass write
   * - ``bank_dr10``
     - 1
     - DR-10 dirty evictions with a slowly draining victim register
   * - ``bank_dr11``, ``bank_dr11_small``
     - 1, 2
     - DR-11 first victims of four sets from random register contents (random start seeds 11 and 12)
   * - ``bank_hit_latency``
     - 1
     - response 6 cycles after stage A for an uncontended hit, then five ports hitting back to back
   * - ``bank_excl``
     - 1
     - exclusive pairs, some broken by another write
   * - ``bank_lru``, ``bank_lru_small``
     - 1, 2
     - LRU order after spaced and back-to-back hits, and hits that meet the fill pass choosing the victim (``_small`` run alone)
   * - ``bank_lru_run``
     - 1
     - a miss followed by hits to its set from every port in consecutive cycles
   * - ``bank_lru_hazard``
     - 1
     - a hit and a miss to one set 0 to 5 cycles apart
   * - ``bank_bypass``, ``bank_bypass_small``
     - 1, 2
     - empty-mask writes and reads, a mask emptied before a fill pass with merged writes, DR-12 cases (``_small`` run alone)
   * - ``bank_zero_strobe``, ``bank_zero_strobe_small``
     - 1, 2
     - writes with every strobe clear: a miss alone, one with a read merged behind it, one merged into a preload's entry and one forwarded from a full buffer entry, each installed dirty so that a clean by line writes it back whole and counts one write-back. Then fill passes that bypass (mask emptied while the fill is out, alone, with a read or a partial write merged behind, and every way of the mask locked by another partition's preload), each sending exactly one downstream write with the merged strobes and answering the write on its B
   * - ``bank_rand_mix``, ``bank_rand_mix_small``
     - 1, 3
     - random reads and writes on three sets, random backpressure and latency. In this and the other random bank tests 4% of the writes have every strobe clear
   * - ``bank_rand_errors``
     - 4
     - random traffic with 8% fill errors and mask changes
   * - ``bank_rand_masks``
     - 5
     - random traffic with exclusives and a mask change every 250 requests
   * - ``bank_rand_quota_small``
     - 6
     - random traffic with quotas of 1 and 2 and mask changes
   * - ``bank_rand_oneway``
     - 8
     - random traffic with a one-way mask per partition
   * - ``bank_rand_ecc``, ``bank_rand_ecc_small``
     - 7, 9
     - random traffic with tag and data bit flips between rounds
   * - ``bank_preload``, ``bank_preload_small``
     - 1, 2
     - lock in place, owner change, a preload that fails on another partition's lock, relocation with clean and dirty victims and a port read one cycle after it, every way locked, port misses merged into a preload miss, a failed fill, DR-16 preload against a port miss in flight, the quota
   * - ``bank_preload_mask_change``
     - 1
     - a relocating preload while its partition's mask moves to other ways, the change swept over ten cycles from the preload's entry into A. Expect the relocation into a way of the mask in force when the preload is performed
   * - ``bank_release``
     - 1
     - released lines moved to the oldest ranks and evicted oldest first, with the release pass required both before and between the fill passes of its set
   * - ``bank_maint``, ``bank_maint_small``
     - 1, 2
     - clean, invalidate and clean-and-invalidate by line, set and way, and partition against dirty, clean, locked, invalid and absent lines, maintenance between an exclusive read and its write, a request meeting a miss entry in flight, a clean without an eviction buffer entry
   * - ``bank_scrub``
     - 1
     - single and double data and tag errors found by scrub requests, a correction pass queued, invalid ways not checked, and no change of the LRU ranks
   * - ``bank_scrub_slots``, ``bank_scrub_slots_small``
     - 1, 2
     - a single error in every way of one set, met by back-to-back scrub requests of every way, first with the ports idle and then with reads of the same lines. The next patrol of the set must log no correctable error, and some scrub requests must have been refused for the patrol's slot
   * - ``bank_scrub_stuck_bit``
     - 1
     - data bits stuck in two lines of one set, which four ports read 384 times while the engine input, at a weight of 8, runs four patrols of the set, each with a clean of another line behind it. Every scrub request and clean must complete, scrub requests must have been refused for the patrol's slot, and reads must have found the read slot taken (DR-21)
   * - ``bank_rand_engine``, ``bank_rand_engine_small``
     - 10, 11
     - preload, release, maintenance and scrub requests among random port traffic on three sets
   * - ``bank_rand_engine_ecc``, ``bank_rand_engine_ecc_small``
     - 12, 13
     - ``bank_rand_engine`` under random knobs, with data and tag bits flipped between rounds
   * - ``bank_pf_basic``, ``bank_pf_basic_small``
     - 1, 2
     - prefetches into an idle bank installed and used once each, a prefetch install evicted clean by the next miss of its set, a prefetched line kept after its hit, and drops on a line in a way of any owner, a miss entry, an eviction buffer entry, an empty or fully locked mask, the quota, and a source waiting for a free MSHR or quota unit
   * - ``bank_pf_limits``, ``bank_pf_limits_small``
     - 1, 2
     - four prefetches entering A on consecutive cycles with every fill held: 3 issued of four partitions and 2 of one partition at PF_RESERVE of the MSHRs less 3 and PF_MSHR_MAX 2, 4 at one reserve less, 3 at PF_RESERVE 0 and PF_MSHR_MAX 3, then prefetches and misses mixed at PF_RESERVE 1 and PF_MSHR_MAX 2
   * - ``bank_pf_merge``
     - 1
     - reads, exclusive reads and writes 0 to 7 cycles behind a prefetch of their line, each line fetched once, merges of which only the first is useful, a write merged into a prefetch entry and an exclusive pair around it
   * - ``bank_pf_fill_error``, ``bank_pf_fill_error_small``
     - 1, 2
     - failed prefetch fills with a read of the line let into A 0 to 11 cycles after the beats start. Expect both reads answered SLVERR and logged and reads that fetch the line again, no log for a failed prefetch alone, and a preload behind a failed prefetch that locks its own fill
   * - ``bank_pf_rand``, ``bank_pf_rand_small``
     - 14, 15
     - prefetches among random reads, writes, preloads and releases on three sets, with random limits, masks and knobs, and quieter stretches in which prefetches find free MSHRs
   * - ``bank_pf_rand_errors``, ``bank_pf_rand_errors_small``
     - 16, 17
     - ``bank_pf_rand`` with 6% fill errors
   * - ``bank_verilator``
     - 1
     - the bench built by Verilator, running ``smoke``, ``dr1`` and ``dr4``
   * - ``bank_smoke``, ``bank_smoke_small``
     - 1
     - the directed bench in ``dv/unit/bank_smoke``: reset sweep, miss and hit latency, partial writes, merged reads and writes, dirty evictions, bypass write, fill error, single tag and data errors, response backpressure (random start seeds 21 and 22)

Eviction buffer and downstream master
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The evict tests run at four banks unless the name says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Test
     - Seed
     - Checks
   * - ``evict_forward``
     - 1
     - forward from a full entry with its data, and from a reserved one
   * - ``evict_partial``
     - 1
     - a partial entry holds the fill read until its B
   * - ``evict_newest``
     - 1
     - four entries of one line: the lookup sees the newest, write-backs go oldest first
   * - ``evict_reuse``, ``evict_reuse_one_bank``
     - 1, 5
     - DR-13 claims 0 to 5 cycles after the B while every bank takes new entries
   * - ``evict_full``, ``evict_full_one_bank``, ``evict_full_two_banks``
     - 1, 6, 8
     - every bank evicts into the last free entries in one cycle, no grant while full
   * - ``evict_errors``
     - 1
     - fill errors to every bank, write-back and bypass write errors
   * - ``evict_poison``
     - 1
     - poison table made, matched on fill, cleared by a full-word write, overflow on the ninth line
   * - ``evict_bypass_poison``, ``evict_bypass_poison_one_bank``
     - 1, 13
     - bypass writes into marked words: a word set in part leaves with its strobes clear and its targets answer SLVERR, a whole-word write clears the mark, and a write outside the marks answers OKAY
   * - ``evict_zero_strobes``, ``evict_zero_strobes_one_bank``
     - 14, 15
     - bypass writes with every strobe clear: each is sent as a whole burst with WSTRB clear and its targets complete on the B, a miss behind one waits for the B and reads memory, and the marks of words it leaves alone stay without an SLVERR
   * - ``evict_random``
     - 1
     - random reservations, claims and fills
   * - ``evict_random_poison``, ``evict_random_errors``
     - 2, 3
     - random traffic with poisoned words, or with fill and write errors
   * - ``evict_random_stress``, ``evict_random_stress_one_bank``, ``evict_random_stress_two_banks``
     - 4, 7, 9
     - random traffic on three lines per bank with slow ready on every channel
   * - ``evict_reset``, ``evict_reset_one_bank``
     - 10, 12
     - six resets in random traffic, outputs low in every reset cycle, traffic from the first cycle after
   * - ``evict_random_start``
     - 11
     - ``evict_random`` from random register contents

Port front end
~~~~~~~~~~~~~~

The front-end tests run at four banks with 12 partitions, so that IDs 12 to 15 are out of range, unless the name says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Test
     - Seed
     - Checks
   * - ``frontend_latency``
     - 1
     - first R beat 8 cycles after AR on each port
   * - ``frontend_reads``, ``frontend_writes``, ``frontend_mixed``
     - 1, 2, 3
     - random INCR, WRAP and FIXED bursts of 1 to 256 beats and 1 to 16 bytes, unaligned, with backpressure, out-of-order completion, error lines and partition errors
   * - ``frontend_rejects``
     - 4
     - 35% rejects with every reason, no issue while blocked, the rejected request replayed first
   * - ``frontend_rrb_full``, ``frontend_rrb_short``, ``frontend_rrb_wrap``
     - 5, 19, 20
     - a full read return buffer with R held, bursts larger than it, and a WRAP read returning to its first line behind slow lines
   * - ``frontend_exclusive``
     - 6
     - reservations, clears by other writes, pairs moving, FIXED bursts, 17 pairs
   * - ``frontend_wrr``, ``frontend_priority``
     - 7, 8
     - grant shares against the weights, correction and fill ahead of the ports
   * - ``frontend_bandwidth``
     - 9
     - five ports of 64-byte reads with an ideal bank model, at least 3.2 beats per cycle at four banks
   * - ``frontend_reset``, ``frontend_reset_two_banks``
     - 10, 16
     - reset in mid-traffic, AR taken in the first cycle after the sweep, from random register contents
   * - ``frontend_random_start``
     - 11
     - ``frontend_mixed`` from random register contents
   * - ``frontend_mixed_one_bank``, ``frontend_rejects_one_bank``, ``frontend_exclusive_one_bank``
     - 12, 13, 14
     - one bank, 16 partitions
   * - ``frontend_mixed_two_banks``
     - 15
     - two banks, 8 partitions
   * - ``frontend_part_errors``, ``frontend_part_errors_one_bank``
     - 21, 18
     - most bursts with a partition error, so that every port holds an AR and an AW event at once while the error log serves other ports (``_one_bank`` at 8 partitions)
   * - ``frontend_unblock``, ``frontend_unblock_one_bank``
     - 22, 23
     - after a reject of every reason and its accepted replay, a later read of the port returns with hit latency 8 while another port holds the wake level low (``_one_bank`` at 16 partitions)
   * - ``frontend_rrb_successor``
     - 24
     - a one-beat burst sent from the bank response while the next burst of its ID waits in the read return buffer
   * - ``frontend_zero_strobes``, ``frontend_zero_strobes_one_bank``
     - 25, 26
     - bursts of every kind and size with every strobe clear over written lines: every line request reaches a bank as a write with no strobe set, every burst is answered, an exclusive write still passes and a plain one still ends other reservations, and no byte changes (``_one_bank`` at 16 partitions)
   * - ``frontend_all_seed_17``
     - 17
     - every front-end test in one run
   * - ``frontend_xmon``, ``frontend_xmon_two_banks``
     - 1, 2
     - the exclusive monitor alone with same-cycle checks and updates from every bank, requests held at D and D left empty, and every answer looked up one cycle ahead compared with the model's reservations

Registers and shared leaves
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``regs_reset_values``
     - 31
     - every listed register and a sample of unlisted offsets after reset
   * - ``regs_random_access``
     - 32
     - random reads and writes with byte strobes against the register model
   * - ``regs_commit_race``
     - 33
     - a software commit and an engine commit in the same cycle, or alone
   * - ``regs_error_log``
     - 34
     - error events alone, with accesses, clears and interrupt enables, and several in one cycle
   * - ``regs_reset_mid_traffic``
     - 35
     - reset in mid-traffic and an access in the first cycle after it
   * - ``regs_commands``
     - 37
     - 3,000 random writes and reads of the lock and maintenance command and address registers, UMON_BIND, CTRL, EPOCH_LEN, SCRUB_INTERVAL, ALLOC_POOL, ALLOC_PIN and PART_CFG, with the commands and settings at the outputs
   * - ``regs_status``
     - 38
     - the levels of the engines and the allocation engine in STATUS, LOCK_STATUS, LOCK_FAIL_CNT and MAINT_STATUS as they stand in the access phase, and the EPOCH, LOCK_DONE and MAINT_DONE events against clears in the same cycle
   * - ``regs_umon_read``
     - 39
     - every monitor counter offset read in random order through the counter block's read port, with the counts changed between reads
   * - ``regs_counters``
     - 40
     - OCC, HIT, MISS and WB against the counter model under random bank events, every way of every bank leaving in one cycle, CNT_CLEAR under traffic and the wrap at 2\ :sup:`32`
   * - ``regs_prefetch``
     - 41
     - PF_CTRL, PF_CFG, PF_LEVEL, PF_ISSUED and PF_USEFUL at reset, read in random order with the prefetcher's levels and counters changed between reads, and 2,000 random writes and reads with byte strobes and fields past their limits, with the settings at the outputs. The stand-in prefetcher drives any level from 0 to 7, and PF_LEVEL must show it clamped into the PF_CFG range held by the bench's own register model, also in 400 reads of PF_LEVEL in the transfer right after a PF_CFG write. In every test of the bench the prefetcher's clear must go out in exactly the cycles of a CNT_CLEAR access phase with bit 0 written
   * - ``regs_minima``
     - 36
     - every register test at the smallest build, 4 sets per bank included
   * - ``secded64``, ``secded_tag``
     - 1
     - the data and tag codes against their construction rule, every single error corrected and double error detected
   * - ``secded_formal``
     - none
     - proof over every data value that single errors are corrected and double errors and poison detected
   * - ``sram_1p``, ``sram_2p``
     - 1
     - the RAM wrappers against an array model at several shapes (random start seeds 11 and 12)
   * - ``fifo``
     - 1
     - the FIFO against a queue model with a reset in mid-traffic (random start seed 13)

The register table is the one source of the register map: its generator writes the C header and the register package, and the register map of the interface specification includes the table itself.
The test ``registers_spec``, which compared the table, the header and the package with the specification's register map, and the checker of the names that the documents give were removed, because the map and the table can no longer differ.
The widths, resets, command lists and interrupt bits that the specification's text gives, which that test also compared, and the names in the documents are now kept right by reading them alone.
``make lint`` still checks that the header and the package match a fresh run of the generator on the table.

Utility monitors
~~~~~~~~~~~~~~~~

The slice tests (``umon_atd_``) run at four banks and 32 sampled sets unless the name gives the banks (``b``) and sampled sets (``s``).
The counter tests (``umon_ctr_``) run at four banks unless the name gives the banks, and every one of them first checks the block's saturating add on edge and random values.
The epoch timer's upper half is reached only up to a few epochs of 65,536 cycles, so its compare against large lengths is exercised by random EPOCH_LEN values but not at high timer values.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``umon_atd_random``
     - 1
     - 40,000 cycles of random events and binding changes against the reference directories, with events one to four cycles apart on one row required
   * - ``umon_atd_directed``
     - 2
     - worked cases: the partial tags of the specification, bindings, a full directory, replacement of the oldest tag, events one to three cycles apart on one row, equal partial tags of different tags, unsampled sets and a rebinding
   * - ``umon_atd_reset``
     - 3
     - four resets in random traffic from random register contents, with the directories empty after each
   * - ``umon_atd_random_b4_s16``, ``umon_atd_random_b4_s64``, ``umon_atd_random_b2_s16``, ``umon_atd_random_b2_s32``, ``umon_atd_random_b2_s64``, ``umon_atd_random_b1_s16``, ``umon_atd_random_b1_s32``, ``umon_atd_random_b1_s64``
     - 11 to 18
     - ``umon_atd_random`` at every other build
   * - ``umon_atd_directed_b1_s64``, ``umon_atd_directed_b2_s16``
     - 19, 20
     - ``umon_atd_directed``
   * - ``umon_atd_reset_b1_s64``
     - 21
     - ``umon_atd_reset``
   * - ``umon_atd_random_proof``, ``umon_atd_directed_proof``
     - 22, 23
     - ``umon_atd_random`` and ``umon_atd_directed`` at two banks of 4 sets, 16 sampled sets and 8 partitions, where every set is sampled and the partial tags are 31 bits wide (the worked partial tags of the specification apply to 256 sets only and are skipped)
   * - ``umon_ctr_random``
     - 31
     - random events from every bank on a few counters, bind writes and EPOCH_LEN writes, some below the running count, with at least three epochs, events in an epoch end cycle and in a bind write cycle, and every bank on one counter required
   * - ``umon_ctr_epoch``
     - 32
     - worked epoch cases with events in the epoch end cycle, and lengths written above and below the running count
   * - ``umon_ctr_saturation``
     - 33
     - banks adding to one counter until it saturates, and the halving of a saturated counter
   * - ``umon_ctr_reset``
     - 34
     - reset in mid-epoch from random register contents, then exactly one epoch from INIT_DONE
   * - ``umon_ctr_random_b2``, ``umon_ctr_random_b1``
     - 35, 36
     - ``umon_ctr_random``
   * - ``umon_ctr_epoch_b1``
     - 37
     - ``umon_ctr_epoch``
   * - ``umon_ctr_saturation_b2``
     - 38
     - ``umon_ctr_saturation``
   * - ``umon_lint``
     - none
     - Verilator and slang lint of ``sbk_umon_atd`` at 1, 2 and 4 banks with 16, 32 and 64 sampled sets, and of ``sbk_umon_ctr`` at 1, 2 and 4 banks
   * - ``umon_elab``
     - none
     - synthesis lint of the same builds

Allocation engine
~~~~~~~~~~~~~~~~~

The allocation tests run at 16 ways and 16 partitions unless the name gives 8 ways (``w8``), 8 partitions (``p8``) or both (``small``).
``alloc_engine_w4`` runs at 4 ways and 8 partitions, the widths of the proof build.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``alloc_engine``
     - 1
     - directed snapshots (the specification's example, DR-15, ties, all-zero utility, minima above the pool, repeated slots, pool and pin limits) and 3,000 random snapshots against the reference model's allocation, with the inputs changed after each epoch end and a commit within 2,000 cycles
   * - ``alloc_engine_w8``, ``alloc_engine_p8``, ``alloc_engine_w8_p8``, ``alloc_engine_w4``
     - 2, 3, 4, 5
     - ``alloc_engine``
   * - ``alloc_smoke``
     - 41
     - cases worked by hand from the specification: the example, extents, pins, minima above the pool, the engine off, no participant, all-zero utility, a slot tie and the longest run
   * - ``alloc_smoke_small``
     - 42
     - pool and pin bits above the build, a slot on a partition outside the build, and no participant
   * - ``alloc_smoke_random``, ``alloc_smoke_random_small``
     - 43, 44
     - 300 random epochs against the behavioural model of the bench, with at least one commit and one error required

Lock, maintenance and scrub engines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine tests run at four banks, 16 ways, 16 partitions and an engine queue depth of 4 unless the name says otherwise.
Every request an engine sends must be one that its command makes, and only once.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``engine_preload``
     - 1
     - preloads of a long range, one line, an empty range, the first and the last lines of the address space and 12 random ranges, every line requested
   * - ``engine_release``
     - 2
     - a release after a preload whose failed lines are counted in LOCK_FAIL_CNT, and a release of another partition, every set requested
   * - ``engine_lock_suspend``
     - 3
     - SUSPEND 10 to 150 cycles into a preload or a release, with no request after it and the command left part done
   * - ``engine_lock_ignore``
     - 13
     - at 12 partitions, SUSPEND while idle, CMD 0, commands for another partition while a preload runs, and commands for partitions 12 to 15, which complete at once without effect
   * - ``engine_maint_range``
     - 4
     - range operations over a long range, one line, an empty range, two lines and 12 random ranges, every line requested
   * - ``engine_maint_set_way``
     - 5
     - 24 set and way operations, some naming a bank or way outside the build
   * - ``engine_maint_partition``
     - 6
     - a partition operation over every set and way, and one for a partition outside the build where there is one
   * - ``engine_maint_ignore``
     - 7
     - OP 0 and SCOPE 3 ignored, and commands written while a range runs ignored
   * - ``engine_maint_clean_wait``
     - 8
     - DONE held until every clean of the command has its B, with short and long write responses
   * - ``engine_scrub``
     - 9
     - the walk of every bank over sets and ways with the way fastest, one request per interval in quiet banks, owed requests sent after a stall, and the wrap of a full patrol
   * - ``engine_throughput``
     - 10
     - one request per cycle through each bank's queue, and an equal share of bank 0 for the three engines over 300 cycles
   * - ``engine_init_hold``
     - 11
     - commands and scrubbing set up during the reset sweep start when it ends, and no request before
   * - ``engine_concurrent``
     - 12
     - a preload, a release, a range operation and scrubbing at once on every bank
   * - ``engine_concurrent_depth_2``, ``engine_concurrent_depth_8``
     - 17, 18
     - ``engine_concurrent`` at queue depths 2 and 8
   * - ``engine_reset``
     - 16
     - four resets in the middle of every engine's work, then the status cleared and new commands completed
   * - ``engine_all_minima``
     - 14
     - every engine test at one bank, 8 ways and 8 partitions
   * - ``engine_all_two_banks``
     - 15
     - every engine test at two banks, 12 ways and 12 partitions
   * - ``engine_all_proof``
     - 19
     - every engine test at two banks of 4 sets, 4 ways and 8 partitions, with the suspended release following its command within two cycles and the share window taken against a range command, because a release or partition command of that build ends within a few tens of cycles

Prefetcher
~~~~~~~~~~

The prefetcher tests (``pf_``) run at four banks, 16 partitions and 8 stream entries unless the name gives the banks (``b``), partitions (``p``) or stream entries (``s``).
The bench compares the bank queues, the level registers and the counter read with its model in every cycle, so a test fails on the first request, level or count that differs.
The levels are compared twice a cycle, after the edge and again once the test has driven the next cycle's PF_CFG range, so a level output that follows the range before the edge fails as well.
The bank events are driven by the bench, either at random or by a stand-in that reports each popped prefetch as issued a few cycles later and most of them as useful.
Epochs are ended by the bench at short intervals, since the rules of the throttle do not depend on the epoch length.
The saturation tests run at four banks only, where the issued count of a partition reaches 2^24 - 1 in 4.2 million cycles and a test takes under a minute, against twice and four times as long at two banks and one.
The 32-bit wrap of PF_ISSUED and PF_USEFUL is not reached, and the counts go to 2^24 + 100.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Checks
   * - ``pf_stride``
     - 1
     - strides of +1, -1 and +3 at each level from a new stream across a page end into the next page, and runs of two and three accesses up to a page end at +1 and -1, with the lines formed per trigger during the catch-up, the lines sent on the first page and the first trigger on the next page worked by hand
   * - ``pf_stride_b1_p8_s4``
     - 2
     - ``pf_stride``
   * - ``pf_limit``
     - 31
     - strides of 1, 2 and 3 in both directions at levels 3 and 4 from one end of a page to the other, each access 12 cycles apart, with the lines sent by every access worked from the rules of the specification, and at each level a trigger in each direction cut by its limit inside the page required
   * - ``pf_repeat``
     - 3
     - repeats of a line at confidence 3 (each a trigger) and at confidence 0, stride changes, alternating strides, and accesses 1 to 4 cycles apart at each level, so that lists are ended by the next training of their entry and replaced by another entry's trigger, and kept through a trigger at level 0
   * - ``pf_repeat_b1_s4``
     - 4
     - ``pf_repeat``
   * - ``pf_streams``
     - 5
     - as many streams as entries on one port (all train), one more (every access replaces the least recently trained entry and none triggers), a stream touched again before a new one, random turns of three more streams than entries, three partitions on one page, a takeover refused to another partition, and two entries that expect one line in both allocation orders
   * - ``pf_streams_p8_s4``, ``pf_streams_b1_p8``
     - 6, 7
     - ``pf_streams``
   * - ``pf_ports``
     - 8
     - five ports streaming into one bank, each bank in turn and then every bank at once, two ports on one stream, pops at 0, 30 and 100 percent, with drops on a full queue and on the filter and lines waiting on a full candidate buffer required, and the filter drops of a second port 4 to 11 lines behind the first worked by hand
   * - ``pf_ports_p8_s4``, ``pf_ports_b1_s4``, ``pf_ports_b2``
     - 9 to 11
     - ``pf_ports`` (``pf_ports_b2`` at two banks, 12 partitions and 6 entries)
   * - ``pf_thresholds``
     - 12
     - 33 epochs worked by hand around each rule of the throttle: T of 15 and 16, I of 15 and 16, U x 16 against I x LOW and I x HIGH at equality and one off, HIGH and LOW above 16, levels 0 and 4, a trigger, an issued or a useful event in the cycle of the epoch end, and a CNT_CLEAR in the epoch, whose events still count in the epoch
   * - ``pf_thresholds_b1_p8_s4``
     - 13
     - ``pf_thresholds``
   * - ``pf_rise_fall``
     - 14
     - a used stream from level 0 rising one step per epoch to 4, random lines falling one step per epoch to a MIN_LEVEL of 1, and an unused stream falling from 4 to 0 and rising again to 1
   * - ``pf_rise_fall_b1_p8``
     - 15
     - ``pf_rise_fall``
   * - ``pf_clamp``
     - 16
     - seven ranges worked by hand (MIN_LEVEL above MAX_LEVEL, values above 4), then random PF_CFG writes while streams and epoch ends move the levels
   * - ``pf_clamp_p8_s4``
     - 17
     - ``pf_clamp``
   * - ``pf_saturation``
     - 18
     - 2^24 + 8 triggers of one partition and 2^24 + 8 issued of another in one epoch, then 2^24 + 100 issued and 2^24 + 8 useful of a third, each case chosen so that a wrapping or a wider count gives another level, and the counter reads after them
   * - ``pf_saturation_p8_s4``
     - 19
     - ``pf_saturation``
   * - ``pf_counters``
     - 20
     - every bank's issued and useful events in one cycle, a CNT_CLEAR with events in the cycle before it and in its own cycle worked by hand, then random events, clears and reads
   * - ``pf_counters_b1_p8``, ``pf_counters_b2``
     - 21, 22
     - ``pf_counters``
   * - ``pf_enable``
     - 23
     - ENABLE falling right after a trigger (its lines still sent, no later trigger), untrained accesses seen as a stride change on resuming, records in the cycle ENABLE falls and rises, and an epoch of accesses at ENABLE 0 counting no trigger
   * - ``pf_enable_b1_s4``
     - 24
     - ``pf_enable``
   * - ``pf_random``
     - 25
     - 100,000 cycles of streams, random lines, repeats, stride changes and a page shared by partitions on every port, random PF_CFG, HIGH, LOW and ENABLE, random epoch ends, bank events and clears, and two resets in mid-traffic with training in the first cycle after each
   * - ``pf_random_p8_s4``, ``pf_random_b1_s4``, ``pf_random_b1_p8``, ``pf_random_b2``
     - 26 to 29
     - ``pf_random``
   * - ``pf_random_start``
     - 30
     - ``pf_random`` from random register contents

Long forms
~~~~~~~~~~

``make test`` leaves out the tests below, and ``make test-long`` runs them in the simulator.
On a clean clone of sources a2b393c, whose RTL is that of the release, ``make test-long JOBS=6`` passed all 17 in 1,304 s of wall clock and 6,810 s of CPU on the idle 8-core machine, ``top_alloc_epochs`` the longest at 756 s.
A monitor or allocation test at the top level spends most of its cycles waiting for epoch ends, because an epoch lasts at least 65,536 cycles (interface specification, section Counters and epochs), and EPOCH_LEN cannot make it shorter, so each build of such a test costs minutes in the simulator.
``top_umon_counters`` runs 136,460 cycles at the default build, most of them waiting for its two epoch ends (the first at cycle 65,536 after INIT_DONE, the second 70,004 cycles later), and ``top_alloc_epochs`` runs six epochs, about 400,000 cycles.
The six epochs of ``top_alloc_epochs`` are not repeats, because each one has reuse depths or a case of its own (minima above the pool, a recovery, ties), so the test keeps all six.

Eight of them stay in CI in another form.
At the default and min builds, the coverage run of ``.ci/run`` (``make coverage-run`` with ``COV_BUILDS="default min"``) runs the same test with its own seed in the Verilator build of the harness, with the same bound checkers and a failed run failing the step (see `Simulators`_ and `Coverage`_).
That run gives both the result and the coverage of the test, so only its second run, in the simulator, leaves CI.
Verilator ran ``top_umon_counters`` in 90 s of CPU where the simulator took 262 s, both at sources b2db2b3 on the shared machine at a load average of 8 to 15.
In the simulator ``top_isolation_umon`` took 358 s of CPU and ``top_perf_realloc_stall`` 309 s (``make test JOBS=2`` on those two and two other tests at sources 8e7a351, load average 21 to 35).

The other builds leave CI where their state is the same as that of a build or a unit test that stays, and a build stays where it adds a shape that no other test in CI checks.
``top_umon_counters_b2s4`` stays in ``make test``, because it is the only monitor counter test at two banks and the only one in which every set is sampled.
``make test-long`` was run for ``top_umon_counters_p8`` alone (``TESTS_LONG=top_umon_counters_p8``, passed in 190 s at sources f1e5c03), and the other long forms have not been run through it yet.
Each monitor and allocation long form passed in the last full ``make test`` before it moved.
The release stress long forms were written as long forms and were never part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 26 32 42

   * - Test
     - What runs in CI instead
     - Why the long form adds no new state
   * - ``top_umon_counters``, ``top_umon_counters_min``
     - the same tests in the coverage run of the default and min builds
     - The checks and seeds are those of ``make test``, and the coverage step fails on a failed run. The assertions that use ``$isunknown`` have no effect there (see `Simulators`_).
   * - ``top_alloc_epochs``, ``top_alloc_epochs_min``
     - the same tests in the coverage run of the default and min builds
     - As above.
   * - ``top_isolation_umon``, ``top_perf_realloc_stall``
     - the same tests in the coverage run of the default build
     - As above. Their targets are checked there as in ``make test`` (no extra miss, no stall cycle), and the figures of `Measurements`_ come from ``make test-NAME`` in the simulator.
   * - ``top_umon_counters_max``
     - ``top_umon_counters`` at default and min in the coverage run and at b2s4 in ``make test``, ``top_dr7_sampling_all_banks_max``, ``umon_atd_random_b4_s64``, ``umon_atd_random_b1_s64``, ``umon_atd_directed_b1_s64``
     - The 64 sampled sets change only the set decode and the number of rows of the monitor slice, which the unit tests check at 64 sampled sets against the reference directories, and ``top_dr7_sampling_all_banks_max`` checks the counters of that build at the top level. The path from the banks to the counters and the register reads are the same RTL at every build.
   * - ``top_umon_counters_p8``
     - ``top_umon_counters_min`` and ``top_umon_counters_b2s4``, both at 8 partitions
     - The min and b2s4 builds also have 8 partitions, so they bind slot 6 to partition 9, above the build, as the p8 build does.
   * - ``top_umon_counters_b1``
     - ``top_umon_counters_min`` (one bank), ``umon_atd_random_b1_s64``, ``umon_atd_directed_b1_s64``, ``umon_atd_reset_b1_s64``, ``umon_ctr_random_b1``
     - One bank at the top level runs in the min build. One bank at 64 sampled sets is checked by the unit tests of both monitor blocks.
   * - ``top_umon_counters_s16``
     - ``top_umon_counters_min`` (16 sampled sets, 8 ways), ``umon_atd_random_b4_s16``
     - A directory has 16 entries whatever ``NUM_WAYS`` is, so 8 ways change nothing in the monitor, and 16 sampled sets at four banks are checked by the unit test.
   * - ``top_alloc_epochs_b2s4``
     - ``top_alloc_epochs`` at the default and min builds in the coverage run, ``alloc_engine_w4`` (4 ways, 8 partitions)
     - At 4 ways the pin and the minima leave one pool way to the search in epochs 0 to 4, so those five epochs give the same masks (see `Known weaknesses`_). The last epoch hands out a pool of 4 ways, and the search at 4 ways is checked against the reference model's allocation by ``alloc_engine_w4`` over 3,000 random snapshots.
   * - ``top_reset_epoch``, ``top_reset_epoch_b2s4``
     - ``top_reset_epoch`` in the coverage run of the default build, and the other reset tests in ``make test``
     - Each run waits for three epoch ends of 65,536 cycles. The resets in the allocation engine's work and at its commit are made only by these tests, so at the b2s4 build they run only in ``make test-long``. In the simulator ``top_reset_epoch`` took 556 s of CPU and ``top_reset_epoch_b2s4`` 344 s (``python3 dv/run_tests.py --jobs 2`` on the two, load average 25 to 28). Their time in the coverage run was not measured
   * - ``top_release_mix_long``, ``top_release_mix_kept_long``
     - the same tests in the coverage run of the default build
     - As above. The long forms run the same mix of features long enough to pass epoch ends of the allocation engine, where the test checks that the pool is shared out one way to each participant.
   * - ``top_release_mix_long_b2s4``, ``top_release_mix_kept_long_b2s4``
     - ``top_release_mix_b2s4`` and its two kept forms at the same mix of features, and the long forms of the default build in the coverage run
     - The short forms end before the first epoch end, so at the proof build the engine's reallocation under this traffic runs only in ``make test-long``. The engine's epochs at the proof build are checked against the model by ``top_alloc_epochs_b2s4``, also a long form, and its search at 4 ways by ``alloc_engine_w4``.
   * - ``top_pf_throttle_fall``
     - ``top_pf_throttle_rise``
     - The rise test brings a partition down from level 4 to MIN 1 in the same four epochs, by the same rules of the model. The long form adds a fall held at MIN 2, a level that stays at 0 under random traffic, and a rise held at MAX 2.
   * - ``top_pf_perf_progress``
     - ``top_progress_starvation`` and its m4 form, and the random prefetch tests with the progress checker bound
     - The orders and bounds are those of the release, and the prefetch tests of ``make test`` run under the bound checkers. The long form adds the starvation traffic with every partition prefetching.

Cover points
------------

Each cover point below is a situation that the plan requires a test to create.
Every point is written as a cover property, or as the bins of a covergroup, in the checker modules ``rtl/checkers/sbk_cover_*.sv``, which ``rtl/sbk_sva.f`` binds in every simulation.
A point whose name extends a name of the tables (``cp_write_hit_partial`` extends ``cp_write_hit``) belongs to that row.
``make coverage`` counts the hits of every point over the harness tests of its builds (see `Coverage`_).
It fails when a point named here is not written, when a written point is not named here, and when a point has no hit and is not listed under `Cover points not reached`_.
The tests in the column "Reached by" are those the plan wrote for the situation, and the table says when the test also fails without it.
``build/coverage/cover_points.txt`` gives the hits of every point and the harness tests that reached it in the last run.

Features
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Cover point
     - Situation
     - Reached by
   * - ``cp_read_hit``, ``cp_write_hit``, ``cp_write_hit_partial``
     - read hit, write hit of whole words, write hit with a partial word
     - ``top_directed`` (outcome required)
   * - ``cp_miss_fill``, ``cp_write_miss_full``
     - read or partial write miss with a fill, full-line write miss without one
     - ``top_directed`` (outcome required)
   * - ``cp_merge_read``, ``cp_merge_write_partial``, ``cp_merge_write_full``
     - secondary read and secondary partial and full-word write merged into a miss entry
     - ``top_dr4_target_overflow``, ``top_model_cex_6``
   * - ``cp_dirty_eviction``
     - dirty victim written back
     - ``top_directed`` (required)
   * - ``cp_bypass_read``, ``cp_bypass_write``, ``cp_bypass_merged_write``
     - read and write under an empty mask, and merged writes leaving as one bypass write
     - ``top_directed`` (outcome required), ``bank_bypass``
   * - ``cp_bypass_locked_mask``
     - a fill pass that finds every way of a non-empty mask locked
     - ``top_lock_all_ways`` (bypassed misses required by the model)
   * - ``cp_hit_other_way``
     - hit in a way outside the requester's mask
     - ``top_directed`` (outcome required)
   * - ``cp_merge_targets_full_read``, ``cp_merge_targets_full_write``
     - secondary read or write past eight targets
     - ``bank_dr4`` (required), ``top_dr4_target_overflow``
   * - ``cp_quota_reject``, ``cp_quota_reject_preload``
     - primary miss or preload miss at its partition's quota
     - ``bank_dr5`` (required), ``top_dr5_quota_one_random``
   * - ``cp_mshr_full``, ``cp_mshr_full_preload``
     - primary miss or preload miss with every miss entry in use
     - ``bank_dr6`` (built, not counted), ``top_model_cex_14`` (every miss entry of the bank taken), ``top_dr6_tag_flip_fills_pending``
   * - ``cp_eb_forward``, ``cp_eb_forward_alloc``, ``cp_eb_partial_wait``, ``cp_eb_newest``, ``cp_eb_newest_claimed``
     - forward from a full entry, miss entry waiting for a partial entry's write response, a second entry of one line, and a claim of the newest of several entries
     - ``evict_forward``, ``evict_partial``, ``evict_newest`` (all required), and ``cp_eb_newest_claimed`` at the top level only by chance in ``top_lock_release_race`` (one hit in the last coverage run)
   * - ``cp_eb_full``
     - no free eviction buffer entry
     - ``evict_full``, ``bank_dr2`` (required)
   * - ``cp_fill_error``, ``cp_write_error_writeback``, ``cp_write_error_bypass``
     - SLVERR or DECERR on a fill, on a write-back and on a bypass write
     - ``top_errors`` (logged values required), ``evict_errors``
   * - ``cp_exclusive_success``, ``cp_exclusive_fail``, ``cp_exclusive_replace_oldest``, ``cp_exclusive_two_banks``
     - exclusive success and failure, a 17th pair replacing the oldest, exclusive writes in two banks in one cycle
     - ``top_exclusive`` (responses required)
   * - ``cp_partition_error``, ``cp_partition_error_waits``, ``cp_partition_error_logged``
     - partition ID at or above ``NUM_PARTITIONS``, its event waiting for the error log, and its interrupt
     - ``top_part_range`` (required), ``frontend_mixed``
   * - ``cp_mask_commit_traffic``, ``cp_mask_commit_software``
     - mask change while a bank has a request at D, and a software commit
     - ``top_mask_commit`` (at least 5 required)
   * - ``cp_tag_single``, ``cp_tag_double``, ``cp_tag_stuck``
     - tag errors corrected in flight, invalidated, and found again in a set corrected before
     - ``bank_dr6``, ``bank_tag_uncorrectable`` (required), ``bank_tag_stuck``, ``top_ecc_tag`` (one extra cycle and invalidation required), ``top_tag_stuck`` (required), ``top_dr6_tag_flip_fills_pending``
   * - ``cp_data_single``, ``cp_data_poison``, ``cp_correction_pass``
     - data word corrected, data word poisoned, correction pass at D
     - ``bank_ecc_data`` (required), ``top_ecc_data`` (required), ``top_dr8_poison_round_trip``
   * - ``cp_poison_entry_made``, ``cp_poison_entry_updated``, ``cp_poison_entry_cleared``, ``cp_poison_fill_match``, ``cp_poison_full``, ``cp_poison_full_event``
     - every event of the poison table: an entry made, an entry's mask changed by a write-back, an entry cleared by whole-word writes, a fill read matching an entry, a poisoned write-back meeting a full table, and the fatal error event
     - ``evict_poison`` (required), ``top_dr8_poison_round_trip``, ``top_irq_sources`` (FATAL on the ninth line required)
   * - ``cp_irq_ecc_corrected``, ``cp_irq_ecc_uncorrectable``, ``cp_irq_downstream_error``, ``cp_irq_fatal``, ``cp_irq_partition_error``, ``cp_irq_epoch``, ``cp_irq_lock_done``, ``cp_irq_maint_done``
     - every interrupt cause of IRQ_STATUS set by its event
     - ``top_irq_sources`` (required, PART_ERR only at builds with fewer than 16 partitions)
   * - ``cp_error_events_same_cycle``
     - error events of two sources in one cycle
     - ``top_ecc_traffic``
   * - ``cp_reset_traffic``
     - reset in mid-traffic
     - ``top_reset_traffic``, ``top_reset_engines``, ``frontend_reset``, ``evict_reset`` (required), ``regs_reset_mid_traffic``, ``engine_reset``
   * - ``cp_reset_first_access``
     - address handshake in the first cycle that a ready is high after reset
     - ``top_reset_access`` (required), ``frontend_reset`` (required), ``regs_reset_mid_traffic``
   * - ``cp_rrb_full``
     - read return buffer full with R held
     - ``frontend_rrb_full`` (required)
   * - ``cp_wrr_weights``
     - grant while valid sources have unequal weights
     - ``frontend_wrr`` (required), ``top_cover_weights``, and at the top level ``top_progress_starvation``, ``top_progress_quota`` and ``top_progress_eb``, which raise the weights of ports 1 to 4
   * - ``cp_wrr_port0_min``, ``cp_wrr_port1_min``, ``cp_wrr_port2_min``, ``cp_wrr_port3_min``, ``cp_wrr_port4_min``, ``cp_wrr_engine_min``
     - grant to a port or the engine input whose weight field is 0
     - ``top_cover_weights``
   * - ``cp_wrr_port0_max``, ``cp_wrr_port1_max``, ``cp_wrr_port2_max``, ``cp_wrr_port3_max``, ``cp_wrr_port4_max``, ``cp_wrr_engine_max``
     - the 15th grant in a row to a port or the engine input whose weight is 15
     - ``top_cover_weights``
   * - ``cp_engine_request``
     - lock, maintenance or scrub request accepted in a bank
     - ``bank_preload``, ``bank_maint``, ``bank_scrub`` (all required), ``bank_rand_engine``, ``top_engine_random`` (at least 20 commands required)
   * - ``cp_monitor_update``, ``cp_monitor_update_banks_together``, ``cp_monitor_rebind``
     - directory update, updates from two banks in one cycle, a slot bound again
     - ``umon_atd_directed`` (required), ``top_umon_counters``
   * - ``cp_epoch``, ``cp_epoch_halving_with_event``
     - epoch end, and an epoch end that halves the counters in the cycle of a monitor event
     - ``umon_ctr_epoch`` (required), ``top_umon_counters`` (counters and an epoch end required)
   * - ``cp_reallocation``, ``cp_alloc_error``, ``cp_alloc_pin``, ``cp_alloc_pin_unheld``, ``cp_alloc_minimum``, ``cp_alloc_tie``
     - an automatic reallocation committed, and an allocation that fails for minima above the pool, meets a pinned way held by a participant and one held by none, raises a participant to its minimum, and grants between two equal utilities per way
     - ``top_alloc_epochs`` (masks predicted over six epochs), ``top_perf_realloc_stall`` (a mask change under hit traffic required), ``top_alloc_commit_fill`` (an engine commit with a fill in flight required)
   * - ``cp_preload``, ``cp_preload_miss``, ``cp_preload_fill``, ``cp_preload_fill_failed``, ``cp_preload_failure_counted``
     - PRELOAD command, preload miss, its fill pass, a preload whose fill failed, and a failure counted in LOCK_FAIL_CNT
     - ``bank_preload`` (required), ``top_lock_ranges``, ``top_lock_relocate``
   * - ``cp_preload_lock_in_place``, ``cp_preload_lock_dirty``, ``cp_preload_relock_own``, ``cp_preload_relocate_clean_victim``, ``cp_preload_relocate_dirty_victim``, ``cp_preload_fail_locked_other``
     - preload against a clean, a dirty and an own locked line in the mask, a relocation with a clean and with a dirty victim, and a line locked by another partition
     - ``bank_preload`` (required), ``top_lock_relocate``, ``top_lock_other_partition``
   * - ``cp_release``, ``cp_release_nothing``, ``cp_release_command``, ``cp_suspend``, ``cp_suspend_idle``
     - release pass with and without locked lines, RELEASE command, SUSPEND of a running and of an idle engine
     - ``bank_release``, ``engine_lock_suspend`` (all required), ``top_lock_suspend`` (a suspend in the middle of a preload required), ``top_lock_release_race``
   * - ``cp_maintenance``
     - every operation (clean, invalidate, clean and invalidate) by every scope (range, set and way, partition) against an absent, clean, dirty and locked line, as the 36 bins of the cross ``operation_scope_line``
     - ``top_maint_ops`` (every operation and scope in model order), ``bank_maint`` (required), ``engine_maint_range``, ``engine_maint_set_way``, ``engine_maint_partition``
   * - ``cp_scrub_valid``, ``cp_scrub_invalid``
     - scrub request to a valid and to an invalid way
     - ``top_scrub_idle`` (corrections and log required), ``top_scrub_traffic``, ``bank_scrub`` (required), ``engine_scrub``
   * - ``cp_counters_hit``, ``cp_counters_miss``, ``cp_counters_occupancy``, ``cp_counters_writeback``
     - hit, miss, occupancy change and write-back events of a bank
     - ``top_counters`` (required), ``regs_counters`` (required), and every bank test through its counter events

Rejects and holds at D
~~~~~~~~~~~~~~~~~~~~~~

Each reject reason and each hold of stage D is a point of its own, split by the cause the architecture manual gives for it (Bank, Rejects and blocking).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Situation
   * - ``cp_line_busy_write_after_read``
     - write to a line whose miss entry holds a read target
   * - ``cp_line_busy_pass_in_flight``
     - port request at D to a line whose miss entry has its fill pass in the pipeline
   * - ``cp_line_busy_preload``, ``cp_line_busy_maint``
     - preload or line maintenance request to a line with a miss entry
   * - ``cp_eb_full_bypass_write``, ``cp_eb_full_clean``, ``cp_eb_full_relocation``
     - bypass write, clean of a dirty line or relocation of a dirty victim without an eviction buffer grant
   * - ``cp_eb_full_fill_victim``, ``cp_eb_full_fill_bypass``
     - fill pass with a dirty victim, or with merged writes and no way, without an eviction buffer grant
   * - ``cp_eb_full_victim_register``
     - any pass rejected while the victim register is full
   * - ``cp_reject_correct_busy``
     - scrub request refused while the patrol's correction slot is held
   * - ``cp_hold_data_booked``, ``cp_hold_set``, ``cp_hold_response_space``, ``cp_hold_fill_reselect``, ``cp_hold_preload_decide``
     - D held for a booked data array, a set held by a read-modify-write, no response space, a fill pass choosing its victim again, and the first cycle of a preload

MSHR full, quota and target list rejects are the rows ``cp_mshr_full``, ``cp_quota_reject`` and ``cp_merge_targets_full`` above.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Cover point
     - Situation
     - Reached by
   * - ``cc_commit_fill_in_flight``
     - a fill pass installs into a way of another owner after a mask change made while miss entries were in flight
     - ``top_mask_commit`` (commit before the fill ends required, victim checked by the model), ``top_alloc_commit_fill`` (a software and an engine commit before the fill ends required, victim checked by the model), ``bank_bypass`` (mask emptied before the fill pass)
   * - ``cc_lock_other_way``
     - lock request for a line held outside the requester's mask, relocated
     - ``top_lock_relocate`` (relocation with clean and dirty victims, checked by the model), ``bank_preload`` (relocation required)
   * - ``cc_all_ways_locked``
     - a preload of a line outside the mask when every way of the mask is locked
     - ``top_lock_all_ways`` (failed preloads and bypassed misses required by the model), ``bank_preload`` (two failed preloads required)
   * - ``cc_release_vs_miss``
     - release pass that unlocks lines of a set with a miss entry in flight
     - ``top_lock_release_race`` (the release is sent under the misses), ``bank_release`` (the release pass between two fill passes of its set required)
   * - ``cc_exclusive_after_eviction``
     - successful exclusive write that misses, so its line left the cache after the exclusive read or was never installed
     - ``top_exclusive`` (clean and dirty line, EXOKAY required), ``top_maint_exclusive`` (eviction by maintenance, EXOKAY required), ``bank_maint``

Design review cases
~~~~~~~~~~~~~~~~~~~

Each case of the design review is a cover point named after its row.
The design review lists the tests that reach each case.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Situation
   * - ``dr1_second_miss_next_cycle``
     - a port request to a line whose miss entry was allocated in the cycle before
   * - ``dr2_victim_read_next_cycle``
     - a port request to a dirty victim one cycle after the pass that evicts it
   * - ``dr3_set_held``
     - a request waiting at D for a set held by a read-modify-write
   * - ``dr4_target_list_full``
     - a reject for a full target list
   * - ``dr5_quota_freed_after_reject``
     - a quota reject followed in the next cycle by a free quota of that partition
   * - ``dr6_fill_pass_tag_correction``
     - a fill pass that corrects a tag entry in flight
   * - ``dr7_sampled_outside_bank_0``
     - a monitor event from a bank other than bank 0
   * - ``dr8_poisoned_refill``
     - a fill read that matches a poison table entry
   * - ``dr9_last_miss_entry``
     - a port miss that takes the last idle miss entry of its bank
   * - ``dr10_banks_write_victims_together``, ``dr10_victim_register_full``
     - victim data from two banks for the buffer in one cycle, and a reject for a full victim register
   * - ``dr11_first_install_of_set``
     - the first install into a set after reset
   * - ``dr12_bypass_behind_full_entry``
     - a bypass write entry made behind a full entry of its line that waits for its write response
   * - ``dr13_claim_meets_write_response``
     - a claim pending or made while the entry's write response arrives or has arrived
   * - ``dr14_stuck_tag_again``
     - a tag correction in a set corrected before
   * - ``dr15_members_share_ways``
     - two participants of an allocation that hold the same pool ways
   * - ``dr16_preload_meets_miss``
     - a preload rejected for a miss entry of its line

Cover points not reached
~~~~~~~~~~~~~~~~~~~~~~~~

The points below had no hit in the last ``make coverage`` run, for the reason given.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Reason
   * - ``cp_alloc_pin_unheld``
     - No harness test pins a pool way that no participant holds.
   * - ``cp_epoch_halving_with_event``
     - No monitor event fell in the cycle of an epoch end. ``umon_ctr_epoch`` makes this case in the monitor bench.
   * - ``cp_wrr_port0_min``
     - The register block turns a weight field of 0 into 1 before the arbiter, so the arbiter never sees 0. ``top_cover_weights`` writes 0 to every field, and the grants then come at weight 1.
   * - ``cp_wrr_port1_min``
     - As above.
   * - ``cp_wrr_port2_min``
     - As above.
   * - ``cp_wrr_port3_min``
     - As above.
   * - ``cp_wrr_port4_min``
     - As above.
   * - ``cp_wrr_engine_min``
     - As above.

Invariants
~~~~~~~~~~

The four correctness invariants of the block are checked in simulation by assertions and models, and all four are also proved in part by ``make formal`` (see Formal proofs).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Checked by
   * - a line address is present in at most one way
     - bank checker (one copy per line in the set row at D, one MSHR per line), ``sbk_tag_array_sva`` (every row as the tag RAM writes it), bound at the top level and in the bank benches, and the ``pipe`` proof
   * - a fill never evicts a locked line or a way outside the requester's mask
     - bank checker (victim inside the mask and unlocked), ``sbk_tag_array_sva`` (the line that an install overwrites), the lock tests, which require locked lines to stay under pressure (``top_lock_all_ways``, ``top_lock_relocate``, ``bank_preload``), and the ``repl`` and ``pipe`` proofs
   * - every accepted transaction gets one response, in order within its ID
     - harness AXI masters and watchdog, front-end checkers, ``sbk_port_order_sva`` (no R or B without an open burst of its ID, R burst length against the oldest open AR of the ID), ``sbk_bank_req_sva`` (outcomes at D in issue order), ``sbk_port_rsp_sva`` (every response owed by an accepted line request), ``sbk_mshr_write_sva`` (every write merged into a miss entry answered or handed to the eviction buffer before the entry is freed), ``sbk_progress_sva`` (every burst answered within a bound), and the ``port`` and ``port.progress`` proofs
   * - data read equals the last data written
     - scoreboard and reference model, and the ``data`` proof

Formal proofs
-------------

``make formal`` runs the proofs below with SymbiYosys, two at a time (``FORMAL_JOBS``), and passes only when every proof passes.
A counterexample, an undecided proof, a time-out or a solver error fails the target with the proof's name and status, and the log is kept in ``build/formal``.
The harnesses are in ``dv/formal``.
They state their properties as immediate assertions over their own tracking state, because the proof front end (Yosys with ``read_slang``) takes no concurrent assertion of more than one expression.
The same invariants are written as concurrent assertions in ``sbk_tag_array_sva`` and ``sbk_port_order_sva``, which ``sbk_invariant_bind`` binds into every bank and port in every simulation.
It binds ``sbk_bank_req_sva``, ``sbk_port_rsp_sva`` and ``sbk_bank_way_sva`` as well, which assert what the ``pipe`` and ``port`` proofs assume of requests and responses (see Assumptions).
The progress bound is written as a concurrent assertion in ``sbk_progress_sva``, which it binds into the top level.

Every proof uses the proof build (2 banks, 4 ways, 4 sets, 4 MSHRs per bank, 8 partitions), and ``repl`` is also proved at 8 ways.
A whole bank from reset was tried first and dropped: the reset sweep and the miss path put the first install at about step 20, and the solver took over three minutes for step 18.
Reading the whole block into the proof tool was stopped before the solver started, after ten minutes at 256 sets and after several minutes at the proof build, so the top level is not used.

The bounded runs of ``pipe``, ``port`` and ``order`` use abc bmc3, which unrolls the and-inverter graph of the model and keeps only the logic that the assertions depend on.
The ``data`` tasks use smtbmc with bitwuzla, because abc bmc3 and smtbmc with yices were far slower on them.
The engine of each proof was chosen by the comparison at the end of Results.
Both engines replay a counterexample in simulation, and the summary of the run names the failing assertion and its step.

Harnesses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 46 20

   * - Proof
     - Units
     - Properties
     - Method
   * - ``repl``
     - ``sbk_repl``
     - The victim lies in the requester's mask and is never a valid locked line. An invalid way of the mask is taken first, else the unlocked way of highest rank. The request bypasses exactly when the mask holds no invalid and no unlocked way.
     - abc pdr, unbounded (the unit has no state)
   * - ``pipe``
     - ``sbk_bank_pipe`` and ``sbk_bank_ctl``, with the replacement unit and the bank's engine decisions
     - The D row equals the tag array as written since reset with the write decided one cycle earlier applied. The hit vector at D is the compare of the D row. A tag write leaves no line in two ways of its row, given a D row without one and no fill pass whose line already hits. A fill pass never overwrites a valid locked line or a valid line outside the requester's active mask at D.
     - BMC (abc bmc3), depth 7 from reset, with the tag and LRU arrays starting from any contents
   * - ``pipe.relocation``
     - as ``pipe``
     - A preload relocation never overwrites a valid locked line or a valid line outside the requester's active mask at D.
     - BMC (abc bmc3), depth 7, as ``pipe``
   * - ``port``
     - ``sbk_port`` (one port of two banks) and a bank model
     - No R beat or B response with an ID that has no open burst, and no more R bursts or B responses than bursts accepted for that ID. The n-th R burst of an ID has the length of the n-th AR of that ID, with RLAST on its last beat only. Its first beat is SLVERR exactly when the n-th AR had a partition error or starts in the failing line. The n-th B response of an ID is SLVERR exactly when the n-th AW had a partition error or covers the failing line. Every line request carries this port's index, a read or write opcode and a partition below ``NUM_PARTITIONS``, and read tags are unique while owed.
     - BMC (abc bmc3), depth 8 from reset
   * - ``port.progress``
     - as ``port``, with a bank model that takes and answers every request in time
     - Every read or write burst of one beat is answered (its R beat or its B taken) within 6 + 2 (n + 1) cycles of its address handshake, where n counts the other bursts open at the port while it is open.
     - BMC (abc bmc3), depth 14 from reset
   * - ``order.ci``
     - as ``pipe``, with the checks of ``pipe`` left out
     - Every outcome at D for a port belongs to a request of that port taken at A in an earlier cycle, and the request at D is the oldest of them. A reject of the port drops its younger requests and the one taken at A in the same cycle, and at most three requests of a port are in T to D. The model is the one of ``sbk_bank_req_sva``, kept for all five ports.
     - BMC (abc bmc3), depth 8 from reset
   * - ``fair.alloc``, ``fair.eb``
     - ``sbk_bank_rsv`` with a model of stage D and of the frees
     - While the tracked source (any one of the seven) waits and is not suspended, the units taken by other sources that it competes for, added to the sources whose records are older than its own, never exceed 5 in ``fair.alloc`` and 6 in ``fair.eb``. These are the other sources that can wait for the resource: the five ports and the engine input for MSHRs and quota units, and the fill passes as well for buffer entries. It competes for MSHRs while it waits for one or for its quota with the quota free, for its partition's quota units, and for buffer entries. The first of an order is never refused a unit of its order that is free.
     - abc pdr, unbounded, ``fair.alloc`` with the fill source of ``fair.fill`` assumed
   * - ``fair.fill``
     - as ``pipe``, with the checks of ``pipe`` left out
     - A decision at D for the fill source either accepts it or refuses it for a buffer entry, and no MSHR is allocated at D to the fill source.
     - abc pdr, unbounded, in the environment of ``pipe``
   * - ``fair.arb``
     - ``sbk_bank_arb``
     - While the tracked round-robin source stays valid, the other round-robin sources get at most the sum of their weights in grants before it is granted, with fill and correction passes at most every other cycle.
     - abc pdr, unbounded, weights fixed at 0 to 3, with the search order of ``fair.arb_order`` assumed
   * - ``fair.arb_order``
     - ``sbk_bank_arb``
     - The registered search order of the arbiter is the order that starts at the source holding the turn while that source has grants of its weight left, and at the next source otherwise, and the turn names a round-robin source.
     - abc pdr, unbounded, in the environment of ``fair.arb``
   * - ``data.word0`` to ``data.word7``
     - ``sbk_bank_data`` with the RAM wrapper and the SECDED codecs
     - Every read of one row of the data array, by a read, a merge, a correction, a scrub, a clean, a victim read or a relocation, returns at E the stored form of the last data that the operations issued at D wrote to one word of that row (its check bits from the code table, XORed with the poison pattern when the word is poisoned). The word is the one that the task's number names. A read response and a victim line carry the decode of that word, and a poisoned word raises the error flag of its beat.
     - BMC (smtbmc with bitwuzla), depth 9 from reset, with the data array starting from any contents
   * - ``data.short1`` to ``data.short7``
     - as ``data.word1`` to ``data.word7``
     - as ``data.word1`` to ``data.word7``
     - BMC, depth 7 from reset, as above
   * - ``data.codec``
     - ``sbk_secded64_dec``
     - The stored form of any 64-bit word decodes to the word with no error flag, and the stored form of a poisoned word decodes as uncorrectable.
     - abc pdr, unbounded (the unit has no state)

The ``port`` harness picks the ID, the ordinal n (0 to 14) and one failing line address as free constants.
The bank model fails every response of that line, so the response of each burst shows whether the burst holds the line, and a burst answered out of its place shows a mismatch.
Read data and the write buffer are cut from the ``port`` proof (``cutpoint``), because no property reads them.
The cut takes the return buffer lines, the line register of the R channel, and the data and strobes of the write buffer.
The design is read without lowering its processes (``read_slang --no-proc``), and the registers are cut as soon as the processes are lowered, before the first optimization.
When the write buffer was cut after ``prep``, its byte lanes (eight slots of 512 bits, one write multiplexer per byte) took about half of the front end's processor time (see Results).
Each cut first counts the signals that it names (``select -assert-count``), so that a renamed signal fails the proof instead of leaving the cut empty.
Depth 8 lets two bursts of one ID, of one line each, be accepted in consecutive cycles, answered by the bank model in the opposite order and responded to. ``b_order_ignored`` below shows a B response out of its place at step 5. Bursts of more lines, and longer stalls of the bank model, are beyond the bound.

``port.progress`` builds the same harness with ``PROGRESS`` set.
Its bank model issues a request into the stages whenever the port's queue offers one and there is room, accepts it at D in the next cycle and never rejects.
It answers the accepted requests in the order of acceptance, one per cycle, and the oldest unanswered one within K = 2 cycles (``ANSWER_LIMIT``).
The master sends bursts of one beat, offers each W beat with or after its AW, and keeps RREADY, BREADY and the error channel's ready high.
The harness tracks the burst of the symbolic ordinal and ID in each direction and asserts that its age, counted from the cycle after its address handshake, stays within 6 + K (n + 1) cycles until its response is taken, where n counts the other bursts open at the port at any time while it is open.
The fixed part of 6 cycles was taken from the write path, which is the longer one, and is one cycle loose: the same harness with a fixed part of 5 (``-G PROGRESS_BASE=5``) also found no counterexample to depth 14 in 248 s.
With a fixed part of 4 the write assertion fails in step 9, where a write accepted in step 1 alone at the port waits 7 cycles, so 5 + K is the latency of a lone write and 6 leaves one cycle of slack.
Each other burst and the tracked burst itself can take up to K cycles of the one answer per cycle, and a burst accepted later can still go first, because a read goes ahead of a write at the queue and the R and B channels pick among IDs.
A first version counted only the bursts open at the handshake, and the proof showed a write overtaken that way at step 11.
The ordering properties of ``port`` are not asserted in this task, because ``port.ci`` proves them with a free bank model.

The ``fair`` harness decides one request of any source at D in any cycle, against an abstract bank of 3 MSHRs, two partitions with a quota of 2 each, or 2 buffer entries, with the reject order of the bank's decision.
A refused source offers the same request again, as its queue rewinds to it, and any source may be refused for a line wait instead.
The quota wake levels are free inputs, and in ``fair.eb`` the engine may take an entry in a cycle with no outcome, once per visit at D, after which it is accepted (a preload that no commit makes choose again).
In ``fair.alloc`` a request of the fill source never needs an MSHR, so it is accepted or refused for a line wait and never joins the MSHR or quota orders. ``fair.fill`` proves this of the bank's own stages and decision.
The two parts give the order bound of the specification (section Fairness and progress): once first, a source takes the next unit freed, and it reaches D within one arbiter round while it stays valid.
The buffer's ownership across banks is not in the harness, and is checked in simulation by the eviction buffer checker.

The ``pipe`` harness leaves out the reset sweep, so the tag and LRU arrays hold any contents when the first request arrives, including codes with tag errors.
A bounded run from there covers every state of the arrays, and the depth bounds only the pipeline history.
The three stages T, C and D and the array write one cycle after D hold at most four requests that can meet on one set, and 7 cycles let three of them pass D after reset.
Longer holds at D are not covered.
``make formal-full`` runs ``pipe`` to depth 8 and ``port`` to depth 9 (``pipe.full`` and ``port.full``), each one step deeper than in CI, with abc bmc3.
Both tasks pass at these depths (see Results). ``port`` did not complete step 9 in the time given to it below, and ``pipe`` has not been tried at depth 9.
``pipe.full`` also assumes that a fill pass leaving D never hits its line (``FILL_MISSES``), which ``pipe.ci`` assumes only for the one-way step.
Without it, abc bmc3 found a counterexample in step 7 that the design cannot reach.
The free array held the line of a fill pass in way 0, the fill pass failed (its downstream read failed) and installed nothing, and a preload of the same line behind it in C took the fill's victim way (way 2) as its own, as a request behind a fill does.
The preload then relocated the line of way 2 into way 0, and the release behind it was given a hit in way 0, whose new tag is not its line.
Because a fill pass never finds its line installed, a request behind a failed fill misses and does not relocate.
The same run without the assumption passes at depth 7, the depth of ``pipe.ci``.
``pipe.full`` was an unbounded proof under abc pdr before, and it never finished.
``make formal-pipe.full`` under abc pdr at commit 9cfae8b proved 8 of the 17 assertions and left the other 9 undecided. Each pass of the prover timed them out, and its last complete pass ended in frame 8.
It was stopped after 5693 s, of which about 47 minutes were a pause while simulations used the machine, and the prover had used 24 minutes of processor time.
An earlier ``pipe`` harness, which checked the install rule on relocations as well, ran under abc pdr for twelve minutes and was stopped with 8 of its 17 assertions proved and the rest undecided.
Under abc bmc3 with the assumption, the ``pipe`` harness took 207 s of solver time for steps 0 to 7, of which 161 s went to step 7.
k-induction and a strengthened invariant for ``pipe`` have not been tried.
``port.full`` was set to depth 12 before and never reached it.
Under smtbmc with bitwuzla, ``make formal-port.full`` at commit 1e45ee7 found no counterexample in steps 0 to 9, then spent over 20 minutes on step 10 and was stopped after 2338 s at a load average of about 30.
Under abc bmc3, steps 0 to 8 took 420 s of solver time at a load average of about 20, and step 9 had not finished after 6 minutes, when the run was stopped.

The ``order`` harness binds its model into the ``pipe`` harness and keeps that harness's assumptions, among them the line's bank and the way field, which ``sbk_bank_req_sva`` and ``sbk_bank_way_sva`` assert in simulation.
The assertions of ``pipe`` are removed from it (``chformal``), because ``pipe.ci`` proves them.
Depth 8 holds a request taken at A in step 1 that leaves D in step 4, with the three requests of its port taken behind it reaching D by step 7 when no stage holds, so a reject in step 4 and each younger request that it must drop are covered.
Longer holds, and requests taken after a reject, are beyond the bound.

The ``data`` harness picks the row (set and way) as a free constant and tracks one word of it, which its parameter ``WORD`` fixes for each task.
Each task therefore compares the parity of its own word's bits only.
A single task with the word chosen freely made the solver compare the parity of a selected word with the selected parity of every word, and it did not finish step 5 in several minutes.
The tracked word follows the interface specification in the order of D: a fill installs it, poisoned when its poison bit is set, a write of all eight bytes makes it good, and a partial write merges its bytes and keeps its poison.
A relocation out of the tracked row takes the word and its poison along to the new way, and the reads of that way are checked from then on.
A relocation into the tracked row from another way brings in a word that is not tracked, and the tracking stops until the next install or full-word write.
The row is free, so every relocation whose source row holds a known word is covered by the first case.
Corrections and scrubs leave the word unchanged, because no error is injected.
Until its first install or full-word write the word is not known and nothing is checked, so the array needs no initial contents.
The stored word and its check bits are asserted apart, and the check bits against the code table applied to the stored word, so the solver compares parity trees only over the same bits.
Compared with the tracked word directly, the check bits kept the solver at step 7 for over a minute.
The decoder is taken as correct inside the ``data`` tasks, by an assumption that ``data.codec`` proves for every word, so the decode inside the merge stays out of the bounded proof.
The outputs of all eight decoders are cut (``cutpoint``), so that this assumption is all that the proof knows of the tracked word's decode.
The check bits of the other seven words' encoders are cut as well, because every word is encoded from its own data bits and written under its own word mask, so they never reach the tracked word.
A cut lets the cut signal take any value, so a run that passes with it also passes without it.
Both cuts count the signals that they name, as the ``port`` cuts do.
With both cuts, ``data.word0`` took 55 s of processor time instead of 139 s, and 78 s with the decoders cut alone (see Results).
Depth 9 holds a fill at D in step 1, a partial write or a relocation at D in step 3 whose write at E comes in step 5, and a read at D in step 6 that returns at E in step 8.
Depth 7 holds a fill or a full-word write at D in step 1 and a read at D in step 3, after the write at M has used the RAM in step 2, which returns at E in step 5.
It holds no merge and no relocation ahead of the read.
``make formal`` runs word 0 at depth 9 and words 1 to 7 at depth 7 (``data.short1`` to ``data.short7``), and ``make formal-full`` runs all eight words at depth 9, because the eight full tasks took 2,836 s added up against 1,016 s for the ``data`` tasks in CI (see Results).
Two merges or relocations of the word before a read, and holds at D between them, are beyond the bound.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Proof
     - Assumption and reason
     - Discharged by
   * - ``repl``
     - The ranks of a set are a permutation of the ways, because every rank update keeps them one.
     - bank checker (``d_valid |-> is_permutation(d_ranks)`` and the same for every LRU write), in every simulation
   * - ``pipe``
     - The same, on the ranks at D.
     - as above
   * - ``pipe``
     - A request reaching stage A has a class (source and opcode that decode), its line belongs to the bank, and its way field names a way of the build.
     - bank checker (class at A), ``sbk_bank_req_sva`` (``line_in_bank``) on every request offered to A, bound into every bank in every simulation, and ``sbk_bank_way_sva`` (``way_in_build``) on the requests to every bank, bound into the top level. The way field is not checked in the bank bench, because ``bank_maint_small`` sends a set and way request with a way past the build on purpose.
   * - ``pipe``
     - The miss entries, eviction buffer, exclusive monitor and data stages drive their inputs freely.
     - none needed (no constraint)
   * - ``pipe``
     - A fill pass whose line already hits in its row is left out of the one-way step.
     - bank checker (``d_leave && cls == CLS_FILL |-> !(|d_hit)``), in every simulation
   * - ``pipe.full``
     - A fill pass that leaves D never hits its line (``FILL_MISSES``), for every assertion.
     - as above
   * - ``port``
     - The AXI master keeps VALID and the payload stable until READY, drives no VALID in reset, and sends only bursts that the interface specification allows (AxSIZE at most 4, no AxBURST 3, WRAP of 2, 4, 8 or 16 beats from an aligned address, INCR within 4 KiB).
     - AXI4 rules as the interface specification states them
   * - ``port``
     - The bank answers a request of this port at D in issue order, no earlier than the cycle after issue. A reject drops the requests of the port behind it and the one issued in the same cycle. At most three requests of the port are in stages T to D.
     - ``sbk_bank_req_sva``, bound into every bank in every simulation. It keeps the requests of each port taken at A in order and drops them all on a reject of that port, together with one taken in the same cycle. ``answer_after_issue`` requires one of them for every outcome of the port at D, ``answer_in_issue_order`` requires the request at D to equal the oldest, and ``three_in_flight`` allows at most three. A killed request that reaches D therefore fails one of the first two. The same model is proved on ``sbk_bank_pipe`` and ``sbk_bank_ctl`` to depth 8 by ``order.ci``.
   * - ``port``
     - A response names an accepted and unanswered line request, once per read tag and once per line request of a write tag.
     - ``sbk_port_rsp_sva``, bound into every port in every simulation. It takes the accepted requests from the port's own view (issue to a bank and the outcome at D of that bank) and counts the responses owed per tag. ``read_response_owed`` and ``write_response_owed`` require every response of a bank or the eviction buffer to use up one owed response of its tag, ``response_to_this_port`` requires the port field to match, and ``read_tag_unique`` requires a read tag to be free when a bank accepts it. That every accepted request is answered at all is not asserted. ``top_*`` tests end with every burst answered (harness watchdog).
   * - ``fair.arb``
     - The arbiter's registered search order follows its turn and the grants of the turn, as ``fair.arb_order`` states it.
     - the ``fair.arb_order`` proof, which runs in the same harness with the same assumptions and asserts what ``fair.arb`` assumes. A fault that breaks the order can pass ``fair.arb``, because the assumption then removes the traces that show it (``order_past_turn`` below does), so the two tasks hold only together, and ``make formal`` runs both
   * - ``fair.alloc``
     - A request of the fill source at D needs no MSHR, because a fill pass already holds the MSHR that it installs from. The bound of 5 rests on it, since a seventh source of the MSHR orders would add one.
     - the ``fair.fill`` proof, which asserts on ``sbk_bank_pipe`` and ``sbk_bank_ctl`` that every decision at D for the fill source is an acceptance or a refusal for a buffer entry, and that no MSHR is allocated to it, under the assumptions of ``pipe`` above. As with ``fair.arb``, a fault that gives the fill source an MSHR can pass ``fair.alloc``, so ``make formal`` runs both
   * - ``data``
     - The read at D that an operation uses is issued in the same cycle, with no write booked in it, and reads the operation's own set and way. A relocation issues its read the same way from its source way.
     - ``sbk_bank_data_sva`` (``read_issued``, ``read_of_own_row``), bound into the data unit of every bank in every simulation, the bank checker (``data_ram_now_free``) and ``sbk_bank_req_sva`` (``move_reads_hit_way``, the relocation's source way is the way its line hits)
   * - ``data``
     - No operation is issued at D on a set that a merge, a correction or a relocation holds until its write at E.
     - ``sbk_bank_data_sva`` (``held_set_untouched``)
   * - ``data``
     - A fill install or full-word write issued at D meets no rewrite booked for the next cycle.
     - bank checker (``data_ram_next_free``) and ``sbk_bank_data_sva`` (``write_at_m_free``)
   * - ``data``
     - A full-word write carries only whole words and no poison (a partial word goes to a merge).
     - ``sbk_bank_data_sva`` (``write_whole_words``)
   * - ``data``
     - The read set equals the operation's set.
     - none needed, because the bank connects both to one signal
   * - ``data``
     - The decoder returns a word stored with its check bits as the word with no error flag, and a word stored poisoned as the word with the uncorrectable flag.
     - the ``data.codec`` proof

Results
~~~~~~~

Each task of ``make formal`` was run alone with ``make formal-TASK`` under ``nice -n 5``, one or two at a time, on the shared machine at a load average of 20 to 40 from other work.
The table gives the processor time of all its processes (user and system time of the make target), before the changes of this section at commit 3441382 and after them at commits 84a892c (``data``), e4be742 (``port``) and 0672bdd (``fair.arb``).
Under that load the processor time of one task varies by up to a third between runs, so differences smaller than that are not significant.
The sum over the tasks fell from 1,019 s to 655 s (19 tasks) with the ``port`` and ``data`` cuts, and to 618 s (20 tasks) with the search order of ``fair.arb`` proved apart, with the unchanged tasks at their figures before.
``make formal FORMAL_JOBS=1`` at the sources of commit 72b2a4f, before the ``fair.arb`` change, ran all 19 tasks one after another under ``nice -n 5`` in 895 s, at a load average of 13 to 25, and used 568 s of processor time. Every proof passed.
``make formal`` with ``FORMAL_JOBS=2`` at commit 113afb8 ran the 20 tasks in 315 s under ``nice -n 5``, at a load average of 9 to 15, and used 594 s of processor time. Every proof passed.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - Task
     - Before
     - After
     - Change
   * - ``port.ci``
     - 131 s
     - 59 s
     - the write buffer and the R line register cut before the first optimization (see `Harnesses`_). The front end took 22 s instead of 77 s, and the and-inverter graph 22 s instead of 32 s
   * - ``port.progress``
     - 137 s
     - 59 s
     - as ``port.ci``. The front end took 26 s instead of 94 s, and the and-inverter graph 24 s instead of 32 s
   * - ``data.word0``
     - 139 s
     - 55 s
     - decoders and the other words' encoders cut
   * - ``data.short1`` to ``data.short7``
     - 245 s (22 to 43 s each)
     - 115 s (12 to 21 s each)
     - as ``data.word0``
   * - ``fair.arb``, ``fair.arb_order``
     - 61 s, none
     - 19 s, 5 s
     - the search order proved apart and assumed (see `Assumptions`_). A second run of ``fair.arb`` took 17 s
   * - ``fair.alloc``, ``fair.eb``
     - 125 s, 57 s
     - unchanged
     - no cheaper form found, see below
   * - ``order.ci``
     - 45 s
     - unchanged
     -
   * - ``pipe.ci``, ``pipe.relocation``
     - 33 s, 35 s
     - unchanged
     -
   * - ``repl.ways4``, ``repl.ways8``, ``data.codec``
     - 1 s, 8 s, 1 s
     - unchanged
     -

``fair.alloc`` and ``fair.eb`` take over a quarter of the remaining time, all of it in abc pdr, and most of that on two of the seven assertions of ``fair.alloc``, which the prover times out and retries in each pass until it proves them in frame 12.
A lemma for them in the manner of ``fair.arb_order`` was tried: the ages of the records form a strict order (of two records exactly one is older, and older is transitive).
It was proved for each task in about 4 s, but with it assumed ``fair.eb`` took 94 s instead of 57 s and ``fair.alloc`` had not finished after three and a half minutes of wall clock. With only its first half assumed (no transitivity), ``fair.eb`` took 96 s. The lemma is therefore not used.
The and-inverter graph of ``fair.alloc`` was given to abc pdr directly, with the options that ``sby`` uses and with sequential folding of the constraints (``fold -s``), structural flop priorities (``-y``) or flops ordered by cost (``-f``).
The three variants took 86 s, 89 s and 96 s of processor time, one at a time.
The default and ``fold -s``, run side by side, took 80 s and 75 s, and the default had taken 125 s inside its ``make`` run, so the differences lie within the spread of the load and the engine was left as it was.

With the fill source left out of the MSHR orders and the bound lowered from 6 to 5, ``fair.alloc`` took 36 s of processor time (83 s of wall clock), against 152 s (246 s) for the harness before at commit acf5f97, the two run side by side under ``nice -n 5`` at a load average of about 35.
``fair.fill`` took 14 s (36 s), so the two together take a third of the processor time of ``fair.alloc`` before.
The same harness with a bound of 4 fails in step 13, so 5 is the least bound that holds against the model of the frees.

A ``data`` harness that tracks the seven words of the short tasks in one run was tried. Before the cuts it was stopped in its last step after 160 s of processor time, against 245 s for the seven tasks, and with the cuts after 101 s, against 115 s, so it is not used.
Cutting the tracked word's encoder as well, with its output assumed equal to the code table, gave a counterexample in step 5 in which the stored check bits did not follow the assumed ones. The cause was not found, so that cut is not used.

``make formal`` at commit 8aace6d took 1,344 s with ``FORMAL_JOBS=2`` under ``nice -n 5`` on the shared machine (8 cores), at a load average of 20 to 40 (27 on average), and used 971 s of processor time.
Before the port, order and pipeline proofs moved to abc bmc3, the same target took 1,423 s on an idle machine with eight proofs at a time.
In the last ``.ci/run`` (sources f417880, eight proofs at a time at a lowered priority beside the tests and two layout runs) it took 1,840 s.
The table gives each task of that run, the wall clock time and the processor time of its processes, which the load held to a third to a half of the wall clock.
The earlier time is a single run with the engine that the proof used before (smtbmc with bitwuzla for every bounded proof), most of them at a load average of 30 to 40, and for the four longest proofs also the time in the idle run.
Times vary by a factor of two or more with the load.
Each ``port`` task spends most of its time in the proof front end: ``port.progress`` took 175 s to read the design, 221 s to write the and-inverter graph and 27 s in the solver.
In the first run the return buffer lines were still part of the ``port`` model, because the ``cutpoint`` selection named them as a module and matched nothing.
With the selection fixed (commit 479587f), the and-inverter graph of ``port.ci`` took 84 s instead of 251 s, and the task took 352 s (153 s of processor time) at a load average of about 23.
``port.progress`` then took 143 s (120 s of processor time, 35 s of it for the and-inverter graph) at a load average of about 15.
A second run of ``make formal``, at the sources of commit faa59f7 with the cut fixed, took 418 s at a load average of 6 to 12 (9 on average) and used 686 s of processor time. The table gives its wall clock time with the processor time in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 15 16 11 8 8 12 15 15

   * - Proof
     - Result
     - Engine
     - Time
     - CPU
     - Second run
     - Earlier time
     - Note
   * - ``repl.ways4``
     - proved
     - abc pdr
     - 2 s
     - under 1 s
     - 1 s (under 1 s)
     - 7 s
     -
   * - ``repl.ways8``
     - proved
     - abc pdr
     - 19 s
     - 9 s
     - 8 s (6 s)
     - 50 s
     -
   * - ``pipe.ci``
     - no counterexample to depth 7
     - abc bmc3
     - 100 s
     - 37 s
     - 34 s (32 s)
     - 202 s
     -
   * - ``pipe.relocation``
     - no counterexample to depth 7
     - abc bmc3
     - 98 s
     - 36 s
     - 31 s (31 s)
     - 194 s
     - failed at step 5 before the fix below
   * - ``port.ci``
     - no counterexample to depth 8
     - abc bmc3
     - 516 s
     - 215 s
     - 136 s (120 s)
     - 650 s, 1,239 s on the idle machine
     -
   * - ``port.progress``
     - no counterexample to depth 14
     - abc bmc3
     - 431 s
     - 210 s
     - 122 s (122 s)
     - 346 s, 805 s on the idle machine
     - earlier time alone with ``make formal-port.progress`` at commit 088a855, load average about 30
   * - ``order.ci``
     - no counterexample to depth 8
     - abc bmc3
     - 97 s
     - 38 s
     - 27 s (29 s)
     - 102 s, 307 s on the idle machine
     - 16 assertions; an earlier run passed with none (see below)
   * - ``data.word0``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 336 s
     - 126 s
     - 119 s (99 s)
     - 166 s, 1,104 s on the idle machine
     - earlier time with one other task, load average about 25
   * - ``data.short1``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 113 s
     - 33 s
     - 29 s (26 s)
     - 110 s
     -
   * - ``data.short2``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 79 s
     - 40 s
     - 36 s (33 s)
     - 119 s
     -
   * - ``data.short3``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 79 s
     - 39 s
     - 31 s (30 s)
     - 48 s
     - earlier time with one other task, load average about 25
   * - ``data.short4``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 105 s
     - 47 s
     - 38 s (36 s)
     - 148 s
     -
   * - ``data.short5``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 95 s
     - 39 s
     - 35 s (34 s)
     - 131 s
     -
   * - ``data.short6``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 123 s
     - 43 s
     - 35 s (35 s)
     - 153 s
     -
   * - ``data.short7``
     - no counterexample to depth 7
     - smtbmc bitwuzla
     - 110 s
     - 38 s
     - 32 s (33 s)
     - 136 s
     -
   * - ``data.codec``
     - proved
     - abc pdr
     - 2 s
     - under 1 s
     - under 1 s (under 1 s)
     - 5 s
     -

``make formal-full`` runs the tasks below besides those of ``make formal`` that it shares (``repl``, ``pipe.relocation``, ``data.word0``, ``data.codec``, ``order.ci`` and ``port.progress``).
They were run at commit faa59f7 with ``make formal-TASK``, one or two at a time under ``nice -n 5``, at a load average of 7 to 28 (17 on average), and every one passed.
The shared tasks passed in the ``make formal`` run above, and ``port.progress`` passed again after the ``port`` cut was fixed. ``make formal-full`` as one target was not run.
The earlier time of ``data.word1`` to ``data.word7`` is a single run at a load average of 30 to 40.
After the ``port`` and ``data`` cuts (see Harnesses), ``make formal-port.full`` (sources of commit e4be742) and ``make formal-data.word1`` to ``make formal-data.word7`` (commit 72b2a4f) were run again one at a time, beside ``make formal`` at a load average of 13 to 25, and every one passed.
``port.full`` used 163 s of processor time, and ``data.word1`` to ``data.word7`` 42 s, 59 s, 73 s, 68 s, 123 s, 74 s and 70 s.

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 10 10 30

   * - Proof
     - Result
     - Engine
     - Time
     - CPU
     - Earlier time
   * - ``pipe.full``
     - no counterexample to depth 8
     - abc bmc3
     - 252 s
     - 112 s
     - abc pdr, 9 of 17 assertions undecided, stopped after 5,693 s
   * - ``port.full``
     - no counterexample to depth 9
     - abc bmc3
     - 606 s
     - 324 s
     - depth 12 with bitwuzla, stopped in step 10 after 2,338 s
   * - ``data.word1``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 327 s
     - 138 s
     - 453 s
   * - ``data.word2``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 311 s
     - 149 s
     - 531 s
   * - ``data.word3``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 232 s
     - 128 s
     - 345 s
   * - ``data.word4``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 258 s
     - 130 s
     - 307 s
   * - ``data.word5``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 193 s
     - 155 s
     - 398 s
   * - ``data.word6``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 165 s
     - 144 s
     - 410 s
   * - ``data.word7``
     - no counterexample to depth 9
     - smtbmc bitwuzla
     - 101 s
     - 101 s
     - 226 s

The engines were compared on single tasks before the change, on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 18 20 44 18

   * - Task
     - Engine
     - Result
     - Load average
   * - ``port.ci``
     - abc bmc3
     - depth 8 in 169 s, of which 17 s in the solver
     - 3 to 10
   * - ``port.ci``
     - smtbmc with yices
     - steps 0 to 6 in 32 s, step 7 not finished after 90 s, stopped
     - about 10
   * - ``port.progress``
     - abc bmc3
     - depth 14 in 180 s, of which 6 s in the solver
     - 10 to 13
   * - ``order.ci``
     - abc bmc3
     - depth 8 in 75 s
     - about 21
   * - ``pipe.ci``
     - abc bmc3
     - depth 7 in 80 s
     - about 18
   * - ``pipe.relocation``
     - abc bmc3
     - depth 7 in 76 s
     - about 18
   * - ``data.word0``
     - abc bmc3
     - step 6 alone took 261 s, stopped in step 7
     - 10 to 16
   * - ``data.word0``
     - smtbmc with yices
     - step 6 took 166 s, step 7 not finished after 160 s, stopped
     - 20 to 27
   * - ``data.short1``
     - smtbmc with bitwuzla
     - depth 7 in 30 s
     - about 15
   * - ``data.short1``
     - smtbmc with yices
     - step 6 not finished after 160 s, stopped
     - 15 to 20

The first run of ``order.ci`` passed with no assertion in its model.
The front end flattens the bound model into the harness, so the step that removes the harness's own assertions removed the model's as well.
The harness's assertions are now told apart by their source file, and a proof whose model holds no assertion now fails.

The ``pipe.relocation`` proof found a fault that has since been fixed.
A preload that hit its line in a way outside its partition's mask held D for one cycle and chose the relocation way from the mask of that first cycle.
When MASK_ACTIVE of the partition changed in the next cycle, the line was still moved into the way chosen before, and the valid line there was evicted although that way was no longer in the mask.
In the counterexample (step 5) the mask of partition 12 was 0xD in the first cycle, way 2 was chosen, and the mask was 0xB when the move was written.
A preload now chooses again when its mask changes, as a fill pass does, and the proof passes.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof was shown to fail on a copy of the design with one deliberate test bug.
These are test bugs, applied by ``dv/formal/plant.py`` to a copy of ``rtl/`` under ``build/formal/bugs`` and never to the design, and ``make formal-bugs`` runs them all.
They are listed in ``dv/formal/bugs.tsv``, and one run of ``make formal-bugs`` at commit 63e2ff9 caught the first five in 841 s.
``merge_drops_old_bytes``, now against ``data.word0``, and the bugs from ``fill_skips_word_5`` on were run with ``plant.py --only``, two at a time, at commit 2d27d1a, and ``scrub_walks_every_way_field`` and ``answer_next_tag`` again at commit ebaa5e0 after their checker or row changed. Every one was caught.
The last four rows are for the simulation checkers.
Their proof column names a top-level test, which ``plant.py`` runs on the copy, and the row passes only when the test fails on the assertion that the table names.
Their counterexample is the cycle of the first failing assertion.
``b_completion_dropped`` was run on its own with ``plant.py --only`` at commit 088a855 and was caught in step 11, the first step in which a write burst accepted in step 1 is past its bound.
After the ``pipe``, ``port`` and ``order`` proofs moved to abc bmc3, the six bugs of those proofs (``mask_change_ignored``, ``stale_row_at_d``, ``b_order_ignored``, ``relocation_mask_change_ignored``, ``reject_spares_request_at_t`` and ``b_completion_dropped``) were run again with ``plant.py --only``, one or two at a time, at commit 8aace6d, and each was caught in the step that the table gives. ``b_order_ignored`` and ``b_completion_dropped`` were caught in the same steps again at commit faa59f7, after the ``port`` cut was fixed.
After the ``port`` and ``data`` cuts of commits c99b288 to e4be742, the bugs of the changed proofs (``b_order_ignored``, ``b_completion_dropped``, ``merge_drops_old_bytes``, ``fill_skips_word_5`` and ``move_clears_poison``) were run again with ``plant.py --only``, one at a time, and each was caught in the step that the table gives. ``zero_weight_counts_twice`` and ``order_past_turn`` were added with the split of ``fair.arb`` (commit 0672bdd) and run the same way, and so was ``join_as_oldest``, which the table lacked before.
``failed_fill_takes_mshr`` was added with ``fair.fill``, and the four bugs of the ``fair`` proofs were run with ``plant.py --only``, two at a time, after the bound of ``fair.alloc`` was lowered to 5. Each was caught in the step that the table gives. The table gave steps 6 and 8 for ``join_as_oldest`` and ``zero_weight_counts_twice`` before. They were now caught in steps 8 and 9, and the harness before the change (commit acf5f97) caught them in steps 7 and 9 on the same sources.
A step is a clock cycle of the proof, and step 0 is the reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Bug
     - Proof
     - Change
     - Counterexample
   * - ``locked_victim``
     - ``repl.ways4``
     - ``sbk_repl`` takes locked ways as candidates
     - step 0 (the unit has no state)
   * - ``mask_change_ignored``
     - ``pipe.ci``
     - no request at D is re-chosen when its partition's mask changes
     - step 4
   * - ``stale_row_at_d``
     - ``pipe.ci``
     - the row entering D misses the tag write decided at D in the same cycle
     - step 5
   * - ``b_order_ignored``
     - ``port.ci``
     - a B response no longer waits for the older burst of its ID
     - step 5
   * - ``relocation_mask_change_ignored``
     - ``pipe.relocation``
     - a preload is not re-chosen when its partition's mask changes (the fault found above)
     - step 5
   * - ``merge_drops_old_bytes``
     - ``data.word0``
     - a partial write stores its own bytes in place of the old bytes that its strobes leave out
     - step 8
   * - ``poison_seen_as_single``
     - ``data.codec``
     - the decoder ignores check bit 0, so the poison pattern decodes as a correctable error
     - step 0 (the unit has no state)
   * - ``b_completion_dropped``
     - ``port.progress``
     - the B tracker drops every line completion of write tag 0, so the burst holding that tag is never answered
     - step 11
   * - ``fill_skips_word_5``
     - ``data.short5``
     - an install leaves word 5 of the row unwritten
     - step 5
   * - ``move_clears_poison``
     - ``data.word0``
     - a relocation writes uncorrectable words as good ones
     - step 8
   * - ``reject_spares_request_at_t``
     - ``order.ci``
     - a reject no longer kills the younger request of its source in stage T
     - step 6
   * - ``join_as_oldest``
     - ``fair.alloc``
     - a source that starts to wait joins the wait order as its oldest record instead of its youngest
     - step 8
   * - ``zero_weight_counts_twice``
     - ``fair.arb``
     - the arbiter counts a weight of zero as two grants instead of one
     - step 9
   * - ``order_past_turn``
     - ``fair.arb_order``
     - the search order stays at the source holding the turn for one grant more than its weight (``fair.arb`` alone passes with it, see `Assumptions`_)
     - step 2
   * - ``failed_fill_takes_mshr``
     - ``fair.fill``
     - a fill pass whose downstream read failed allocates a new MSHR at D instead of completing the pass of the MSHR that it holds
     - step 4
   * - ``reject_spares_request_at_a``
     - ``top_dr4_target_overflow``
     - a reject no longer kills the request of its source entering stage A
     - ``answer_after_issue`` in cycle 689, together with the port queue checker's ``result_needs_flight``
   * - ``read_sent_to_next_bank``
     - ``top_random``
     - a port sends each read line to the bank of the next line
     - ``line_in_bank`` in cycle 547
   * - ``scrub_walks_every_way_field``
     - ``top_scrub_traffic_min``
     - the scrubber walks all 16 values of the way field at a build of 8 ways
     - ``way_in_build`` in cycle 1763
   * - ``answer_next_tag``
     - ``top_random``
     - a response of the data stages, for a read or a write, carries the next tag
     - ``write_response_owed`` in cycle 787

Progress bound at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sbk_progress_sva``, which ``sbk_invariant_bind`` binds into the top level in every simulation, asserts that every burst accepted at a slave port is answered within a bound.
A read burst is answered when its last R beat is taken, and a write burst when its B is taken.
The bound is counted in cycles of the burst's own port in which its master does not hold it up, so a cycle with RVALID or BVALID held against a low ready, or with W beats owed to an accepted AW and WVALID low, is not counted.
The response router takes every response without backpressure, so a master that stalls its port delays no other port.
Only the oldest open burst of each ID is compared, since a later burst of that ID cannot be answered first, and every burst is the oldest of its ID at least in the cycle of its response.
A later burst of another ID can be answered first, and the bound does not count it, because a bound that grew with every later burst would never catch a burst starved by later traffic.

A burst is given LINE + L x UNIT cycles, where L counts the line requests of the burst and of every read and write burst of its port that is still open when it is accepted.
A burst makes one line request per line for INCR, one per beat for FIXED, and at most one more than its lines for WRAP.
The terms are those of the specification (section Fairness and progress), computed in the checker from the build parameters, the largest sum of the six round-robin weights since reset (6 after reset) and M, the longest downstream answer so far, open transactions included.
They rest on the banks' wait orders and the buffer's ownership, not on who wins the arbitration.
At the default build with weights of 1 and M = 60 cycles a burst of one line alone at its port is given 2,161,484 cycles, and 197,964 at the proof build.
Every top-level test prints, for each port that accepted a burst, the oldest burst age of the run, the least margin to its bound, M and the bound of one line alone (``progress:`` lines in the test log).

The change of ``b_completion_dropped`` (see `Deliberate test bugs`_), applied to a copy of ``rtl/`` and never to the design, was run with ``make test-top_smoke_b2s4 RTL=<copy> BUILD=<folder>``.
``write_within_bound`` failed in cycle 1593 on a write burst of port 0, which had waited 1285 counted cycles against a bound of 1284 (L = 1, M = 24), and the run stopped there.
Without the checker the harness watchdog would have ended the run only after 20,000 cycles without a response.

The checker was run at commit 2487c70 in 47 top-level tests with ``python3 dv/run_tests.py`` and the test names, which runs each test as ``make test-NAME`` does, at two jobs.
These were the 10 tests of the b2s4 build and 37 of the default build: ``top_bursts``, ``top_dr11_random_initial_state``, ``top_perf_realloc_stall``, ``top_lock_relocate``, ``top_engine_random``, ``top_perf_hit_latency``, ``top_alloc_commit_fill``, ``top_perf_hit_bw``, ``top_dr9_miss_bandwidth``, ``top_smoke``, ``top_isolation``, ``top_directed``, ``top_errors``, ``top_exclusive``, ``top_random``, ``top_mask_commit``, ``top_dr1_two_reads_same_line``, ``top_dr2_read_behind_eviction``, ``top_dr3_store_then_fill_one_way``, ``top_dr4_target_overflow``, ``top_dr12_bypass_write_after_victim``, ``top_reset_traffic``, ``top_reset_access``, ``top_regs``, ``top_dr10_all_banks_evict``, ``top_lock_all_ways``, ``top_lock_release_race``, ``top_maint_traffic``, ``top_banks_random``, ``top_ecc_traffic``, ``top_poison_merge``, ``top_lock_suspend_walk``, ``top_maint_set_way_traffic``, ``top_line_atomic``, ``top_scrub_traffic``, ``top_cover_weights`` and ``top_banks_interleave``.
Every test passed and the bound never fired.
After main was merged at commit a1a11e6 (changes to the downstream master and the eviction buffer), the default build was run again with ``top_perf_hit_latency``, ``top_perf_hit_bw``, ``top_dr9_miss_bandwidth``, ``top_isolation``, ``top_perf_realloc_stall``, ``top_smoke``, ``top_random``, ``top_dr10_all_banks_evict``, ``top_poison_direct_bypass``, ``top_mask_storm`` and ``top_mask_storm_2``.
All 11 passed and the bound never fired, with the oldest burst at 13906 counted cycles, a least margin of 1362 cycles and M at most 320 cycles.
The other top-level tests, and the ``m4``, ``p8``, ``min`` and ``max`` builds, have not been run with the checker.

.. list-table::
   :header-rows: 1
   :widths: 16 12 28 22 22

   * - Build
     - Tests
     - Oldest burst (counted cycles)
     - Least margin to the bound (cycles)
     - Largest M (cycles)
   * - b2s4
     - 10
     - 3504 (``top_engine_random_b2s4``)
     - 926
     - 162
   * - default
     - 37
     - 13906 (``top_dr10_all_banks_evict``)
     - 1354
     - 2004

Not proved
~~~~~~~~~~

* Invariant 4 (data read equals the last data written) is proved for every word of a row at the data unit of one bank, to depth 9 by ``make formal-full`` and, for words 1 to 7, only to depth 7 by ``make formal``, so in CI a merge or a relocation ahead of a read is covered for word 0 alone. The bank control's part (which row an operation reads and writes, and the set holds) rests on the assertions listed for ``data``, and the end to end check is the scoreboard against the reference model in every top-level test.
* The data array starts from any contents in the ``data`` tasks, but no error is injected into the tracked word after its first write, so single-bit errors and their corrections are not covered there.
* The progress bound is proved only in parts: for one port with a bank model that takes every request at once (``port.progress``), and for a bank's wait order and arbiter with abstract frees (``fair.alloc``, ``fair.eb``, ``fair.arb``). The buffer's ownership across banks, the downstream master and the composition of the parts into the cycle bound are checked only in simulation by ``sbk_progress_sva`` and the eviction buffer checker.
* The step of invariants 1 to 3 at stage D (``pipe``) and the order of a port's responses (``port``) are bounded proofs, to depths 7 and 8 in ``make formal`` and to depths 8 and 9 in ``make formal-full``, where ``pipe`` also assumes that a fill pass leaving D never hits its line. No unbounded proof of either has finished (see Harnesses).
* The bank's answers to a port in issue order are proved only to depth 8 (``order.ci``), on the pipeline harness and under its assumptions. The responses owed to a port, and the bank field and way field of a request, which ``port`` and ``pipe`` assume, are checked by ``sbk_port_rsp_sva``, ``sbk_bank_req_sva`` and ``sbk_bank_way_sva`` in simulation only. That every accepted request is answered at least once is not asserted.
* The ``pipe`` proof covers the step of invariants 1 and 2 at stage D. The base (the reset sweep clears every set) and the link between the miss entries and the array (a fill's line is never already in the array) rest on simulation: ``sbk_tag_array_sva`` checks every row as it is written, and the bank checker checks the fill pass.


Measurements
------------

Each target is measured by a top-level test at the default build.
The figures below were taken from runs of ``make test-NAME``, which runs the test in the simulator with the seed and build of its row in the test tables. ``top_isolation_umon`` and ``top_perf_realloc_stall`` are long forms (see `Long forms`_), which CI runs in the coverage run.

.. list-table::
   :header-rows: 1
   :widths: 16 24 38 11 11

   * - Target
     - Test
     - Condition
     - Result
     - Required
   * - hit latency
     - ``top_perf_hit_latency``
     - 16 resident lines over four banks read from each of the five ports, the block idle before each read, R ready, first R beat counted from the AR handshake
     - 8 cycles, best and worst of 80 hits
     - at most 8
   * - hit bandwidth
     - ``top_perf_hit_bw``
     - 1,024 resident lines, five ports with at least two 64-byte reads queued and up to 32 outstanding each, every R ready, 20,000 cycles after 1,000 of warm-up
     - 5.000 beats per cycle, no downstream read
     - at least 3.2
   * - miss bandwidth
     - ``top_dr9_miss_bandwidth``
     - port 0 streams 64-byte reads of new lines with up to 64 outstanding, memory latency 60 cycles, each line's four beats back to back, downstream always ready, 20,000 cycles after 2,000 of warm-up
     - R busy in 100.0% of cycles, at most 24 fills outstanding
     - at least 90%
   * - miss bandwidth at 4 MSHRs per bank
     - ``top_dr9_miss_bandwidth_m4``
     - as above at the ``m4`` build
     - 87.7%, reported
     - none (the target is the default build's)
   * - isolation
     - ``top_isolation``
     - Partition 0 owns 4 ways and partitions 1 to 4 own 3 each. Partition 0 reads its 512 lines (4 per set in 32 sets of each bank) twice, then reads and writes them while the others stream 40 lines per set, half of them writes. Downstream reads of partition 0's lines are counted after the warm-up.
     - 0 extra misses, 7,521 fills for the other partitions
     - 0
   * - isolation with the monitors running
     - ``top_isolation_umon``
     - As ``top_isolation``, with the utility monitors bound to partitions 0 to 4, epochs of 65,536 cycles and automatic allocation off. The traffic runs until two epoch ends have passed.
     - 0 extra misses in 145,885 cycles over 2 epoch ends, 36,387 fills for the other partitions
     - 0
   * - reallocation stall
     - ``top_perf_realloc_stall``
     - Two runs from reset with the same seeded 64-byte hit reads on all five ports, one with automatic allocation and one without. An 8,000-cycle window around the first epoch end is recorded, and the AR, R, RLAST and RID handshakes of every port are compared cycle by cycle between the runs.
     - 0 stall cycles, with the masks of partitions 1 to 4 moved from 0xFFFF to 0x000F, 0x00F0, 0x0F00 and 0xF000 in the run with the engine
     - 0 stall cycles

Coverage
--------

``make coverage`` builds the harness with Verilator line, branch and user coverage (``TB_VERILATE=verilator TB_COVERAGE=1``) for every build in ``COV_BUILDS``, runs the harness tests of those builds with their own seeds, and merges the coverage files with ``verilator_coverage``.
``make coverage`` is ``make coverage-build``, which copies the sources and makes the builds side by side, followed by ``make coverage-run``, which runs the tests and writes the summary.
CI makes the builds while ``make test`` runs, since they share nothing.
Its runs of the default and min builds are also the only CI runs of the top-level tests of those builds that ``make test`` leaves out in CI (see `Simulators`_), and of ``top_umon_counters``, ``top_umon_counters_min``, ``top_alloc_epochs``, ``top_alloc_epochs_min``, ``top_isolation_umon``, ``top_perf_realloc_stall``, ``top_release_mix_long`` and ``top_release_mix_kept_long``, which ``make test`` leaves to ``make test-long`` (see `Long forms`_), so a failed run fails the coverage step.
The closing line of ``.ci/run`` adds the passed and failed runs of the coverage run to those of ``make test``.
``COV_BUILD_JOBS`` (2 unless set) sets the compile jobs of each build and ``COV_JOBS`` (3 unless set) the tests run at once.
``COV_BUILDS`` holds every harness build (default, m4, p8, min, max, b2s4, umon_b1 and umon_s16) unless set.
The runs read a copy of the sources taken at the start, so a commit during the run cannot change the design under measurement.
``dv/coverage_summary.py`` sums the counts per design folder and writes the figures, the least covered files, every missed point, every cover property and bin, and the tests that reached each cover point below ``build/coverage``.
The target fails when a run fails, when a passing run writes no coverage file, when a waiver is stale or its point was reached, when the overall line or branch figure is below 90%, and when the cover points break a rule of `Cover points`_.
A point listed as not reached that a run reaches is reported, so that the list can be corrected.

A branch is one arm of an ``if``, ``else`` or ``?:``, and a line is a source line of a statement block, counted as reached when every block that spans it was reached.
Instances of one module are merged, so a point counts as reached when any instance reached it.
Continuous assignments and declarations carry no line points (their ``?:`` arms are counted as branches), and functions declared in packages are not counted, because no point of a package reaches the coverage file.
The checker modules and the macro models are not design RTL and are left out.
The unit testbenches are not counted, because the simulator that runs them does not record line or branch coverage.

Exclusions are listed in ``dv/coverage_waivers.txt``, each with its reason.
Twelve points are excluded: the default arms of the state cases of the allocation engine and of the eviction buffer entries, whose state registers are only ever assigned listed states, the saturation arm of the register block's error count addition, which needs 2\ :sup:`32` - 1 events of one count, and the body of the register block's constant function for the monitor counter words, which runs only at elaboration.

The figures below come from the coverage step of the last complete ``.ci/run`` on a clean clone of sources 138d1c4, at eight jobs on the 8-core machine with no other work on it (``make coverage-build`` and ``make coverage-run`` with ``COV_BUILDS="default min"``).
All 116 harness tests of the two builds passed, and the summary passed.
Both figures are above the 90% target, and 183 of the 194 cover points were reached.
The other 11 are listed under `Cover points not reached`_, from which two points that this run reached (``cp_wrr_weights``, ``cp_eb_newest_claimed``) were then taken off.
Every bin of the maintenance cross ``operation_scope_line`` (36 of 36) was reached.
The coverage builds took 1,796 s of wall clock in that run at a lowered priority beside the tests, and the runs and the summary 355 s.
The m4, p8, max, b2s4, umon_b1 and umon_s16 builds are left out of CI for their compile time and were not run with coverage.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Folder
     - Lines
     - Branches
   * - ``rtl/port``
     - 405 of 405 (100%)
     - 253 of 256 (98.8%)
   * - ``rtl/bank``
     - 740 of 749 (98.8%)
     - 336 of 336 (100%)
   * - ``rtl/evict``
     - 253 of 253 (100%)
     - 153 of 156 (98.1%)
   * - ``rtl/regs``
     - 121 of 121 (100%)
     - 150 of 150 (100%)
   * - ``rtl/umon``
     - 138 of 140 (98.6%)
     - 46 of 48 (95.8%)
   * - ``rtl/alloc``
     - 114 of 114 (100%)
     - 65 of 66 (98.5%)
   * - ``rtl/engine``
     - 204 of 208 (98.1%)
     - 85 of 88 (96.6%)
   * - ``rtl/common``
     - 27 of 27 (100%)
     - 18 of 18 (100%)
   * - ``rtl/top``
     - no points
     - no points
   * - all
     - 2,002 of 2,017 (99.3%)
     - 1,106 of 1,118 (98.9%)

The points missed in that run are listed in ``build/coverage/misses.txt``.
The ones in the allocation engine and the ports are mostly saturating counters and settings at their limits, as in earlier runs.
The weight of 0 in ``sbk_bank_arb.sv`` cannot be reached at the top level, because the register block turns a field of 0 into 1 before the arbiter.

The checkers hold 25 cover properties besides the cover points of the test plan, and 23 of them were reached (not ``c_every_bank_removes`` and ``c_pin_removed``).

Planted faults
--------------

The planted faults are deliberate test bugs, each applied to a copy of ``rtl/`` and never to the design, and are drawn, run and counted as the document Planted faults describes.
``.ci/run`` runs the rows of the units in its ``MUTANT_UNITS`` list, and a unit joins that list once its own tests pass.

The prefetcher joined the list with rows 54 to 61, drawn over ``rtl/pf``.
``make mutants UNIT=pf MUTANT_JOBS=2`` at commit ca61d13, with every row on ``pf_random``, killed six rows and left rows 57 and 60.
Row 60 was then given ``pf_limit``, and the same command at commit 62ab3da killed seven rows and left row 57.
Each kill is a failed check of the bench or of a bound checker, and no row was a build error or a time-out.

.. list-table::
   :header-rows: 1
   :widths: 6 22 14 34 12 12

   * - Row
     - Line
     - Operator
     - Change
     - Test
     - Result
   * - 54
     - ``sbk_pf_throttle.sv`` 190
     - ``invert_condition``
     - the step from level 0 taken below 16 triggers instead of at 16 or more
     - ``pf_random``
     - killed
   * - 55
     - ``sbk_pf_stream.sv`` 51
     - ``invert_condition``
     - the limit of an ascending stride compared as that of a descending one, and the reverse
     - ``pf_random``
     - killed
   * - 56
     - ``sbk_pf_stream.sv`` 336
     - ``and_to_or``
     - a new line or the same stride is enough where both are needed
     - ``pf_random``
     - killed
   * - 57
     - ``sbk_pf_stream.sv`` 58
     - ``lt_to_le``
     - a limit of 0 clipped to the page by the first branch instead of the last
     - ``pf_random``
     - survived, equivalent
   * - 58
     - ``sbk_pf_stream.sv`` 50
     - ``eq_to_ne``
     - a line inside the page taken as outside it, and the reverse
     - ``pf_random``
     - killed
   * - 59
     - ``sbk_pf_stream.sv`` 311
     - ``minus_one_to_zero``
     - the lines left of an owed list not counted down
     - ``pf_random``
     - killed
   * - 60
     - ``sbk_pf_stream.sv`` 52
     - ``drop_term``
     - no limit for a descending stride, only the page
     - ``pf_limit``
     - killed
   * - 61
     - ``sbk_pf_stream.sv`` 193
     - ``bitand_to_bitor``
     - the lowest of the entries that may be taken over no longer picked alone
     - ``pf_random``
     - killed

Row 60 passed ``pf_random``. Of the tests then run by hand on a copy with the fault (``pf_random_p8_s4``, ``pf_random_b1_s4``, ``pf_random_b1_p8``, ``pf_random_b2``, ``pf_random_start``, ``pf_repeat``, ``pf_streams`` and ``pf_stride``), only ``pf_stride`` failed.
In the random tests a stream seldom keeps its owed list for as many triggers as it needs to reach its limit, so a descending stream cut by its limit is not reached there (see `Known weaknesses`_).
``pf_limit`` drives streams into their limit inside the page at levels 3 and 4, and fails on row 60 in its first descending case.

Row 57 cannot change a result.
Its line clips a negative limit to 0, and with the fault a limit of 0 takes that branch as well, where it returned its own value of 0 before, so the clipped limit is the same for every input.
``python3 dv/mutants/prove.py 57 --top sbk_pf_stream --sources common/sbk_pkg.sv pf/sbk_pf_pkg.sv`` at commit ca61d13 proved it equivalent with eqy, all 76 partitions of ``sbk_pf_stream`` with only ports and registers matched.
That run was stopped after 54 partitions and finished in the same work folder by eqy's option to continue, three partitions at a time, and eqy exited 0.
It is not waived yet. ``waivers.txt`` may hold one more row, and until row 57 is listed there the planted-fault step of ``.ci/run`` reports it as survived and fails.

Rows 62 to 65 were drawn over ``sbk_mshr_entry.sv``, ``sbk_mshr.sv`` and ``sbk_bank_ctl.sv``, the files of the miss entry's write flag and of the D stage that reads it at the fill pass.
The draw cannot be narrowed to lines, and all four rows fell on other lines of ``sbk_bank_ctl.sv``, so no row of the table changes the write flag, its path out of the miss unit or its use at D.
Each row was given the test that issues the request its line decides, in the table before the run.
``python3 dv/mutants/run.py --ids 62 63 64 65 --jobs 2`` at commit a43a4f3 killed all four, each through a failed check of the bench or of ``sbk_bank_sva``, with no build error or time-out.
The table now holds 61 rows (25 of the bank), and rows 8, 10, 17 and 19 were removed earlier as the document Planted faults describes.

.. list-table::
   :header-rows: 1
   :widths: 6 22 14 34 12 12

   * - Row
     - Line
     - Operator
     - Change
     - Test
     - Result
   * - 62
     - ``sbk_bank_ctl.sv`` 654
     - ``drop_term``
     - an exclusive write that fails its monitor still touches a hit line and writes it dirty
     - ``bank_rand_masks``
     - killed
   * - 63
     - ``sbk_bank_ctl.sv`` 660
     - ``drop_term``
     - a prefetch allocates a miss entry while its line waits in the eviction buffer
     - ``bank_pf_rand``
     - killed
   * - 64
     - ``sbk_bank_ctl.sv`` 542
     - ``swap_zero_one``
     - a port miss allocates a miss entry and is rejected as well, with no reason
     - ``bank_rand_mix``
     - killed
   * - 65
     - ``sbk_bank_ctl.sv`` 525
     - ``swap_zero_one``
     - a write under an empty mask is rejected with no reason while its bypass entry is reserved
     - ``bank_bypass``
     - killed

The lines of the write flag were then tried by hand, outside the table, in ``bank_zero_strobe``.
The flag inverted (``writes_q == '0`` in ``sbk_mshr_entry.sv``), a bypassing pass with a write refused whatever the buffer's room, the buffer entry of a bypassing pass made only when the entry holds no write, and an installed line always written clean were each caught.
The first and last failed ``write_pass_installs_dirty`` and the bench's check of the missing write-back, the second the bench's check of an EB_FULL refusal, and the third ``write_pass_bypass_buffered``, ``write_target_answered_before_free`` and the bench's watchdog.
These four are no rows of the table and count toward no result of ``make mutants``.

CI time
-------

``.ci/run`` starts every check at once, with a job count equal to the machine's cores.
``make test``, the coverage runs and the planted faults share one job slot per core.
Lint and synthesis lint run beside them at the normal priority, and the proofs and the coverage builds at a lower one, because the coverage runs wait for the builds.
The steps are bound by CPU, so a machine of two cores takes about half the CPU seconds of the whole run, plus the time in which a core waits for the last step.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Figure
     - Target
     - Result
   * - CPU seconds of one ``.ci/run`` on the 8-core machine
     - at most 7,000 s
     - not met on the last run: 10,981 s (10,734 s user and 247 s system) in 1,717 s at sources 5063407, with no other work of the project on the machine. The same two top-level tests run alone took the same CPU on the release sources and on 5063407 (``top_random`` 38.1 and 38.7 s, ``top_reset_traffic`` 39.9 and 40.5 s), while in that run ``top_random`` took 79.4 s, so the rise comes from the machine under the run's own eight jobs and not from the sources. Earlier: 6,636 s at sources f5e90d8 on the idle machine, 11,491 s at b1cd6c7 at a load average of 25 to 55
   * - ``taskset -c 0,1 bash .ci/run`` (two cores)
     - passes within 75 minutes
     - passed in 4,491 s (74 minutes 51 seconds, 8,849 s of CPU) at sources bcbd9aa, met by 9 seconds, while ``make pnr`` ran pinned to the other six cores for its first 40 minutes (4,387 s at sources 7eea9f0 on the otherwise idle machine; at b1cd6c7 under load it was stopped after 77 minutes)
   * - a CI run
     - within 120 minutes
     - as the two-core run

CPU seconds
~~~~~~~~~~~

Each stage of ``.ci/run`` runs in a subshell, which reads its own children times (user and system, fields 16 and 17 of its ``/proc`` stat) when the stage's command has ended.
The kernel adds to these the CPU seconds of every process of the stage that has been waited for, which every process of the steps is.
The log gives them on the line that closes each stage (``ci: make NAME took ... s, CPU ... s user and ... s system``), and the line ``ci: CPU of the whole run`` gives the children times of ``.ci/run`` itself after its last wait, the installs included.
``dv/run_tests.py`` also gives the CPU seconds of each test and build (``os.wait4``).

The CPU seconds of the same work grow with the load of the shared machine, by up to about two times.
``top_random_b2s4`` took 47 s of CPU in the run at 1c89b52, where the load average was about 30 and came mostly from that run, and 91 s on the harness of the same sources run alone on cores 2 to 7 at a load average of about 25, while the other work on the machine was heavier.
A harness of the current sources, built and run beside it, took 95 s, so the harness change costs no run time within that spread.
A figure is therefore comparable only with one taken at a similar load, and each below is given with its load.

What was changed
~~~~~~~~~~~~~~~~

The cost was found from the CPU seconds of each stage and of each test and build in a run of ``.ci/run`` on a clean clone of sources 1c89b52, which differ from the release's test sources only by the CPU accounting.
Its 9,223 s went to ``make test`` (3,508 s, of which 2,195 s for 67 top-level tests in the simulator, 724 s for 166 unit tests, 563 s for the seven builds of the harness and 27 s for other builds), the coverage runs (3,320 s for 136 runs and two known failures), the coverage builds (1,383 s), the proofs (501 s), the planted faults (309 s), lint (196 s) and synthesis lint (3 s).
Every change below is a compile option or the reuse of an object, and none changes a test, a build, a proof or a planted fault.

Shared harness objects
   A harness build in the simulator took about 93 s of CPU, of which about 85% compiled the 28 files of the harness and model, whose cost is mostly the parsing of their headers (``harness.cpp`` 4.2 s at -O1 and 4.0 s at -O0).
   The build's parameters are now read only in ``dv/tb/build.cpp``, so every other file compiles to the same object at every build of one tool.
   A compiler cache (Debian's ``ccache``, installed by ``.ci/run``, kept in ``build/ccache``) hands those objects from the first build of ``TB_BUILDS`` to the others, which are made after it.
   A build after the first took 18 to 30 s of CPU, and the first about 150 s at the high load of that run (``make test`` log of the 8-core run at b1cd6c7, where the job that made the p8 build made the default build first).
   The cache changes no result: every file is still compiled with the build's parameters, and a file that read them would miss the cache and be compiled anew.
   The log gives the cache's hits and misses.

Function size of the coverage builds
   Verilator now cuts its functions at 2,000 statements (``--output-split-cfuncs``), because the compiler's time grows faster than a function's size.
   The model of the min coverage build compiled in 204 s of CPU instead of 257 s (``make -j1`` on one core, ``top_random`` at seed 28 ran in 14.0 s against 14.6 s, and wrote the same coverage file).
   Cuts at 1,000 and 500 statements took 205 s and 201 s.
   Eight groups of files instead of two took 255 s, and -O2 took 318 s and did not run faster.

Bank bench under Verilator
   ``bank_verilator`` builds the bank bench for three runs of well under a second, so its C++ is compiled without optimization: 108 s of CPU instead of 148 s.

Tried and left
   Lint without Verilator's gate, table and inlining passes took a quarter less CPU but gave three circular-logic warnings that the full passes do not, so lint keeps them.
   The harness at -O0 or -O2 instead of -O1 changed neither its compile time much nor the run time of ``top_random_b2s4`` (75 s, 75 s and 69 s of CPU), because the simulator's model takes the run time.
   The simulator's compile of a unit bench takes about half a second of its run, and its cache would have kept about 127 MB for each compile, so the unit tests are unchanged.
   The coverage runs spend their time in the model's sequential logic (``perf`` on ``top_random``), which no build option tried made faster.

The runs below are ``.ci/run`` on clean clones (``git clone`` of the branch, ``CI=true``, an empty ``HOME``), each after a fresh ``apt-get update``.
The run at 1c89b52 had the machine mostly to itself, at a load average of about 30 that came mostly from the run.
The 8-core runs at b1cd6c7 shared the machine with the other work of its users, at load averages of 25 to 68; the first of them was stopped in its coverage builds and a second was started on a fresh clone, which was confined to cores 2 to 7 after its 17th minute, when the two-core run started on cores 0 and 1.
The two-core run (``taskset -c 0,1 bash .ci/run``, so that ``nproc`` gives 2) had cores 0 and 1 to itself, while the other work ran on cores 2 to 7 at load averages of about 25 to 55.

.. list-table:: Wall clock and CPU seconds of each step
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Step
     - 1c89b52, 8 cores
     - b1cd6c7, 8 cores, first run (stopped)
     - b1cd6c7, 8 cores
     - b1cd6c7, two cores
   * - ``make test``
     - 599 s, 3,508 s
     - 1,424 s, 5,045 s
     - 1,364 s, 5,137 s
     - 3,166 s, 4,639 s
   * - coverage builds
     - 1,340 s, 1,383 s
     - stopped
     - 3,918 s, 1,280 s
     - 3,607 s, 1,249 s
   * - coverage runs
     - 782 s, 3,320 s
     - not run
     - 1,232 s, 3,799 s
     - under way
   * - ``make formal``
     - 700 s, 501 s
     - 1,497 s, 577 s
     - 2,025 s, 602 s
     - 3,199 s, 622 s
   * - planted faults
     - 198 s, 309 s
     - 349 s, 440 s
     - 226 s, 412 s
     - 1,358 s, 289 s
   * - ``make lint``
     - 372 s, 196 s
     - 710 s, 254 s
     - 565 s, 252 s
     - 932 s, 253 s
   * - synthesis lint
     - 20 s, 3 s
     - 21 s, 3 s
     - 29 s, 4 s
     - 22 s, 3 s
   * - whole run
     - 2,122 s, 9,223 s
     - stopped
     - 5,150 s, 11,491 s
     - not finished

Every step passed in each run that finished: 232 tests of ``make test`` at b1cd6c7 (233 at 1c89b52, with ``registers_spec``), 136 coverage runs and the two known failures, every proof, and 40 planted faults killed and 1 waived, with the closing line ``368 passed, 0 failed`` at b1cd6c7.
The harness builds of ``make test`` took 302 s of CPU at b1cd6c7 against 563 s at 1c89b52, and ``bank_verilator`` 107 s against 148 s, although the machine ran the same top-level tests 1.8 times slower.
The compiler cache gave 144 hits and 152 misses, most of the misses being the coverage builds' model files.
The rest of the rise in CPU seconds is the machine's speed: lint and the proofs, which did the same work in every run, took 1.25 to 1.3 times as much CPU at b1cd6c7.

Two cores
~~~~~~~~~

The two-core run at b1cd6c7 started at 19:40 (UTC) and had passed lint, synthesis lint, the planted faults (289 s of CPU), ``make test`` (232 passed, 0 failed, 3,166 s), the proofs and the coverage builds when its coverage runs began after 61 minutes.
Those runs took 3,799 s of CPU on 8 jobs in the 8-core run, so on two cores they take about half an hour more, and the whole run about 90 to 95 minutes on this machine at its present speed, within the CI limit of 120 minutes but not within the target of 75.
It was stopped after 77 minutes, with 35 of its 138 coverage runs passed and none failed, so its own end was not measured.

Room for the prefetcher
~~~~~~~~~~~~~~~~~~~~~~~

With both cores busy, the two-core run lasts about half its CPU seconds, so every 2 s of CPU that the prefetcher adds makes it about 1 s longer, as long as the addition does not form a chain longer than the rest of the run.
The two-core run at b1cd6c7 leaves no such room on this machine at its present speed, since it takes about 90 minutes already.
On a machine as fast as in the run at 1c89b52, where lint and the proofs took about 1.27 times less CPU, the same run would take about 72 to 75 minutes, which leaves about 2 × (5,400 − 4,500) s, or about 1,800 s of CPU, for the prefetcher before the two-core run reaches 90 minutes.
That is an estimate, not a measurement.
Within it the plan gives the prefetcher's tests 1,000 s, its build parameter 150 s (PF_STREAMS at its default in the default build and at its minimum in the min build, and no new coverage build), its proofs 400 s and its planted faults 250 s.

.. list-table:: Cost of an addition, from the runs above
   :header-rows: 1
   :widths: 30 70

   * - Addition
     - CPU seconds it adds to a CI run
   * - a test
     - its own CPU seconds, which ``dv/run_tests.py`` prints (a top-level test in the simulator took 1 to 540 s in the run at b1cd6c7, a unit test 1 to 30 s)
   * - a value of a build parameter in an existing harness build
     - none beyond the tests, so PF_STREAMS at its default belongs in the default build and at its minimum in the min build, which the coverage run already takes
   * - a new harness build in the simulator
     - about 25 s, since the compiler cache hands on every file but ``build.cpp``
   * - a new coverage build
     - about 500 s (min build) to 1,100 s (default build) of compiling, before its runs
   * - a new lint build
     - about 30 s for Verilator and 1 s for slang
   * - a proof
     - the CPU seconds of its ``sby`` run (every proof of ``make formal`` together took 602 s in the run at b1cd6c7)
   * - a planted fault
     - one build-only compile and one run of its test on the fault's copy (about 10 s for most unit tests); a unit's first fault also adds one clean run of its test

The prefetcher's additions exceed that room.
Its top-level tests took about 2,260 s of CPU in single runs at a load average of 20 to 40, ``top_pf_throttle_rise`` alone about 800 s, and its unit tests about 280 s.
A ``.ci/run`` on a clean clone at 210cfb0, with every prefetcher test in it, used 13,091 s of CPU and 2,317 s on 8 cores shared with a layout run.
Its ``make test`` passed 290 tests and failed none, its lint, synthesis lint, proofs and planted faults (55 killed, 2 waived) passed, and its coverage step failed for three reasons, each mended after it: waivers of the register block whose lines had moved, the prefetcher's folder missing from ``COV_DIRS``, and the level checks of ``sbk_pf_sva``, which compared the level with the range of the cycle before through ``$past`` and fired at the first PF_CFG write of every prefetch test under Verilator's sampling, though never in the simulator.
The checks now compare registered operands only.
After the mend the coverage summary passed on that run's merged data, and all 26 default-build prefetch tests, the long forms ``top_pf_throttle_fall`` and ``top_pf_perf_progress`` included, passed under Verilator without coverage, and ``top_pf_smoke``, ``top_pf_regs``, ``top_pf_clear_timing``, ``top_pf_stream``, ``top_pf_random`` (default and b2s4), ``top_pf_reset``, ``top_pf_collide_read``, ``top_pf_regs_b2s4`` and eight prefetcher unit tests passed in the simulator.
No whole ``.ci/run`` was made after the mend.

The closing line of ``.ci/run`` counts the runs of ``make test`` and of the coverage run together, because each gives the only CI result of some tests.
The nine tests of ``TESTS_SIMULATOR`` run in both, so they are counted twice.

Layout
------

The block is laid out unit by unit, because the whole of it is far past the size that one layout run takes in the time available.
Each unit is synthesized alone from a thin wrapper that gives it flat ports (``syn/layout``), then placed and routed by the open flow on the IHP SG13G2 kit with its SRAM macros.
The directory slice has flat ports of its own and needs no wrapper.
Every unit uses one configuration (``syn/layout/config.mk``) and the block's own constraints (``syn/sbk_llc.sdc``).
Every module of the RTL lies in one unit, and ``sbk_llc`` and ``sbk_frontend`` hold only the wiring between the units (microarchitecture manual, section Units).
The routed netlist of each unit is then checked against the unit's RTL by the equivalence checker, with the macros compared at their pins.

The constraints give a port between two units half of the cycle on each side, and another split where a path is known to need one, so that units laid out apart still meet together.
The microarchitecture manual (section Same-cycle crossings) gives the split of each crossing and its reason.
For hold, every unit input is credited a minimum delay of 0.2 ns after the edge and every unit output is held to that same 0.2 ns, so the two ends of a boundary check the same figure.
Four crossings pass through a third unit in the same cycle, and their cycle is split in three. The counter read is listed under Floorplans and budgets, and the other three are these:

* The write buffer read. The bank's C register drives the port and slot (``wbuf_rd_port``, ``wbuf_rd_slot``) and the ports' slot registers drive their lines (``wbuf_data``, ``wbuf_strb``) by 0.2 of the cycle. The multiplexer and its wires take the next 0.6, and the bank's D registers capture the line (``wbuf_rd_data``, ``wbuf_rd_strb``) in the last 0.2.
* The sweep flags. Each bank and directory slice drives its flag (``init_flag_bank``, ``init_flag_directory`` at the front end) by 0.15 of the cycle, the AND of the eight flags in the front end's shared logic leaves it (``init_all``) by 0.25, and the receiving units take it as ``init_done`` in the last 0.75.
* The partition error. A port drives its request (``err_valid``, ``err_line``) from registers through an OR and a 2:1 select by 0.2 of the cycle. The front end picks one port and sends its event toward the register block (``evt_part_err``) by 0.45, and the register block has the last 0.55 for the log and the event counts.

The budgets are applied to the ports of each unit by name, from an array of the unit's input and output ports, because searching the port lists for every pattern ran out of the steps that synthesis allows a constraint file on the 23,040 slot inputs of the write buffer multiplexer.

``make pnr`` runs every unit, then synthesizes the top level at its smallest build for the netlist test and runs that test, and ``make pnr UNIT=name`` runs one unit.
Every unit is run even when one fails, and ``syn/layout/summary.py`` prints one line per unit and corner from the reports.
The summary fails when a report, a figure or a line of it is missing or cannot be read.
A unit passes when every net is routed, the router reports no DRC violation, the worst setup and hold slacks are not negative at the slow (1.08 V, 125 C) and the fast (1.32 V, -40 C) corner at 96 MHz, and the equivalence checker exits 0.
``make pnr`` fails when a unit fails, when the summary fails, or when the synthesis of the top level misses the clock in its timing report.

Synthesis of a unit uses the layout estimate of the unit's own small die, and its timing report before repair, with wires estimated by fan-out, is printed and not counted, because layout repairs with real wires.
Synthesis of the whole block, in ``make synth`` and for the netlist test, uses the estimate of the whole block's die instead (``SYNTH_SCOPE``, in the Tools document, section Make variables).
That estimate counts 6 fF of wire for each reader, where the timing report loads every net of the block with about 5.1 fF, sizes every buffer tree for the netlist instead of leaving the trees to placement, and aims at 0.8 of the period.

Synthesis writes the fate of every register bit of the RTL beside the netlist (``registers.txt``), and its summary counts the bits that it removed, as constant or unread, and those that it merged into an equal register.
The units whose synthesis removes and merges no register bit (regs, umon_atd, umon_ctr, evict, pf, and wbuf, which holds no register) are checked in the strict mode of the checker, which pairs every register of the netlist with one of the RTL from the first cycle on.
The other units (alloc, engines, frontend, port and bank) are checked in its replace mode, in which every power-up of the netlist must act as one of the RTL, because the bits that synthesis removed or merged have no partner to pair with.

Register bits that synthesis still removes or merges stay in the RTL for the reasons in the table, whose counts come from the synthesis of each unit in ``make pnr`` on sources f4296af and bcbd9aa (the bank at its layout build of 16 ways and 8 sets).
The register block, the counter block, the directory slice, the eviction buffer and the prefetcher have none.

.. list-table::
   :header-rows: 1
   :widths: 10 8 27 55

   * - Unit
     - Bits
     - Registers
     - Reason
   * - frontend
     - 72 merged
     - ``g_bank[*].u_arb.share``
     - Each bank's arbiter registers the weights that it is given, so the four arbiters hold equal copies and synthesis keeps one. The arbiter also reads the weights before their register, so one shared register would need a second weight port on the arbiter and in the fairness proof and the engine testbench, which instantiate it alone.
   * - port
     - 25 constant
     - ``u_rrb.desc[*].part_err``, ``u_r.context_q.part_err``
     - The partition error flag of a read record, which no read can set when every AxUSER value names a built partition, as with 16 partitions. The record type is shared by the splitter, the return buffer and the beat generator, and the flag is needed in builds with fewer partitions. The port's other partition error state is built only when AxUSER can name a partition that is not built.
   * - engines
     - 352 constant, 4 merged
     - ``g_bank[*].u_eng_queue.entry``
     - Each engine queue holds the bank's full request record, in which an engine request leaves the miss entry, ID, tag, write slot and flag fields and the top bit of the port and of the operation at 0, and whose line holds the bank's own index in its two low bits, of which synthesis removes those that are 0 and merges the two of bank 3. A record with the engine fields alone has not been written.
   * - engines
     - 584 merged
     - ``u_lock.g_bank[*].u_walk``, ``u_maint.g_bank[*].u_walk``
     - The four walkers of an engine register the same range, split into groups, in their first stages, so synthesis keeps the registers of one walker and drops 534 copies in the others. These stages have not been shared between the walkers. The other 50 bits equal another bit of the same walker, such as the low bit of a segment sum and of the sum one group on (``second_low_q[0]`` and ``first_low_q[0]``), or bits of the group registers in the padding.
   * - engines
     - 170 constant, 46 unread
     - ``u_lock.g_bank[*].u_walk``, ``u_maint.g_bank[*].u_walk``
     - The range and cursor registers are padded from the group width to whole segments, and the padding is constant or, in the cursor, not read. The line registers hold the bank's index in their low bits, two bits of the segment sums cannot be set in banks 0 and 3, and the maintenance engine ties its walkers' all-sets input to 0, so their register of it is constant.
   * - engines
     - 5 constant, 1 merged
     - ``u_lock.run_op``, ``u_maint.run_op``, ``u_maint.way_single``
     - Each engine keeps the operation code of its running command, of which some bits are the same for every operation that it issues, and the single-way flag of the maintenance engine equals a bit of its scope.
   * - alloc
     - 64 constant
     - ``g_slot[*].u_search.*_product_q``
     - A product is registered as a sum row and a carry row, and synthesis finds the top bit of both rows never set for the ranges of the sum and the extent. The carry row's low bits, which every adder row shifts out, are not registered.
   * - alloc
     - 72 constant
     - ``u_rank.g_level[*].g_node[*].u_node``
     - The same two bits of the node products, and the slot index of a node's inputs where the node's place in the tree fixes it.
   * - bank
     - 30 constant
     - ``u_pipe.write_set_q``, ``u_pipe.lru_prev_set_q``, ``u_data.m_q``, ``u_data.e_q``, ``u_corr.slot_q``
     - Bits 7 to 3 of the set registers and set fields, which are as wide as the 256 sets of the default build and are 0 only at the 8 sets of the layout build. At the default build every bit is used.
   * - bank
     - 3 merged
     - ``u_data.m_q`` (set field)
     - The data path registers the set of stage D for stage M, and the pipeline registers the same set for its RAM writes. The data path has not yet been given the pipeline's register, which needs a port between the two.
   * - bank
     - 4 merged
     - ``u_ctl.perf`` (``occ_inc_part``)
     - The partition of an occupancy increase is loaded from the request's partition, as the hit and miss partition (``req_part``) is. The copy has not been taken out.
   * - bank
     - 3 unread
     - ``u_pipe.d_req_q`` (``wslot``)
     - The stages share one request record, and the write slot is read at stage C only.
   * - bank
     - 1 unread
     - ``u_evt.lost``
     - The flag of an error event lost to a full event queue is read by the bound checker only, which asserts that it is never set.

The synthesis of the whole default build (``make synth``, sources 5063407) removes 1,551 register bits and merges 699, more than the units do, because the units' ports are tied or unread there.
Of those bits, the partition error flags in the read records of the five ports (125 bits) stay for the reason in the table.
The top bit of the tag in the eviction buffer's target records and in its write-done tag (137 bits) stays as well, and no port reads it, because a port's tags have five bits (24 read slots and 32 write tags) while the tag field of the bank's records, which the eviction buffer copies, has six.
The same bit is 0 in each bank's miss entry targets (16 entries of 8 targets), in its request registers of stages T, C and D and in its response FIFO. The tag width is a package constant (``RTAG_W``) and is not derived from the read slots and write tags, which are package constants too, so the bit is 0 in every build.
The prefetcher's bank queues keep only the line bits above the bank index, so none of their bits is constant.

Reset paths are left untimed in synthesis and in layout until the resizer has buffered the reset net, and they are timed from clock tree synthesis on.
The layout's constraint files from that stage on hold no exception for ``rst_n``.

The table gives the figures of one run of ``make pnr`` with its default settings on a clean clone at sources bcbd9aa, which passed as a whole: every unit met every criterion, every line of ``syn/layout/summary.py`` ended in pass, and the top level's synthesis and netlist test passed.
On sources 88e23c1, where one package function holds a level in its PF_CFG range for both the throttle and PF_LEVEL, the prefetcher and the register block were laid out again (``make pnr UNIT="pf regs"``) with the same figure in every column, and the other nine units, whose RTL it does not change, were not.
An earlier run on sources f4296af, whose unit sources have the same digest, gave the same figure in every column and failed as a whole only on the top level's synthesis, which then used the block's estimate of 5 fF per reader with trees left to placement.
Slacks are the worst of the finished layout, in ns, setup and hold at each corner. Hold repair aims at 0.2 ns above zero, and routing takes some of that margin back.
Cells count every instance but fill cells, and the area is theirs, macros included.

.. list-table::
   :header-rows: 1
   :widths: 10 9 9 8 8 8 8 8 5 7 11

   * - Unit
     - Build
     - Cells
     - Area (mm2)
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
     - DRC
     - Unrouted
     - Equivalence
   * - regs
     - default
     - 37,110
     - 0.506
     - 0.020
     - 0.387
     - 0.675
     - 0.181
     - 0
     - 0
     - proved, strict (exit 0)
   * - alloc
     - default
     - 88,034
     - 1.118
     - 1.070
     - 0.463
     - 1.789
     - 0.180
     - 0
     - 0
     - proved (exit 0)
   * - umon_ctr
     - default
     - 52,159
     - 0.651
     - 0.121
     - 0.394
     - 1.567
     - 0.180
     - 0
     - 0
     - proved, strict (exit 0)
   * - engines
     - default
     - 21,221
     - 0.322
     - 0.044
     - 0.357
     - 1.356
     - 0.182
     - 0
     - 0
     - proved (exit 0)
   * - umon_atd
     - default
     - 9,461
     - 0.742
     - 0.165
     - 0.198
     - 0.804
     - 0.118
     - 0
     - 0
     - proved, strict (exit 0)
   * - frontend
     - default
     - 54,201
     - 0.538
     - 0.129
     - 0.310
     - 0.508
     - 0.103
     - 0
     - 0
     - proved (exit 0)
   * - port
     - default
     - 80,681
     - 2.011
     - 0.085
     - 0.417
     - 1.086
     - 0.153
     - 0
     - 0
     - proved (exit 0)
   * - wbuf
     - default
     - 124,047
     - 1.214
     - 0.920
     - 0.550
     - 3.876
     - 0.199
     - 0
     - 0
     - proved, strict (exit 0)
   * - evict
     - default
     - 82,800
     - 2.005
     - 0.271
     - 0.531
     - 1.169
     - 0.129
     - 0
     - 0
     - proved, strict (exit 0)
   * - bank
     - 16 ways, 8 sets
     - 244,407
     - 4.646
     - 0.058
     - 0.219
     - 0.457
     - 0.111
     - 0
     - 0
     - proved (exit 0)
   * - pf
     - default
     - 96,033
     - 1.172
     - 0.344
     - 0.384
     - 1.600
     - 0.183
     - 0
     - 0
     - proved, strict (exit 0)

The units hold these modules:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Modules
   * - regs
     - ``sbk_regs`` with ``sbk_perf`` and ``sbk_regs_pf``, and the mask table ``sbk_mask``
   * - alloc
     - ``sbk_alloc``
   * - umon_ctr
     - ``sbk_umon_ctr``
   * - umon_atd
     - ``sbk_umon_atd`` of bank 0, with its eleven 64x32 two-port macros
   * - engines
     - ``sbk_lock``, ``sbk_maint``, ``sbk_scrub`` and the four ``sbk_eng_queue``
   * - frontend
     - ``sbk_frontend_shared``: the four ``sbk_bank_arb``, ``sbk_rsp_router``, ``sbk_xmon``, the round-robin pick of the ports' partition errors and the AND of the banks' and directory slices' sweep flags
   * - port
     - ``sbk_port`` of port 0, with its 16 macros
   * - wbuf
     - ``sbk_wbuf_mux`` at four banks
   * - evict
     - ``sbk_evict`` and ``sbk_dnm``, with their 19 macros
   * - bank
     - ``sbk_bank`` of bank 0 at 16 ways, 8 sets, 16 miss entries and 16 partitions, with 9 data macros (256x64) and 11 tag macros (64x64)
   * - pf
     - ``sbk_pf`` with its five stream tables and candidate buffers, four bank queues and the throttle

No part of the block lies outside these units.
The five ports, the four banks and the four directory slices are each laid out once.
The bank is laid out with the default 16 ways, 16 miss entries and 16 partitions, and with 8 sets.
Eight is the fewest sets for which the tag array (8 rows of 688 bits, 5,504 bits) is past the RAM wrappers' flop limit of 4,096 bits and maps to SRAM macros, as the data array (128 rows of 576 bits) does, so that the layout holds the macros and their timing.
At 4 sets the tag array would have 2,816 bits and be built from flops.
The default bank of 256 sets was not tried.

Every unit read the copy of the sources that ``make pnr`` took when the unit started, and ``sources.txt`` of each unit's build folder gives bcbd9aa and digest 3d94d7026b63 of the listed files.
Each unit's wrapper is linted before its synthesis (``make pnr-lint-UNIT``, part of ``make pnr``), which refuses an input without a driver, because synthesis takes such an input as a constant and removes the logic behind it.
``make lint-layout`` lints every wrapper, and ``make elab`` runs it.
The bank's wrapper carries the prefetch limits (``cfg_pf_reserve``, ``cfg_pf_mshr_max``) as ports for this reason.

Hold repair also pads unit outputs whose paths are short, and on several outputs those cells take setup margin.
The register block's worst setup path at the slow corner, +0.020 ns, runs from ``paddr`` to ``umon_read_slot``, and 0.55 ns of it are three cells that hold repair inserted.
The engines' worst path, +0.044 ns, runs from the scrub enable (``ctl_scrub_enable``) through the scrub engine and its queue, which shows a request in the cycle it is pushed, to ``engine_q_req``, and 0.78 ns of it are two cells inserted by hold repair.
The bank's worst path, +0.058 ns, runs from the eviction buffer's grant (``eb_grant_ready``) to ``stat_wake``, and the port's, +0.085 ns, from ``wake`` to ``queue_valid``.
The front end's worst setup path (+0.129 ns) runs from an engine queue's valid through the arbiter to ``bank_req_req``, and its worst hold path (+0.103 ns at the fast corner) is the AND of the sweep flags, from ``init_flag_bank`` to ``init_all``.
The prefetcher's worst setup path (+0.344 ns) is the counter read from ``pfctl_read_index`` to ``pfctl_read_data``.
The write buffer multiplexer's worst path (+0.920 ns) runs from a bank's port select (``wbuf_rd_port``) to ``wbuf_rd_strb``.
In the port and the bank the write buffer read's outputs meet by +0.283 ns (``wbuf_data``, ``wbuf_strb``) and +0.295 ns (``wbuf_rd_port``, ``wbuf_rd_slot``), and each of those paths is a register, an output buffer and cells that hold repair inserted for the output's 0.2 ns hold.

The following are not checked by this layout:

* The port is laid out at 16 partitions, where every AxUSER value names a built partition and no partition error can arise. Its ``err_valid`` and ``err_line`` are then constants, its crossing report gives them as unconstrained, and its side of the 0.2 share is not checked. By reasoning that path is an OR of two registers and a 2:1 select.
* At the same 16 partitions the front end's round-robin start register of the partition error pick (``err_start``) is not built, so the front end's layout times the pick with a start of 0.
* The write buffer multiplexer's die (11.6 mm2) is set by its pins and holds 1.21 mm2 of cells, so its wires say little about the multiplexer's wires in the block.
* The block's own ports (AXI, APB, interrupts) carry no reference pin in a unit's run and count from the clock port, while unit ports count from the clock pin of one of the unit's registers. A path from a block port to a unit port, such as the register block's worst path from ``paddr`` to ``umon_read_slot``, therefore also has the unit's own clock tree delay (0.67 ns there), which differs from that of the block's tree.
* No layout of the whole block was run.

On sources bcbd9aa ``make pnr`` ran the units one at a time (``PNR_JOBS`` 1) with 3 cores each (``PNR_CORES`` 3), pinned to six of the eight cores beside a CI run on the other two, and took 39 min 31 s of wall clock and 74 min 9 s of user CPU.
The run on f4296af took 47 min 43 s beside ``make synth`` for its first 11 minutes, of which the eleven units took 44 min 42 s.
The times below are wall clock, taken from the f4296af run's files in each unit's build folder: synthesis from the run time in its summary, layout from the end of synthesis to the end of the flow's log, the proof from its job file to its result, and the whole unit from its copy of the sources to the proof's result.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis (s)
     - Layout (s)
     - Equivalence proof (s)
     - Whole unit (s)
   * - regs
     - 6
     - 81
     - 23
     - 111
   * - alloc
     - 11
     - 146
     - 30
     - 187
   * - umon_ctr
     - 10
     - 131
     - 8
     - 150
   * - engines
     - 4
     - 78
     - 5
     - 89
   * - umon_atd
     - 1
     - 91
     - 1
     - 94
   * - frontend
     - 14
     - 186
     - 22
     - 222
   * - port
     - 18
     - 232
     - 24
     - 275
   * - wbuf
     - 12
     - 332
     - 21
     - 367
   * - evict
     - 11
     - 242
     - 10
     - 265
   * - bank
     - 44
     - 507
     - 123
     - 674
   * - pf
     - 23
     - 166
     - 36
     - 226

The macros' clock pins need no buffering, so the clock tree of a unit with macros is balanced to their internal clock delay, and its registers receive the clock up to about 2.3 ns after the port (2.34 ns in the clock skew report of the bank's finished layout).
The block's tree will do the same for every unit, while a unit laid out alone builds a tree of its own, whose insertion delay differs from unit to unit.
The port delays of every unit, ``rst_n`` included, are therefore counted from the clock at one of the unit's own registers (``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``), so that both ends of a boundary refer to the edge that reaches the registers.
The register is the first by name that matches the unit's pattern ``UNIT_CLOCK_REFERENCE_<unit>`` in the configuration, and a pattern that matches no register stops the run.
The write buffer multiplexer holds no register, so its port delays count from the ideal edge.
Before the clock tree is built the reference is the ideal edge.

Each unit's reports also hold the worst setup slack of every same-cycle crossing at its ports (``6_crossings.txt``), which the microarchitecture manual lists in its section Same-cycle crossings.

In this run the synthesis timing report of the units, with wires estimated by fan-out and before repair, missed the clock in 8 of the 11 units (regs -0.741 ns, alloc -0.467, engines -0.673, frontend -0.147, port -0.638, evict -0.473, bank -1.431, pf -1.608) and met it in umon_ctr, umon_atd and wbuf, and layout closed every one.

The netlist test (``make pnr-top-sim``, part of ``make pnr``) simulates the synthesized netlist of the whole block at its smallest build (one bank, 4 ways, 4 sets, 4 miss entries per bank, 16 sampled sets, 8 partitions and 4 stream entries) with the kit's cell models and the project's own models of the SRAM macros, from unknown register contents.
It holds ``rst_n`` low for eight cycles, checks that every ready, valid and interrupt output, ``pready`` and ``pslverr`` are known and 0 in reset and known in the four cycles after it, reads ID and BUILD0, waits for STATUS.INIT_DONE, and then fills a line by a read miss on port 0, writes the whole line and reads it back.
Expected data come from the testbench's memory model and the written pattern, and the register values from the specification and the build's parameters.
On sources 5063407 the netlist of that build has 533,101 cells, of which 84,800 are registers, and 119 macros (``make pnr-top-synth``), and the test passed in 188 cycles (``make pnr-top-sim``).
The synthesis timing report of that netlist, before repair, meets the clock by 0.476 ns, on a path 20 cells deep from ``s_arsize`` into a port's read address skid buffer, so ``make pnr-top-synth`` passes.
The layout estimate of that synthesis meets the clock with 2.10 ns to spare and its aim of 0.8 of the period by 0.021 ns, from a bank's response valid register into a port's R line register.
At one bank the synthesis of that build warns that the eviction buffer's reads of ``want``, ``alloc``, ``done`` and ``promise_q`` at ``owner_q`` can pass the end of their one-entry arrays. The owner register is one bit wide there but is loaded only with 0 from reset on, so the reads stay in range after reset.
The stream table's arrays of per-level limits (``limit_at``, ``furthest_within``) hold every value of the three-bit level, with 0 at level 0 and above 4, so their reads stay in range whatever the level, and neither synthesis warns of them. The throttle resets the level to 0 and loads it only with values clamped to 4 (``PF_TOP_LEVEL``), which the prefetcher's checker asserts (``level_at_most_top``).
The same testbench passed on the RTL of that build in an earlier run, which checks the testbench itself, and that run was not repeated on sources 5063407.

Floorplans and budgets
~~~~~~~~~~~~~~~~~~~~~~

The configuration and the constraints give the reasons for each unit's floorplan and split, and the ones below were set after a layout missed without them.

* The front end is laid out at 25% utilization with its pins on two layers in each direction, because its ports do not fit the die perimeter at 40%.
* The front end repairs setup to 0.15 ns instead of the usual 0.05 ns, because its arbiter paths, from the port queues to the bank requests, lost 0.07 ns between global and detailed routing.
* The write buffer multiplexer has 25,369 ports, of which 23,040 are the slot lines and strobes of the five ports. Its die of 3,400 um is set by hand for their pins, on two layers in each direction at the usual spacing, while its cells would fit in a die of about 1,500 um. Its wrapper has a clock input that reaches no cell, so that the constraints have their clock, and its port delays count from the ideal edge, since it holds no register.
* The eviction buffer and the bank have their dies set by hand and their macros in one column along the left edge, because both failed global routing with the macros in a block at the middle of the die. The eviction buffer's die is 3,300 um wide so that its ports keep the usual pin spacing, since pins on neighbouring tracks broke the Metal3 and Via3 spacing rules.
* A counter read crosses three units in one cycle (split 0.53 and 0.81). The counter block's ports have no port buffers, because in the block they join the neighbouring units directly, and the register block sends the slot and counter straight from its word table without the compare of the block address.
* The engine queues register the selected wake level, so that ``stat_wake`` reaches no output of the engines in the same cycle. Without it the engines missed setup from ``stat_wake`` to ``engine_q_valid``.
* The allocation engine's busy, error and epoch interrupt levels take the split of registered signals (0.25), because they reach ``prdata`` in the access phase. At half of the cycle, counted from the register block's own clock, that path missed setup by 0.286 ns.
* The decision result gives the bank 0.55 of the cycle and the ports and engines 0.45, because the port's write collector frees its slot from it (``u_wcol.free_mask``). With the ports at 0.32 or 0.33 that path missed setup. The bank's decision waits for the exclusive monitor's answer, which comes from a register and arrives by a quarter of the cycle.
* The forwarded line leaves the eviction buffer from a register and gives the bank 0.6 of the cycle. At the split of 0.76 and 0.24 the bank missed setup from ``eb_fwd_data`` into a miss entry's data register by 0.093 ns.
* The splits of the decision result (``stat_dres``, ``dres``), the victim allocation (``eb_alloc``) and the forwarded line (``eb_fwd``) were set from the slacks of the routed units.

Seed sweep
----------

The random top-level tests were run on new seeds, outside ``make test``, with ``make seed-sweep``, whose options the verification README gives (section Seeds).
Each run took its seed for both the stimulus and the random start state.
Of 171 runs, 170 passed and one failed, ``top_release_mix_kept`` at the default build and seed 1001, which is now the test ``top_release_mix_kept_3`` (see Known failures).
The sweep took 9,131 s of CPU at two runs at a time on a shared machine, so the longer tests got fewer seeds.
``make seed-sweep SWEEP_SEEDS=1001-1009 SWEEP_RUNS="top_random:default top_random:min top_random:b2s4"`` reruns the first rows, and the other rows are rerun in the same way with their seeds.

.. list-table::
   :header-rows: 1
   :widths: 36 12 16 10 26

   * - Test
     - Build
     - Seeds
     - Runs
     - Result
   * - ``top_random``
     - default, min, b2s4
     - 1001 to 1009
     - 27
     - all passed
   * - ``top_banks_random``
     - default
     - 1001 to 1020
     - 20
     - all passed
   * - ``top_banks_random``
     - b2s4
     - 1001 to 1008
     - 8
     - all passed
   * - ``top_dr11_random_initial_state``
     - b2s4
     - 1001 to 1020
     - 20
     - all passed
   * - ``top_dr11_random_initial_state``
     - default
     - 1001
     - 1
     - passed
   * - ``top_dr7_sampling_all_banks``
     - default, max
     - 1001 to 1020
     - 40
     - all passed
   * - ``top_release_mix``
     - default, b2s4
     - 1001 to 1012
     - 24
     - all passed
   * - ``top_release_mix_kept``
     - default
     - 1001 to 1012
     - 12
     - 1001 failed, the others passed
   * - ``top_release_mix_kept``
     - b2s4
     - 1001 to 1012
     - 12
     - all passed
   * - ``top_engine_random``
     - default
     - 1001, 1002
     - 2
     - both passed
   * - ``top_engine_random``
     - min, b2s4
     - 1001
     - 2
     - both passed
   * - ``top_umon_counters``
     - default, b2s4
     - 1001
     - 2
     - both passed
   * - ``top_alloc_commit_fill``
     - min
     - 1001
     - 1
     - passed

``top_dr11_random_initial_state`` and ``top_dr7_sampling_all_banks`` ran the same number of cycles at every seed, because their order of requests is fixed and the seed changes only the data and the start state.
Not swept were ``top_dr5_quota_one_random`` (m4), ``top_alloc_epochs``, ``top_alloc_commit_fill`` at the default build, and ``top_umon_counters`` at the min, max, p8, umon_b1 and umon_s16 builds.
A run of ``top_alloc_epochs`` at seed 1001 was stopped after its third epoch to give the time to the shorter tests, and counts as not run.

Patrol correction
-----------------

Release 1.0 failed two tests, listed then in ``dv/known_issues.txt``.
``top_release_mix_kept_3`` runs ``top_release_mix_kept`` at seed 1001, where the seed sweep found it failing.
Its final patrol runs at SCRUB_INTERVAL 1 for 5,320 cycles with the ports and engines idle, and then word 3 of way 14 of set 1 of bank 0, a valid dirty line, still held the single error (data bit 43) injected at cycle 8,021, so the check after the patrol failed at cycle 14,231.
``top_scrub_every_way`` reduces the case to one set with a single error in word 0 of every way, and after one patrol the errors of ways 5, 8, 11 and 14 were still in the array.
Both came from the bank's queue of two correction slots, which dropped a correction request that found both slots taken, while a patrol at SCRUB_INTERVAL 1 found an error in every cycle.

The fix (design review, DR-21) keeps one slot for the patrol and refuses a scrub request at D while it is held.
The runs below were made on the sources of the fix in the simulator, each test with every bound checker, ``sbk_bank_corr_sva`` included.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Result
   * - the bank unit tests, ``make test-bank_NAME`` for each test of the bank bench, ``bank_scrub_slots``, ``bank_scrub_slots_small`` and ``bank_scrub_stuck_bit`` among them, and ``bank_verilator``
     - 48 passed, 0 failed
   * - the top-level tests of ``dv/tb/engine.mk`` and ``dv/tb/verify.mk`` (every scrub, error and engine test) and ``top_release_mix_kept_3``, ``make test-NAME`` for each
     - 52 passed and ``top_scrub_idle_b2s4`` failed (see Known failures). ``top_scrub_every_way``, ``top_scrub_every_way_b2s4``, ``top_scrub_every_way_interval8`` and ``top_release_mix_kept_3`` passed
   * - further top-level tests with a patrol, ``make test-NAME``
     - ``top_release_mix``, ``top_release_mix_kept``, ``top_release_mix_kept_b2s4``, ``top_reset_engine_states_b2s4``, ``top_reset_one_cycle_engines_b2s4`` and ``top_collide_correction_write_b2s4`` passed. ``top_release_mix_b2s4`` printed its PASS line, but its exit status was not recorded. ``top_release_mix_kept_2``, ``top_reset_engine_states`` and ``top_collide_correction_write`` were not run
   * - the front end, engine and bank smoke tests that read the renamed reason, ``make test-NAME``
     - ``frontend_rejects``, ``frontend_rejects_one_bank``, ``engine_scrub``, ``engine_all_proof``, ``bank_smoke`` and ``bank_smoke_small`` passed
   * - the planted faults of the correction slots, rows 46 to 53 (``python3 dv/mutants/run.py --ids 46 47 48 49 50 51 52 53``, since ``make mutants`` selects by unit only)
     - 8 killed: rows 46, 47, 50 by the bench's check of the correction requester, 48 and 49 by its check of ``correct_free``, 52 by its check of a refusal, and 51 and 53 by ``sbk_bank_corr_sva``
   * - proofs whose harness instantiates the changed units, ``make formal-NAME``
     - ``pipe.ci``, ``pipe.relocation``, ``order.ci``, ``fair.fill``, ``data.word0``, ``repl.ways4`` and ``repl.ways8`` passed. ``port.ci`` was stopped by hand and counts as not run, and the other proofs of ``make formal`` were not run
   * - ``make elab``
     - passed
   * - ``make lint``
     - passed

Known failures
--------------

No test is listed in ``dv/known_issues.txt`` on the current design.

``top_release_mix_kept_3``, ``top_scrub_every_way``, ``top_scrub_every_way_reads`` (with its b2s4 form) and ``top_scrub_stuck_bit`` failed on release 1.0, whose bank dropped a correction request that found both correction slots taken, so a patrol at SCRUB_INTERVAL 1, or one beside port reads of lines with stuck bits, left single errors for the next patrol.
They pass since one of the two slots is kept for the patrol and a scrub request is refused at D while that slot is held (microarchitecture manual, section ECC).
``top_pf_clear_timing`` and the prefetcher's own ``pf_smoke_clear_timing`` and ``pf_smoke_range_timing`` failed on the first prefetcher, which registered CNT_CLEAR at its boundary and showed a level outside a PF_CFG range just written for one cycle.
They pass since the prefetcher takes CNT_CLEAR as it comes and PF_LEVEL shows the level clamped into the current range, a clamp that the register block now forms (microarchitecture manual, section Prefetcher).
``top_scrub_idle_b2s4`` failed after the patrol fix, because its patrol at SCRUB_INTERVAL 0 did not end within the 1.25 patrol times that the test allows, and the last uncorrectable error of the patrol was not yet logged.
Since the fix the bank refuses a scrub request while the previous one holds the patrol's correction slot, and ``bank_scrub_slots`` shows 16 valid ways sent back to back accepted over 91 cycles with no error in the set and over 151 cycles with a single error in every way.
The specification (section Scrubbing) now gives the patrol time over valid lines at intervals below 8, which the test allows 1.25 times.


``top_reset_one_cycle_engines_b2s4`` failed twice before it passed, once through the checkers and once through the test, and never through the design.
First the engine checker's ``busy_falls_on_completion`` and four allocation engine assertions on a falling busy or error flag fired in the cycle after a reset of one cycle, because the reset had cleared the flag and the check looked back into the reset cycle. They now also require ``rst_n`` in the previous cycle.
Then the test read MAINT_STATUS after its walk by partition had ended, because it waited up to 300 cycles and the walk takes 16 requests per bank at the b2s4 build. The wait is now at most half of the walk.

Both targets of `CI time`_ are met on the sources of release 1.0.1, each by one run on the otherwise idle machine: 6,636 s of CPU on 8 cores and 73 minutes pinned to two cores, where the margin is 2 minutes.

In the last complete run of ``.ci/run`` on a clean clone of the main branch (sources f5e90d8, whose RTL and constraints are those of release 1.0.1), the 307 tests of ``make test`` that CI runs in the simulator and the 178 runs of the coverage step passed with no known failure, every proof of ``make formal`` passed, and every unit's share of the planted faults was killed or waived (61 rows, 59 killed and 2 waived).

Not run yet
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - coverage of the other harness builds and of the unit testbenches
     - ``make coverage`` in CI takes the default and min builds only, because each coverage build takes minutes of compiling (see Coverage). The m4, p8, max, b2s4, umon_b1 and umon_s16 builds were not run with coverage. The unit testbenches run in a simulator that records no line or branch coverage, and cover points reached only there are not counted.
   * - invariant 4 on the whole line, on relocated data and beyond one merge
     - The ``data`` proof tracks word 0 of one row, stops at a relocation into the row and ends at depth 9 (see Formal proofs).
   * - a proof of the whole progress bound, and of a bank answering each accepted request exactly once
     - The progress bound is proved only in parts (``port.progress``, ``fair.alloc``, ``fair.eb``, ``fair.arb``), and that a bank answers every accepted request is not proved (see Formal proofs, section Not proved).
   * - top-level write confirmed inside a data correction pass
     - ``top_collide_correction_write`` sends writes 0 to 8 cycles behind the read that finds the error, and around the scrubber's steps, but does not confirm that one of them fell in the cycles of the pass. ``bank_ecc_data`` places one but does not check the overlap.
   * - top level at two banks
     - Only ``top_smoke``, ``top_random``, ``top_regs``, ``top_dr11_random_initial_state``, ``top_engine_random``, ``top_umon_counters``, ``top_alloc_epochs`` (in ``make test-long`` only), ``top_line_atomic``, ``top_lock_suspend_walk``, ``top_banks_interleave``, ``top_banks_random``, ``top_fill_same_set``, the release stress tests, the reset state tests, the write-back error tests and the six ``top_collide_*`` tests run at two banks, in the b2s4 build. ``top_bursts`` and the error tests also run there. The other directed, monitor and allocation tests run at one and four banks only.
   * - layout of the whole block in one run
     - The block is laid out unit by unit (see Layout). The paths between units are covered only by the budgets of the constraints.
   * - CI and coverage of the patrol correction
     - No ``.ci/run`` or coverage run was made on the sources of section Patrol correction, so the coverage of its cover point is not measured. ``make synth`` and ``make pnr`` ran on later sources that hold the fix (see Layout).

Known weaknesses
----------------

* The scoreboard's line check searches the orders of the writes in play with a bounded budget, and a read line request whose search gives up is checked byte by byte only. Tests in model order catch a mixed line in any case.
* ``top_dr1_two_reads_same_line`` and ``top_dr2_read_behind_eviction`` sweep the offset between the two requests but do not check that the pipeline saw the critical offset. The bank tests for those cases do.
* ``bank_dr5`` sweeps the release over 40 cycles around the check but does not confirm that one of them fell in the cycle of the check.
* The bank bench's model of the wait order takes the first of a quota order as surely a member of the MSHR order only after its quota has been surely free for three cycles, and as surely not a member only after MSHRs still waiting for their data have filled the quota for four. In between, which includes every wait on MSHRs that already hold their data, the MSHR checks are bounds (see Bank).
* The bank leaves ``behind`` low for the first of a quota order whose quota is free while another source is first of the MSHR order. ``bank_rand_quota_small`` met this at cycles 57,677 and 57,678 while the bench still required ``behind`` there (port 3, first of partition 3's quota order, after port 0, first of partition 0's, both quotas surely free in the bench's model). A port queue then does not hold that source, which can return to D and be refused for MSHRs it cannot take. This follows from the architecture manual (section Wait order) and was not observed, because the bench's arbiter ignores ``behind``. The specification does not fix ``behind`` in this case, so the bench now accepts either.
* ``bank_ecc_data`` does not check that its byte write met the data correction pass.
* In the prefetcher's random tests a stream seldom keeps its owed list for the triggers it needs to reach its limit, so the limit of a descending stream is not exercised there. Planted fault 60, which drops that limit, passed all six random forms, and ``pf_stride`` and ``pf_limit`` catch it.
* ``secded_tag`` checks the tag code at 31, 32, 33 and 57 bits, and ``secded_formal`` at 31 and 33 bits. Entry widths of 34 to 39 bits occur only in builds with fewer than 256 sets per bank, and of those only the 38 bits of the proof build run, in the error tests of the b2s4 build.
* ``top_lock_release_race`` sends the release under the misses but does not check that a release pass met a miss of its set. ``bank_release`` does.
* ``top_alloc_epochs`` drains the traffic before each epoch end, so its reallocations happen in an idle cache. ``top_perf_realloc_stall`` and ``top_alloc_commit_fill`` reallocate under traffic.
* In ``top_alloc_epochs_b2s4`` the pin and the minima leave one pool way to the search in epochs 0 to 4, so those epochs give the same masks and only the last epoch hands out more than one way. The search at 4 ways is exercised by ``alloc_engine_w4``.
* The reference model installs the misses of a burst that need a fill after the burst's last line request, as the fill passes do when every lookup of the burst comes before the first fill returns, and installs a full-line write miss at once. A burst that waits for a fill before its later lookups (more lines than the RRB holds, more misses in a bank than it has MSHRs, or a fill faster than the burst) can install earlier in the block, so in model order ``top_banks_interleave`` cuts its bursts to the number of sets in the block, and ``top_bursts`` runs such a burst at a long fill latency and cuts it to those limits. ``top_fill_same_set`` checks bursts that wait for a fill of their own set, where the test fixes the order of lookups and fill passes and tells the model (a write burst held before its later line, and bursts looked up while another burst's fill is out). Random bursts that wait for a fill of their own set are not checked in model order.
* ``top_lock_suspend_walk`` takes each bank's share of the walk from the architecture manual, so the specification alone does not fix the prefixes it accepts. Its bound on fills after the SUSPEND allows 16 cycles from lookup to AR, which it does not measure.
* A stale B from before a reset that arrived after the last W beat of a first write with the same ID would be taken as that write's answer. The read-back of the line in the reset state tests finds a write that was not performed, but not an early B.
* The half-burst reset lets W lead AW by up to 20 cycles on the background writes, but the test does not confirm that a W beat without its AW was accepted when ``rst_n`` fell.
* After the first accesses of a reset the tests compare HIT plus MISS with the model's request count and require at least the model's misses, because the model does not know which requests merged into a fill still in flight. Which requests counted as hits is not checked there.
* In half of the resets the masters hold their valids and an APB access phase into the first reset cycle, as registered logic on the same synchronous reset does. AXI asks a master to drive its valids low during reset, so this goes beyond the protocol, and it relies on the gating of the readies that the interface specification (section Reset) states.
* The cover points ``cp_reset_traffic`` and ``cp_reset_first_access`` do not list the reset state tests, whose hits were not counted.
* ``top_maint_set_way_traffic`` gives INVALIDATE by set and way only the ways of lines that the ports do not write, because the dropped data of a line written under traffic is not known.
* ``top_release_mix`` and its forms keep the events that lose data by the specification (invalidation, uncorrectable errors, failed downstream writes) on lines that no port writes, so that the scoreboard stays exact. Write-back errors of dirty victims under traffic are therefore not exercised, and the error counts are checked only as nonzero. The short forms end before the first epoch end of the allocation engine (see `Long forms`_).
* In ``top_collide_correction_write`` every read that found the error was performed ahead of its write (9 of 9 in ``make test-top_collide_correction_write`` and in its b2s4 form), so a write performed between the detection and a read of the line is not reached.
* In ``top_collide_fill_error_merge`` every preload that met a failing fill fetched the line itself (3 of 3 in ``make test-top_collide_fill_error_merge`` and in its b2s4 form), so the other outcome it accepts, a failed preload, is not reached. Its merged read is sent 40 cycles behind the merged write so that it merges after it, and the test fails rather than adapts if the two merge in the other order.
* The patrol order check of ``top_scrub_stuck_bit``, ``top_scrub_every_way_reads`` and ``top_scrub_from_reset`` finds a word that the patrol passed only when a later word of its bank was corrected first. A passed word that comes last before the patrol's start, in patrol order, is found only by the limit on the time to correct.
* ``top_scrub_stuck_bit`` and ``top_scrub_every_way_reads`` do not measure how long the patrol waits for a correction pass, so that it waits for at most one pass is not checked, only that it goes on and skips nothing.
* The reference model answers the writes merged into a held fill pass at their merge, so it does not predict the responses of a fill pass that bypasses with a failing downstream B or a word that the poison table marks. No zero-strobe test sends either.
* ``top_zero_strobe_random`` checks data with the scoreboard only. A zero-strobe write that installed its line clean would change no byte that a read can see, so only the directed miss tests catch it.
* No test writes LOCK_START, LOCK_END, MAINT_START, MAINT_END or SCRUB_INTERVAL while their engine runs, so the rules of the interface specification for such writes (sections Lock and preload, Maintenance and Scrubbing) are not tested.
