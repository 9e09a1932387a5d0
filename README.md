# Sabik-LLC

Sabik-LLC is a 1 MiB, 16-way, four-bank, write-back and write-allocate last-level cache for a
quad-core flight computer, written in synthesizable SystemVerilog for IHP SG13G2 at 96 MHz on one
clock. It is a memory-side cache with 64-byte lines and a 40-bit physical address. Five AXI4 slave
ports (four cores and one I/O port) feed four banks, one AXI4 master goes to the memory controller,
and an APB4 port holds the configuration. Ways are divided among 16 partitions by way masks.

```
 s0..s3 (cores)   s4 (I/O)                 APB4
      | AXI4 128     | AXI4 128              |
 +----v--------------v---------+   +---------v---------+   irq_err
 |  sbk_frontend               |   | sbk_regs sbk_perf |-- irq_epoch
 |  5 x sbk_port (split, WCOL, |   | sbk_mask          |   irq_done
 |  RRB, R/B order), sbk_xmon, |   +--+-----------+----+
 |  4 x sbk_bank_arb (WRR)     |      | commands  | masks, quotas, weights
 +--+-------+-------+-------+--+   +--v--------+  |   +-------------------+
    |       |       |       |      | sbk_lock  |  |   | sbk_umon_ctr      |
    |   engine queues (sbk_eng_    | sbk_maint |  |   | sbk_alloc         |
    |   queue) <-------------------| sbk_scrub |  |   +---------^---------+
 +--v--+ +--v--+ +--v--+ +--v--+   +-----------+  |             | events
 |bank0| |bank1| |bank2| |bank3| <----------------+   +---------+---------+
 |A T C| | ... | | ... | | ... |--------------------->| 4 x sbk_umon_atd  |
 |D M E| |     | |     | |     |  counter events      +-------------------+
 +--+--+ +--+--+ +--+--+ +--+--+  tags, LRU, data (SECDED), 16 MSHRs each
    | fills |  victims / cleans / bypass writes
 +--v-------v-------v-------v--+
 | sbk_evict (16 entries)      |
 | sbk_dnm (AXI4 master,       |
 |          poison table)      |
 +-------------+---------------+
               | AXI4 128 to the memory controller
```

The interface seen at the ports and registers is specified in [doc/interface.rst](doc/interface.rst),
the microarchitecture in [doc/architecture.rst](doc/architecture.rst), the design review in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/verification.rst](doc/verification.rst). Software uses the register header
[sw/sbk_llc_regs.h](sw/sbk_llc_regs.h), generated with `sw/gen_regs.py` from `sw/registers.csv`.
`sw/check_regs.py` (`make test-registers_spec`) compares the table, the header and the register
package with the register map of the specification.

## Features

| Feature | State |
| --- | --- |
| Five AXI4 slaves, INCR, WRAP and FIXED bursts, narrow and unaligned, per-ID ordering | built, tested |
| Exclusive monitor of 16 reservations | built, tested |
| Weighted round-robin per bank over the ports and the engine input | built, tested |
| Bank pipeline A T C D M E, true LRU, 8-cycle hit | built, tested |
| 4 to 16 MSHRs per bank with read and write merging and per-partition quotas | built, tested |
| 16-entry eviction buffer with forwarding, one AXI4 master, poison table | built, tested |
| Wait order per bank for freed MSHRs, quota units and eviction buffer entries, with a bound on every request's wait | built, tested |
| Way masks with shadow registers and COMMIT, victim inside the mask, bypass | built, tested |
| SECDED on data words and tag entries, inline tag correction, data correction passes | built, tested |
| APB4 registers, error log, interrupts | built, tested |
| Utility monitors: 8 slots of sampled tag directories and stack-distance counters | built, tested |
| Allocation engine: marginal-utility search, pins, minima, one-cycle commit | built, tested |
| Lock and preload engine: preload with relocation, release, suspend | built, tested |
| Maintenance engine: clean, invalidate, clean-invalidate by range, set/way and partition | built, tested |
| Patrol scrubber | built, tested |
| Occupancy, hit, miss and write-back counters per partition | built, tested |
| Build parameters: 1 to 4 banks, 4 to 16 ways, 4 to 256 sets per bank, 4 to 16 MSHRs per bank, 16 to 64 sampled sets, 8 to 16 partitions | built, tested at the extremes and at the proof build (2 banks, 4 ways, 4 sets) |

A stride prefetcher, per-partition bandwidth regulators on the downstream port, power-down of
unallocated ways, stashing of I/O writes and a snoop filter for the core L1s are not part of this
block.

## Builds tested

Every build parameter is tested at both ends of its range. The default build holds every upper end
but that of the sampled sets (in `max`), and the `min` build every lower end but those of the ways
and of the sets per bank (4 each, in `b2s4`).

| Build | Parameters (the rest at their defaults) | Top-level tests of `make test` | Other runs |
| --- | --- | --- | --- |
| `default` | 4 banks, 16 ways, 256 sets per bank, 16 MSHRs per bank, 32 sampled sets, 16 partitions | 89 | 4 long forms, coverage in CI, lint, synthesis lint, `make synth` |
| `m4` | 4 MSHRs per bank | 10 | |
| `p8` | 8 partitions | 3 | 1 long form |
| `min` | 1 bank, 8 ways, 4 MSHRs per bank, 16 sampled sets, 8 partitions | 21 | 2 long forms, coverage in CI, lint |
| `max` | 64 sampled sets | 2 | 1 long form, lint with every other parameter at its maximum |
| `b2s4` | 2 banks, 4 ways, 4 sets per bank, 4 MSHRs per bank, 16 sampled sets, 8 partitions (the proof build) | 27 | 3 long forms, every proof of `make formal`, lint, synthesis lint |
| `umon_b1`, `umon_s16` | 1 bank and 64 sampled sets, or 8 ways and 16 sampled sets | none | 1 long form each, outside CI |

`make test` also holds the reference model's own test, the check of the register table against the
specification (`registers_spec`) and 165 unit tests, which run their units at builds of their own:
the bank at 8 ways and 4 MSHRs as well as at its default, the allocation engine at 4, 8 and 16 ways
with 8 or 16 partitions, the engines at the minima, at 2 banks of 12 ways and 12 partitions and at
the proof build, the monitor slice at every bank and sampled-set count, and the register block at
the minima. Lint adds three mixed builds of the top level (1 bank at every upper end, 4 banks at
every lower end, and 2 banks of 12 ways, 8 MSHRs, 32 sampled sets and 12 partitions). The long forms
are listed in the test plan (section Long forms).

## Place and route

The block synthesizes to about 1.26 million cells (`make synth`), far past 40,000, so `make pnr`
lays it out unit by unit rather than whole, from one configuration (`syn/layout/config.mk`) and the
block's own constraints (`syn/sbk_llc.sdc`), and then proves each routed netlist equal to its RTL.
Each unit but the directory slice is laid out from a flat wrapper in `syn/layout/`.

| Unit | What is laid out | Build |
| --- | --- | --- |
| `regs` | register block, performance counters and mask table | default |
| `alloc` | allocation engine | default |
| `umon_ctr` | monitor counters and epoch timer | default |
| `umon_atd` | the monitor directory slice of bank 0 | default |
| `engines` | lock, maintenance and scrub engines and the four engine queues | default |
| `frontend` | the parts of the front end shared by the ports: bank arbiters, response router, exclusive monitor | default |
| `port` | port 0 of the five | default |
| `evict` | eviction buffer and downstream master | default |
| `bank` | bank 0 of the four | reduced: 16 ways, 16 miss entries and 16 partitions, at 8 sets instead of 256 |

Identical copies (the five ports, the four banks and their directory slices) are laid out once. The
bank is the only unit at a reduced size. Eight sets is the fewest at which its tag array, like its
data array, is built from SRAM macros rather than flops, so that the layout holds the macros and
their timing, and a bank at 256 sets was not tried, because the bank at 8 sets already takes about
36 minutes of layout and 45 minutes of equivalence proof on the shared machine. The constraints give
a port between two units half of the cycle on each side, or another split where a path needs one,
and each unit counts its port delays from the clock at one of its own registers, so that units laid
out apart meet together. The paths between units are covered only by those budgets, and a few small
parts of the front end and of the top level lie in no unit (test plan, section Layout). The
synthesized netlist of the whole block at its smallest build is then simulated by one top-level test
from unknown register contents.

## Running

```
make lint test elab coverage formal mutants
```

These are the checks that `.ci/run` runs after installing what it needs, with the job count taken from the machine's cores, coverage limited to the default and minimum builds, and the planted faults of every unit in one run. All checks start together: `make test`, the coverage runs and the planted faults share one job slot per core, lint and synthesis lint run beside them, and the proofs and the coverage builds run beside them at a lower priority. The coverage runs of the default and minimum builds are also the CI runs of six long monitor and allocation tests, whose runs in the simulator are left to `make test-long` (test plan, section Long forms).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build, the parameter extremes, three mixed builds and the proof build, and on the shared leaves |
| `make test` | every self-checking test but the long forms, ending with `N passed, N failed` |
| `make durations` | copies the test durations of the last `make test` to `dv/test_durations.txt`, which orders the next runs longest first |
| `make test-long` | the long forms of the monitor and allocation tests, outside CI (test plan, section Long forms) |
| `make elab` | synthesis lint of the default and proof builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Verilator line, branch and cover-point coverage of the top-level tests, against the 90% target and the test plan's list of unreached points |
| `make formal` | SymbiYosys proofs of the invariants at the proof build (`make formal-full` for the longer runs, `make formal-bugs` for the deliberate test bugs of each proof) |
| `make mutants` | planted faults against their tests (`UNIT=name` for one unit) |
| `make synth` | synthesis of the default build at the slow corner, reports in `build/synth/` (outside CI) |
| `make census` | register bits and macros of the synthesized netlist by unit (outside CI) |
| `make pnr` | synthesis, layout at both corners and equivalence of each unit, then the netlist test of the top level (`UNIT=name` for one unit, outside CI) |
| `make model` | the protocol models, outside CI (installs Debian's `rumur` when it is missing) |
| `make model-cex-faults` | each counterexample test on a copy of the design with a fault of its trace, outside CI |

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Measured results

In the last `.ci/run` on a clean clone of the main branch (sources e694844), every check passed: lint, the 218 tests of `make test` that CI runs in the simulator, the 122 runs of the coverage step (which give the only CI result of most default and min top-level tests), the synthesis lint, every proof of `make formal` and the planted faults of every unit (41 rows, 40 killed and 1 waived). It took 1,856 s on 8 cores, while a synthesis and a bank layout ran beside it. The commits after e694844 change documents and the test plan's list of cover points not reached; the coverage summary was rerun on that run's data against the changed list and passed.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to first R beat | at most 8 cycles | 8 cycles | `make test` (`top_perf_hit_latency`) |
| Hit bandwidth, five ports, random 64-byte reads of resident lines | at least 3.2 beats per cycle | 5.0 beats per cycle | `make test` (`top_perf_hit_bw`) |
| Miss bandwidth, one port streaming misses, memory latency 60 cycles | downstream R busy at least 90% | 100% | `make test` (`top_dr9_miss_bandwidth`) |
| Miss bandwidth at 4 MSHRs per bank | reported | 87.7% | `make test` (`top_dr9_miss_bandwidth_m4`) |
| Isolation, disjoint masks, four partitions streaming | zero extra misses | 0 | `make test` (`top_isolation`) |
| Isolation with the monitors running, automatic allocation off | zero extra misses | 0 over two epochs | `make test-long` (`top_isolation_umon`), and in CI the coverage run |
| Reallocation stall, same hit traffic on five ports with and without an epoch reallocation | zero stall cycles | 0 (identical handshake traces over 8,000 cycles) | `make test-long` (`top_perf_realloc_stall`), and in CI the coverage run |
| Allocation engine run | well inside the shortest epoch (65,536 cycles) | 317 cycles for the longest case built | `make test` (`alloc_smoke`) |
| Clock, slow corner, layout estimate of synthesis | 96 MHz (10.417 ns) | met at the default build: +0.212 ns register to register (a bank's D stage request, `u_pipe.d_req_q`, to the exclusive monitor's registered answer), +0.625 ns in and +0.553 ns out; met with +0.017 ns at the smallest build | `make synth`, `make pnr-top-synth` (sources f34a769) |
| Clock, slow corner, synthesis timing report before repair | 96 MHz | not met: worst slack -2.663 ns at the default build (the exclusive monitor's lookup, `u_xmon.entry_q` to `hit_q`, then a port's read channel at -2.475 ns), -2.377 ns at the smallest build (see Known issues) | `make synth`, `make pnr-top-synth` (sources f34a769) |
| Layout by unit, slow and fast corners, setup and hold | no negative slack, every net routed, no DRC violation | met by every unit (allocation engine, monitor directory slice, counter block, registers, front end, engines, port, eviction buffer, and the bank at 16 ways, 8 sets, 16 miss entries with its 20 macros), with port delays counted from each unit's own clock; the bank +0.043 ns slow setup on the final RTL | `make pnr` (sources in the test plan, section Layout; bank e694844) |
| Equivalence of each routed unit with its RTL | proved | proved (exit 0) for every unit on the sources of its last run, in strict mode for the register block, directory slice, counter block and eviction buffer (81,132 cells, sources f1f287e), in replace mode for the others, the bank's 233,255 cells (sources e694844) included | `make pnr` |
| Netlist test of the top level, smallest build | one top-level test passes, every control output known from reset | passed in 188 cycles from unknown register contents (489,109 cells, 119 macros) | `make pnr` (`pnr-top-synth`, `pnr-top-sim`, sources f34a769) |
| Line and branch coverage of the design, default and minimum builds | at least 90% each | 99.4% of lines, 99.0% of branches | `make coverage` (sources e694844) |
| Cover points of the test plan | every point reached or listed with its reason | 185 of 194 reached, 9 listed in the test plan as not reached | `make coverage` (sources e694844) |
| Proofs at 2 banks, 4 ways, 4 sets | the four invariants, and progress within a bound | victim choice proved unbounded; invariants 1 to 3 and every word of invariant 4 without counterexample to depths 7 to 9 (words 1 to 7 at depth 7 in CI, at depth 9 in `make formal-full`); the bank's answers in issue order to depth 8; one port answers every burst within its bound to depth 14 with a bank model; a bank's wait orders for MSHRs, quota units and eviction buffer entries, and the arbiter's grant within the other sources' weights, proved unbounded with abstract frees (`fair.alloc`, `fair.eb`, `fair.arb`); every proof's deliberate test bug caught; `make formal-full` bounds the pipeline at depth 8 and the port at depth 9 (see Known issues) | `make formal`, `make formal-full`, `make formal-bugs` |
| Progress bound at the top level, every top-level simulation | every accepted burst answered within the bound of the specification (section Fairness and progress), with no assumption on who wins the arbitration | never exceeded in the runs of `make test`; the bound is loose: 2,161,484 cycles for a burst of one line alone at the default build with weights of 1 and a 60-cycle memory | `make test` (`sbk_progress_sva`) |
| Protocol models, message and pipeline, two sizes each | no error or deadlock | none found, up to 4.1 million states per model (pipeline runs with `MODEL_TIMEOUT=1200`, see Known issues) | `make model` |
| Size, default build | | 1.29 million cells (179,963 registers, 335 SRAM macros), 69.2 mm2 of which 50.0 mm2 macros | `make synth` (sources f34a769) |

## Known issues

Each line is a missed target, a failing check, a check not yet run or a known weakness.
Two tests of `make test` are known to fail, `top_release_mix_kept_3` and `top_scrub_every_way` (see Scrub correction below).

| Item | State and reason |
| --- | --- |
| Clock at the top level | The layout estimate of `make synth` at the default build (sources f34a769, 1,289,199 cells, 335 macros) meets 96 MHz by 0.212 ns register to register, from a bank's D stage request to the exclusive monitor's registered answer, and by 0.625 ns in and 0.553 ns out. Runs of the same target on sources between 145c8d3 and f34a769 gave from -0.320 ns to +0.212 ns on paths that the RTL changes did not touch, so the estimate moves by a few tenths of a nanosecond from run to run, and its margin is small. The synthesis timing report before repair misses by up to 2.663 ns at that build (the exclusive monitor's lookup -2.663, a port's read channel -2.475, a bank's response into a port's read return buffer -2.117 ns) and by 2.377 ns at the smallest build (`make pnr-top-synth`, sources f34a769). No layout of the whole block was run, so the figure that decides the clock at the top level is not measured |
| Layout | Every unit is laid out alone with its port delays counted from the clock at one of its own registers, so that both ends of a boundary refer to the same edge (test plan, section Layout), and every unit meets every criterion. The bank and the eviction buffer ran on the final RTL (sources e694844 and f1f287e), the others on sources whose RTL equals the final one for that unit. The bank's run on its final RTL with the forwarded line still at the split of 0.76 and 0.24 missed by 0.093 ns on that input, and met (+0.043 ns) once the constraints gave the bank 0.6 of the cycle, which the buffer can spare since it drives the line from a register. `make pnr` now copies each unit's sources when the unit starts, and its synthesis and equivalence proof read that copy (`sources.txt` in the unit's build folder), so an edit during a run no longer pairs a netlist with other sources; the netlist test of the top level still reads the working tree. The bank is laid out at 8 sets and its `req_ready` figure was timed by hand on the run of sources e4e75a3, because the layout's crossing report does not list that port. The units were laid out apart, so the paths between them are covered only by the unit budgets of the constraints, and the same-cycle crossings are listed with their slacks in the microarchitecture manual, section Same-cycle crossings. No layout of the whole block was run |
| Equivalence mode | the equivalence checker proves the routed netlists of the register block, the monitor directory slice, the counter block and the eviction buffer in its strict mode, in which every register of the RTL pairs with one of the netlist, since their RTL no longer holds a register that can never change (`EQUIV_STRICT_TOPS` in tools/). The allocation engine, the engines, the front end, the port and the bank still hold registers that synthesis finds constant or merges (for example the engine queues' full request records, the arbiter's weight copies, the port's partition error records at builds where they cannot fire, and the bank's set bits above its 8 laid-out sets), so they run in replace mode, in which every power-up of the netlist must act as one of the RTL. The test plan (section Layout) lists each remaining group with its reason |
| Formal proofs | `make formal` proves the victim choice unbounded (abc pdr) and checks the rest by bounded runs from reset or from any array contents: the bank pipeline to depth 7 (one copy per line, installs only into unlocked ways of the mask, relocations included), the bank's answers in issue order to depth 8, one port with a bank model to depth 8 (one response per transaction in order within its ID) and to depth 14 for progress, and the data unit for every word of one row (word 0 to depth 9, words 1 to 7 to depth 7 in CI, all eight to depth 9 in `make formal-full`; no error injected after the first write). `make formal-full` runs the pipeline to depth 8 and the port to depth 9, one step deeper than CI, as bounded runs that pass: the unbounded pipeline proof left 9 of its 17 assertions undecided under abc pdr after 5,693 s and was dropped, the pipeline was not tried at depth 9, and the port proof reached neither depth 12 nor, under abc bmc3, step 9 in 6 minutes. At depth 8 the pipeline proof needs one more assumption than in CI (a fill pass leaving D never hits its line, which the bank checker asserts), because the free array start otherwise gives a counterexample in step 7 that the design cannot reach. The port and data proofs cut their pure data paths (the write buffer, the R line register, the other words' encoders and every decoder, whose function `data.codec` proves), and `fair.arb` assumes the arbiter's search order, which `fair.arb_order` proves apart; each cut counts the signals it names, so a renamed signal fails the proof. That brought the proofs' processor time, each task run alone, from 1,019 s to 618 s, and `make formal` at two proofs at a time to 315 s of wall clock (594 s of CPU) on the shared machine (test plan, Formal proofs, Results). The top level and a whole bank from reset did not fit the solver's time |
| CI time | CI aims at half an hour and must finish within its limit of 120 minutes. The default and min top-level tests run once in CI, in the coverage run, which gives both their result and their coverage with the same bound checkers, and nine of them also run in the simulator (test plan, section Simulators). At sources e694844 `.ci/run` took 1,856 s (31 minutes) on 8 cores with a synthesis and a layout running beside it: `make test` 766 s (218 tests, 4,389 s of CPU), lint 582 s, synthesis lint 25 s, `make formal` 899 s, planted faults 402 s, coverage builds 1,328 s and coverage runs 528 s (122 runs, 2,434 s of CPU); the coverage builds and runs, which follow each other, set its length. One `.ci/run` on a clean clone pinned to two cores (`taskset -c 6,7`, so that `nproc` gave 2) at sources 5d958bb passed in 4,682 s (78 minutes): `make test` 3,220 s (212 tests, 3,974 s of CPU), lint 656 s, synthesis lint 9 s, `make formal` 2,864 s, planted faults 719 s, coverage builds 3,474 s and coverage runs 1,208 s. Other work shared those two cores (load average 16 to 49 on the 8 cores), so the figure is pessimistic. That run came before the shorter proofs (about 600 s of CPU instead of about 1,000 s) and before the release stress tests (about 200 s of CPU) were merged, and no pinned run was made on e694844 |
| Coverage of other builds | `make coverage` in CI takes the default and minimum builds only, because each coverage build takes minutes of compiling. The m4, p8, max, b2s4 and monitor builds were not run with coverage, and the unit testbenches record none |
| Unreachable arbiter cover points | a port weight of 0 is turned into 1 by the register block, so the arbiter's branch for a weight of 0 and its six cover points cannot be reached at the top level |
| Miss bandwidth at 4 MSHRs per bank | downstream R is busy 87.7% of cycles (was 90.2%), because the fill pass offer and the wake levels are now registered for timing. The target is the default build's, which stays at 100% |
| Protocol models on a loaded machine | `make model` stops a checker at 300 s of wall clock. On the shared machine (load average about 35 on 8 cores) it stopped the unchanged message model after 2.45 million states, and its new figures were not taken. The updated pipeline model took 152 s (313 s of CPU on two threads) for 4,108,754 states, and 148 s for 3,581,502 at the wide size, at a load average of about 12 and with a raised limit, so only the pipeline is shown under five minutes (Protocol models, section Results) |
| Counterexample tests against faulted designs | `top_model_cex_1` and `top_model_cex_16` pass on a copy of the design that carries the fault of their trace. `top_victim_register_rush` and `top_partial_write_pairs` catch those two faults (rows 25 and 26 of the fault table), first through bound checkers and, in copies built without assertions, through their own checks (`make model-cex-faults`, Protocol models, section Counterexample tests against faulted designs) |
| Model order at small builds | the reference model installs the misses of a burst that need a fill after the burst's last line request, unless a test holds the installs until the fills it has timed (`top_fill_same_set` does, at the default and b2s4 builds) |
| Proof build in simulation | tests written for 256 sets carry their set index bits above SETS_PER_BANK into the tag |
| Progress bound | the bound of the specification (section Fairness and progress) is sound but loose, because it multiplies worst cases that the hardware overlaps (2,161,484 cycles for one line at the default build, against longest waits of 660 cycles (default build) and 944 cycles (4 MSHRs per bank) that `top_progress_starvation` measures for the starved port, which waited up to 1,593 cycles and saw 68 fills of other ports ahead of its own on the design before the wait order). The composition of the proved parts (wait orders, arbiter, one port) into the cycle bound, and the buffer's ownership across banks, are checked in simulation only. A COMMIT of masks or quotas while a request waits adds a stated amount to its bound. The bank bench checks every decision at D against its own model of the wait order, exactly where the order is fixed and as bounds where the specification leaves a cycle open (test plan, section Bank); it does not check the buffer's ownership across banks or the counts of the order bounds. The bank leaves a source's wake gate (`behind`) low for the first of a quota order whose MSHRs go to an older waiter, which the specification leaves open; that source may then retry at D and be refused again, which costs arbitration slots but no order |
| Longest test | `top_alloc_epochs` took 911 s of wall clock against the runner's limit of 1,200 s per test in a CI run on the shared machine. It now runs in CI only in the coverage run, where Verilator took 620 s of wall clock and 485 s of CPU at two jobs on the shared machine (`make coverage-run`), and the runner's limit is the same there |
| Unknown values at the top level | the simulator's build of the top-level harness is two-state, like Verilator's: an unreset register or undriven net reads as 0 there, and the checkers' `$isunknown` assertions cannot fire. Unknown values are checked by the unit testbenches, which run four-state, and by the netlist test of `make pnr`, which is outside CI (test plan, section Simulators) |
| Release stress coverage | `top_release_mix` and its forms mix every feature under the scoreboard, but the events that lose data by the specification (invalidation, uncorrectable errors, failed downstream writes) are kept on lines that no port writes, so write-back errors of dirty victims under traffic are not exercised, error counts are checked only as nonzero, and the short forms in CI end before the first epoch end of the allocation engine, whose reallocation under this traffic runs only in `make test-long` |
| Scrub correction | one patrol leaves some correctable data errors in the array although it logs them, when many ways of one set hold one: 4 of 16 in `top_scrub_every_way`, and one word in `top_release_mix_kept_3` (seed 1001 of the seed sweep). The specification has the scrubber correct them (test plan, section Known failures) |
| Occupancy after an uncorrectable tag entry | OCC follows the stored owner of the dropped entry, as the specification states, so it can differ from the lines held until reset |
| Monitor directory at 128 rows | builds whose slice has 128 rows use 256-row macros, half of each unused, because the kit has no 128-row two-port macro |
| Reset of one cycle | `top_reset_one_cycle_engines_b2s4` fails: with `rst_n` low for a single cycle while a preload runs, the lock engine's bound checker `busy_falls_on_completion` fails in the next cycle. The interface specification (section Reset) sets no shortest reset, and resets of 2 to 12 cycles in the same states pass. A harness built without the bound checkers passes all six resets of one cycle, so the checker or the specification must change (test plan, section Known failures) |
| Allocation tie rule | the rule that ties between extents go to the smaller one cannot be told apart from the other choice by any way count seen in 2 million random snapshots of the reference model, so no test can fail on it |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design (`sbk_llc.f`), SRAM macro models (`sbk_macros_sim.f`), bound checkers (`sbk_sva.f`), lint waivers |
| `rtl/common/` | packages, interfaces, SECDED codecs, RAM wrappers, FIFO |
| `rtl/port/`, `rtl/bank/`, `rtl/evict/`, `rtl/regs/`, `rtl/umon/`, `rtl/alloc/`, `rtl/engine/`, `rtl/top/` | the units and the top level `sbk_llc` |
| `rtl/macros/` | simulation models of the IHP SG13G2 SRAM macros that the wrappers use |
| `rtl/checkers/` | checker modules with concurrent assertions, and their bind files |
| `dv/` | testbenches, reference model, formal harnesses, protocol models, test runner and mutants; see [dv/README.rst](dv/README.rst) |
| `doc/` | specification, architecture, design review, test plan, protocol models, and `check_refs.py`, which checks that the files, tests, targets and sections named in the documents exist |
| `sw/` | register table, its generator, the generated C header and the check against the specification |
| `syn/` | constraints, the stage list of the synthesis reports, the register census and the layout configuration, unit wrappers and summary (`syn/layout/`) |
| `tools/` | tool commands and versions |
