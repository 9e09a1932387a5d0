# Sabik-LLC

Sabik-LLC is a 1 MiB, 16-way, four-bank, write-back and write-allocate last-level cache for a
quad-core flight computer, written in synthesizable SystemVerilog for IHP SG13G2 at 96 MHz on one
clock. It is a memory-side cache with 64-byte lines and a 40-bit physical address. Five AXI4 slave
ports (four cores and one I/O port) feed four banks, one AXI4 master goes to the memory controller,
and an APB4 port holds the configuration. Ways are divided among 16 partitions by way masks.

The last release is 1.0.1. Its RTL and constraints are those of commit aea0571. It changes
release 1.0 in these points:

- The patrol's data correction is fixed, so every correctable word that a scrub request finds is
  rewritten (design review, DR-21). Port reads may hold only one of a bank's two correction slots,
  and a scrub request waits for the other instead of skipping its correction.
- A write whose strobes are all clear is a write at the fill pass as everywhere else: its line is
  installed dirty, and a fill pass that installs nothing sends it downstream and answers it on its
  B. Before, such a write was installed clean, or never answered when its fill bypassed
  allocation.
- The constraints hold every unit output to change no earlier than 0.2 ns after the edge, the
  minimum delay that every unit input is credited, and give the reset sweep's ready flag a share
  for the AND that joins the banks' and directory slices' flags.

The stride prefetcher throttled per partition (specification, section Prefetching; design review,
DR-22 to DR-25) is in the RTL of this release, built and tested at unit and top level, and reset
leaves it off. It is laid out as a unit of its own, and its changes to the bank, the front end and
the register block are laid out with those units. It is not yet a released feature. It becomes
release 1.1 after proofs with the prefetch source, the protocol model, planted faults of its
changed lines and its cover points.

The main branch after release 1.0.1 places every module of the RTL in a laid-out unit. The front
end's shared logic (bank arbiters, response router, exclusive monitor, the pick of the ports'
partition errors and the AND of the banks' and directory slices' sweep flags) is one module,
`sbk_frontend_shared`, and the register block clamps PF_LEVEL into the PF_CFG range itself, so the
prefetcher sends its level registers as they are.

The protocol model figures below are those of release 1.0, whose models the changes do not touch.

```
 s0..s3 (cores)   s4 (I/O)                 APB4
      | AXI4 128     | AXI4 128              |
 +----v--------------v---------+   +---------v---------+   irq_err
 |  sbk_frontend               |   | sbk_regs sbk_perf |-- irq_epoch
 |  5 x sbk_port (split, WCOL, |   | sbk_mask          |   irq_done
 |  RRB, R/B order), sbk_xmon, |   +--+-----------+----+
 |  4 x sbk_bank_arb (WRR)     |      | commands  | masks, quotas, weights
 |  and beside it sbk_pf       |      |           |
 |  (stream tables, throttle,  |      |           |
 |  a prefetch queue per bank) |      |           |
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
[sw/sbk_llc_regs.h](sw/sbk_llc_regs.h), generated with `sw/gen_regs.py` from `sw/registers.csv`,
which also generates the register package and which the register map of the specification
includes as its table. `make lint` checks that the header and the package match a fresh run of the
generator.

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
| Patrol scrubber, correcting every error it finds | built, tested |
| Occupancy, hit, miss and write-back counters per partition | built, tested |
| Stride prefetcher: per-port stream tables trained on the queue pushes, catch-up and page takeover, a prefetch queue per bank below every other source, allocation only into free miss entries above a reserve and a per-partition limit, prefetched flags, per-partition levels moved by a throttle at epoch ends, PF_* registers | built, tested, laid out as a unit of its own, its limits not proved (release 1.1) |
| Build parameters: 1 to 4 banks, 4 to 16 ways, 4 to 256 sets per bank, 4 to 16 MSHRs per bank, 16 to 64 sampled sets, 8 to 16 partitions, 4 to 8 prefetch stream entries per port | built, tested at the extremes and at the proof build (2 banks, 4 ways, 4 sets) |

Per-partition bandwidth regulators on the downstream port, power-down of unallocated ways, stashing
of I/O writes and a snoop filter for the core L1s are not part of this block.

## Builds tested

Every build parameter is tested at both ends of its range. The default build holds every upper end
but that of the sampled sets (in `max`), and the `min` build every lower end but those of the ways
and of the sets per bank (4 each, in `b2s4`).

| Build | Parameters (the rest at their defaults) | Top-level tests of `make test` | Other runs |
| --- | --- | --- | --- |
| `default` | 4 banks, 16 ways, 256 sets per bank, 16 MSHRs per bank, 32 sampled sets, 16 partitions, 8 stream entries | 119 | 7 long forms, coverage in CI, lint, synthesis lint, `make synth` |
| `m4` | 4 MSHRs per bank | 10 | |
| `p8` | 8 partitions | 3 | 1 long form |
| `min` | 1 bank, 8 ways, 4 MSHRs per bank, 16 sampled sets, 8 partitions, 4 stream entries | 21 | 2 long forms, coverage in CI, lint |
| `max` | 64 sampled sets | 2 | 1 long form, lint with every other parameter at its maximum |
| `b2s4` | 2 banks, 4 ways, 4 sets per bank, 4 MSHRs per bank, 16 sampled sets, 8 partitions, 4 stream entries (the proof build) | 53 | 4 long forms, every proof of `make formal`, lint, synthesis lint |
| `umon_b1`, `umon_s16` | 1 bank and 64 sampled sets, or 8 ways and 16 sampled sets | none | 1 long form each, outside CI |

`make test` also holds the reference model's own test and 171 unit tests, which run their units at builds of their own:
the bank at 8 ways and 4 MSHRs as well as at its default, the allocation engine at 4, 8 and 16 ways
with 8 or 16 partitions, the engines at the minima, at 2 banks of 12 ways and 12 partitions and at
the proof build, the monitor slice at every bank and sampled-set count, and the register block at
the minima. Lint adds three mixed builds of the top level (1 bank at every upper end, 4 banks at
every lower end, and 2 banks of 12 ways, 8 MSHRs, 32 sampled sets and 12 partitions). The long forms
are listed in the test plan (section Long forms).

## Place and route

The block synthesizes to about 1.43 million cells (`make synth`), far past 40,000, so `make pnr`
lays it out unit by unit rather than whole, from one configuration (`syn/layout/config.mk`) and the
block's own constraints (`syn/sbk_llc.sdc`), and then proves each routed netlist equal to its RTL.
Every module of the RTL lies in one of the 11 units below. The top level `sbk_llc` and the front
end's `sbk_frontend` hold only the wiring between them. Each unit but the directory slice is laid
out from a flat wrapper in `syn/layout/`.

| Unit | What is laid out | Build |
| --- | --- | --- |
| `regs` | register block with the prefetch registers, performance counters and mask table | default |
| `alloc` | allocation engine | default |
| `umon_ctr` | monitor counters and epoch timer | default |
| `engines` | lock, maintenance and scrub engines and the four engine queues | default |
| `umon_atd` | the monitor directory slice of bank 0 | default |
| `frontend` | `sbk_frontend_shared`: bank arbiters, response router, exclusive monitor, pick of the ports' partition errors, AND of the sweep flags | default |
| `port` | port 0 of the five | default |
| `wbuf` | write buffer multiplexer, from the slots of every port to the four banks, with no register | default |
| `evict` | eviction buffer and downstream master | default |
| `bank` | bank 0 of the four | reduced: 16 ways, 16 miss entries and 16 partitions, at 8 sets instead of 256 |
| `pf` | prefetcher: stream tables, candidate buffers, bank queues and throttle | default |

Identical copies (the five ports, the four banks and their directory slices) are laid out once. The
bank is the only unit at a reduced size. Eight sets is the fewest at which its tag array, like its
data array, is built from SRAM macros rather than flops, so that the layout holds the macros and
their timing. A bank at 256 sets was not tried. The write buffer multiplexer's die is set by its
25,369 ports, not by its cells.

The constraints give a port between two units half of the cycle on each side, or another split
where a path needs one, and each unit counts its port delays from the clock at one of its own
registers, so that units laid out apart meet together. Where a path crosses three units in one
cycle, the cycle is split in three. In the write buffer read the bank and the ports drive by 0.2 of
the cycle, the multiplexer passes the line on by 0.8 and the bank captures it in the last 0.2. The
banks and directory slices drive their sweep flags by 0.15, the front end's AND of them leaves by
0.25 and the units that wait for it have the last 0.75. A port's partition error request leaves by
0.2, the front end's event by 0.45, and the register block has the last 0.55. For hold, every unit
input is credited 0.2 ns after the edge and every unit output is held to that same 0.2 ns. `make
elab` checks every layout wrapper for an input without a driver, which synthesis would take as a
constant. The paths between units are covered only by those budgets (test plan, section Layout).
The synthesized netlist of the whole block at its smallest build is then simulated by one top-level
test from unknown register contents.

Synthesis of the whole block, in `make synth` and for the netlist of that test, uses the layout
estimate of the whole block's die. The synthesis timing report loads every net of the block with
about 5.1 fF of wire for each reader, so this estimate counts 6 fF, sizes every buffer tree for the
netlist instead of leaving it to placement, and aims at 0.8 of the period (Tools, in tools/, section Make variables). Synthesis of a unit uses the
estimate of its own small die. A unit's synthesis timing report before repair is printed and not
counted, because layout repairs with real wires. `make pnr` fails when a unit fails, when the
summary cannot read a figure, or when the top-level synthesis misses timing. On a clean clone at
sources bcbd9aa `make pnr` passed: it ran the 11 units one at a time with 3 cores each, on six of
the eight cores beside a two-core CI run, and took 39 minutes 31 seconds.

## Running

```
make lint test elab coverage formal mutants
```

These are the checks that `.ci/run` runs after installing what it needs, with the job count taken from the machine's cores, coverage limited to the default and minimum builds, and the planted faults of every unit in one run. All checks start together: `make test`, the coverage runs and the planted faults share one job slot per core, lint and synthesis lint run beside them, and the proofs and the coverage builds run beside them at a lower priority. The log gives the wall clock and the CPU seconds (user and system) of every step and of the whole run. The harness builds share their objects through a compiler cache (Debian's `ccache`, kept in `build/ccache`), since only one file of the harness reads the build's parameters. The coverage runs of the default and minimum builds are also the CI runs of nine long monitor, allocation, release stress and reset tests, whose runs in the simulator are left to `make test-long` (test plan, section Long forms).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build, the parameter extremes, three mixed builds and the proof build, and on the shared leaves |
| `make test` | every self-checking test but the long forms, ending with `N passed, N failed` |
| `make durations` | copies the test durations of the last `make test` to `dv/test_durations.txt`, which orders the next runs longest first |
| `make test-long` | the long forms of the monitor, allocation, release stress and reset tests, outside CI (test plan, section Long forms) |
| `make elab` | synthesis lint of the default and proof builds and of every layout wrapper: no unintended latch, combinational loop, undriven or multiply driven net |
| `make coverage` | Verilator line, branch and cover-point coverage of the top-level tests, against the 90% target and the test plan's list of unreached points |
| `make formal` | SymbiYosys proofs of the invariants at the proof build (`make formal-full` for the longer runs, `make formal-bugs` for the deliberate test bugs of each proof) |
| `make mutants` | planted faults against their tests (`UNIT=name` for one unit) |
| `make synth` | synthesis of the default build at the slow corner with the whole block's layout estimate, reports in `build/synth/`, failing when its timing report misses the clock (outside CI) |
| `make census` | register bits and macros of the synthesized netlist by unit (outside CI) |
| `make pnr` | synthesis, layout at both corners and equivalence of each unit, then synthesis of the top level at its smallest build and the netlist test, failing when a unit fails or the top-level synthesis misses the clock (`UNIT=name` for one unit, outside CI) |
| `make model` | the protocol models, outside CI (installs Debian's `rumur` when it is missing) |
| `make model-cex-faults` | each counterexample test on a copy of the design with a fault of its trace, outside CI |

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Measured results

In `.ci/run` on a clean clone of the main branch at 5063407, every check passed: lint, the 307 tests of `make test` that CI runs in the simulator, the 178 runs of the coverage step (which give the only CI result of most default and min top-level tests), the synthesis lint of the top and of every layout wrapper, every proof of `make formal` and the planted faults of every unit (61 rows, 59 killed and 2 waived). It took 1,717 s and 10,981 s of CPU (10,734 s user, 247 s system) on the 8-core machine, and pinned to two cores (`taskset -c 0,1`, clean clone at bcbd9aa, whose code is that of 5063407) it passed in 4,491 s with 8,849 s of CPU (Known issues, row CI time). `make synth` and the netlist test come from sources 5063407 and `make pnr` from a clean clone at bcbd9aa, and the other rows keep the sources they name. Sources 88e23c1 then put the two copies of the PF_LEVEL range clamp, in the prefetcher's throttle and in the register block, into one package function (`pf_in_range`). On clean clones at 88e23c1 `.ci/run` passed (485 passed, 0 failed, 1,720 s, 9,941 s of CPU beside the two layouts below), `make synth` gave the same netlist figures and +0.553 ns, the netlist test passed with the same figures, and `make pnr UNIT="pf regs"` gave the same figure in every column for both units. The other nine units, whose RTL 88e23c1 does not change, were not laid out again. The commits after 88e23c1 change documents only.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to first R beat | at most 8 cycles | 8 cycles | `make test` (`top_perf_hit_latency`) |
| Hit bandwidth, five ports, random 64-byte reads of resident lines | at least 3.2 beats per cycle | 5.0 beats per cycle | `make test` (`top_perf_hit_bw`) |
| Miss bandwidth, one port streaming misses, memory latency 60 cycles, each line's four beats back to back, downstream always ready | downstream R busy at least 90% | 100% | `make test` (`top_dr9_miss_bandwidth`) |
| Miss bandwidth at 4 MSHRs per bank, same memory | reported | 87.7% | `make test` (`top_dr9_miss_bandwidth_m4`) |
| Isolation, disjoint masks, four partitions streaming | zero extra misses | 0 | `make test` (`top_isolation`) |
| Isolation with the monitors running, automatic allocation off | zero extra misses | 0 over two epochs | `make test-long` (`top_isolation_umon`), and in CI the coverage run |
| Reallocation stall, same hit traffic on five ports with and without an epoch reallocation | zero stall cycles | 0 (identical handshake traces over 8,000 cycles) | `make test-long` (`top_perf_realloc_stall`), and in CI the coverage run |
| Allocation engine run | well inside the shortest epoch (65,536 cycles) | 317 cycles for the longest case built | `make test` (`alloc_smoke`) |
| Clock, slow corner, synthesis timing report | 96 MHz (10.417 ns) | met: worst slack +0.553 ns at the default build (the exclusive monitor's entries into its answer register, 38 cells), every stage of the report at +0.553 ns or more; +0.476 ns at the smallest build | `make synth` and `make pnr` (`pnr-top-synth`), sources 5063407 |
| Clock, slow corner, layout estimate of synthesis | 96 MHz | met with 0.58 ns to spare at the default build and 2.10 ns at the smallest build. Against its own aim of 0.8 of the period the default build misses by 1.499 ns (a bank's miss entry state into the exclusive monitor's answer register) and the smallest build meets it by 0.021 ns | `make synth` and `make pnr` (`pnr-top-synth`), sources 5063407 |
| Layout by unit, slow and fast corners, setup and hold | no negative slack, every net routed, no DRC violation | met by each of the 11 units, with port delays counted from each unit's own clock (table below) | `make pnr`, sources bcbd9aa |
| Equivalence of each routed unit with its RTL | proved | proved (exit 0) for every unit, in strict mode for the register block, directory slice, counter block, write buffer multiplexer, eviction buffer and prefetcher and in replace mode for the others (see Known issues) | `make pnr`, sources bcbd9aa |
| Netlist test of the top level, smallest build | one top-level test passes, every control output known from reset | passed in 188 cycles from unknown register contents (533,101 cells, 84,800 registers, 119 macros) | `make pnr` (`pnr-top-synth`, `pnr-top-sim`), sources 5063407 |
| Line and branch coverage of the design, default and minimum builds | at least 90% each | 99.2% of lines, 98.8% of branches | `make coverage` (`.ci/run` at 5063407) |
| Cover points of the test plan | every point reached or listed with its reason | 186 of 194 reached, 8 listed in the test plan as not reached | `make coverage` (`.ci/run` at 5063407) |
| Long forms of the monitor, allocation, release stress and reset tests | pass | 17 passed, 0 failed, in 1,304 s at six jobs | `make test-long`, sources a2b393c |
| Proofs at 2 banks, 4 ways, 4 sets | the four invariants, and progress within a bound | victim choice proved unbounded; invariants 1 to 3 and every word of invariant 4 without counterexample to depths 7 to 9 (words 1 to 7 at depth 7 in CI, at depth 9 in `make formal-full`); the bank's answers in issue order to depth 8; one port answers every burst within its bound to depth 14 with a bank model; a bank's wait orders for MSHRs, quota units and eviction buffer entries, and the arbiter's grant within the other sources' weights, proved unbounded with abstract frees (`fair.alloc`, `fair.eb`, `fair.arb`), with at most 5 units given to other sources while a source waits for an MSHR or a quota unit, the order bound of the specification, which rests on `fair.fill` proving that fill passes take no MSHR; every proof's deliberate test bug caught; `make formal-full` bounds the pipeline at depth 8 and the port at depth 9 (see Known issues) | `make formal` (`.ci/run` at 7420047), `make formal-full`, `make formal-bugs` |
| Progress bound at the top level, every top-level simulation | every accepted burst answered within the bound of the specification (section Fairness and progress), with no assumption on who wins the arbitration | never exceeded in the runs of `make test`; the bound is loose: 2,161,484 cycles for a burst of one line alone at the default build with weights of 1 and a 60-cycle memory | `make test` (`sbk_progress_sva`) |
| Protocol models, message and pipeline, two sizes each | no error or deadlock | none found: message model 3,126,446 states (wide copy 2,141,599), pipeline model 4,108,754 states (wide copy 3,581,502), 996 s of CPU for all four with their generation and compilation | `make model MODEL_TIMEOUT=1800`, sources cbc3a4e (see Known issues) |
| Size, default build | | 1.43 million cells (1,425,377, of them 188,161 registers and 339 SRAM macros), 71.1 mm2 of which 50.4 mm2 macros | `make synth`, sources 5063407 |

Prefetcher figures, from its tests at the default build (and `m4` for the limits) on the sources
of this change, which are not yet a release:

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Stream coverage, one port reading a stream of lines over 8 pages, 60-cycle memory, level 4 | at least 90% of demand reads after the first 8 hit a prefetched line or merge into a prefetch | stride 1: 92.3%, stride -1: 92.3%, stride 3: 95.4% of reads whose line a prefetch fetched first, seen at the pins; 0% with prefetching off | `make test` (`top_pf_stream`, `top_pf_stream_down`, `top_pf_stream_stride3`) |
| Throttle, EPOCH_LEN 65,536 | one level per epoch up under a used stream, down under random traffic | up 1, 2, 3, 4 from 0; down 3, 2, 1, 1 to MIN 1, each the reference model's step | `make test` (`top_pf_throttle_rise`) |
| Prefetch limits at 4 MSHRs per bank | never past PF_RESERVE or PF_CFG.MSHR_MAX | at most 2 prefetch fills of one partition in a bank at MSHR_MAX 2, at most 3 in a bank at RESERVE 1 | `make test` (`top_pf_limits_m4`) |
| Hit latency, every partition prefetching at level 4 | at most 8 cycles | 8 cycles | `make test` (`top_pf_perf_hit_latency`) |
| Hit bandwidth, every partition prefetching at level 4 | at least 3.2 beats per cycle | 5.0 beats per cycle | `make test` (`top_pf_perf_hit_bw`) |
| Miss bandwidth with prefetching at level 4, memory latency 60 cycles, each line's four beats back to back, downstream always ready | downstream R busy at least 90% | 100% | `make test` (`top_pf_perf_miss_bw`) |
| Isolation, four other partitions streaming and prefetching at level 4 | zero extra misses | 0 | `make test` (`top_pf_perf_isolation`) |
| Reallocation stall with prefetching | zero stall cycles | not measured (Known issues) | |

Layout of each unit by one `make pnr` on a clean clone at sources bcbd9aa, which passed as a whole (slack in ns at 96 MHz; an earlier run on f4296af, with the same unit sources, gave the same figures):

| Unit | Build | Slow setup | Slow hold | Fast setup | Fast hold | Cells | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `regs` | default | +0.020 | +0.387 | +0.675 | +0.181 | 37,110 | strict |
| `alloc` | default | +1.070 | +0.463 | +1.789 | +0.180 | 88,034 | replace |
| `umon_ctr` | default | +0.121 | +0.394 | +1.567 | +0.180 | 52,159 | strict |
| `engines` | default | +0.044 | +0.357 | +1.356 | +0.182 | 21,221 | replace |
| `umon_atd` | default | +0.165 | +0.198 | +0.804 | +0.118 | 9,461 | strict |
| `frontend` | default | +0.129 | +0.310 | +0.508 | +0.103 | 54,201 | replace |
| `port` | default | +0.085 | +0.417 | +1.086 | +0.153 | 80,681 | replace |
| `wbuf` | default | +0.920 | +0.550 | +3.876 | +0.199 | 124,047 | strict |
| `evict` | default | +0.271 | +0.531 | +1.169 | +0.129 | 82,800 | strict |
| `bank` | 16 ways, 8 sets, 16 MSHRs | +0.058 | +0.219 | +0.457 | +0.111 | 244,407 | replace |
| `pf` | default | +0.344 | +0.384 | +1.600 | +0.183 | 96,033 | strict |

Every unit has every net routed and no router DRC violation, and every line of the layout summary
ends in pass. `make pnr` as a whole failed (exit 2), because the top-level synthesis of the
smallest build missed the clock in its timing report (see Known issues).

## Known issues

Each line is a missed target, a failing check, a check not yet run or a known weakness.
No test of `make test` is known to fail. No data corruption or hang is known.

| Item | State and reason |
| --- | --- |
| Clock at the top level | `make synth` meets its timing report by 0.553 ns at the default build and `make pnr-top-synth` by 0.476 ns at the smallest (sources 5063407). That report loads every net with about 5.1 fF of wire for each reader and times ideal clocks, and the synthesis that meets it counts 6 fF and aims at 0.8 of the period, which gave 20.73 mm2 of standard cells against 20.23 mm2 for the release sources under the estimate of a small die. The margin moves by a few tenths of a nanosecond between sources that change other paths: on f4296af, with 5 fF and trees left to placement, the same report missed by 0.265 ns. No layout of the whole block was run, so the figure that decides the clock at the top level is not measured |
| Layout | Every unit is laid out alone with its port delays counted from the clock at one of its own registers, so that both ends of a boundary refer to the same edge (test plan, section Layout), and each of the 11 units meets every criterion on sources bcbd9aa. The paths between units are covered only by the unit budgets of the constraints, and the same-cycle crossings are listed in the microarchitecture manual, section Same-cycle crossings. Holding every unit output 0.2 ns after the edge makes the layout pad outputs whose paths are short, and that padding sits on the setup paths of several outputs. The register block meets setup at the slow corner by +0.020 ns, from `paddr` to `umon_read_slot`, a path of which 0.55 ns are three cells inserted by hold repair. The engines meet by +0.044 ns, the bank by +0.058 ns and the port by +0.085 ns. The write buffer read's ports of the port and the bank meet by +0.283 and +0.295 ns, and most of those paths are hold padding. The bank is laid out at 8 sets, and its `req_ready` output, which the layout's crossing report does not list, was not timed on these sources. No layout of the whole block was run |
| Equivalence mode | the equivalence checker proves the routed netlists of the register block, the monitor directory slice, the counter block, the write buffer multiplexer (which holds no register), the eviction buffer and the prefetcher in its strict mode, in which every register of the RTL pairs with one of the netlist, since their synthesis removes and merges no register bit (`EQUIV_STRICT_TOPS` in tools/). The allocation engine, the engines, the front end, the port and the bank still hold registers that synthesis finds constant or merges (for example the engine queues' full request records, the arbiter's weight copies, the port's partition error records at builds where they cannot fire, and the bank's set bits above its 8 laid-out sets), so they run in replace mode, in which every power-up of the netlist must act as one of the RTL. The test plan (section Layout) lists each remaining group with its reason |
| Unit synthesis before repair | the synthesis timing report of 8 of the 11 units misses the clock before repair (regs -0.741 ns, alloc -0.467, engines -0.673, frontend -0.147, port -0.638, evict -0.473, bank -1.431, pf -1.608, `make pnr`, sources f4296af and bcbd9aa). `make pnr` prints these and does not count them, because layout repairs with real wires, and each of those units meets every criterion after layout |
| Partition error crossing at the port | the port is laid out at 16 partitions, where every AxUSER value names a built partition and no partition error can arise, so its `err_valid` and `err_line` are constants and the layout does not check the port's side of the 0.2 share. By reasoning that path is an OR of two registers and a 2:1 select. At the same 16 partitions the front end's `err_start` register is not built either, so the front end's layout times the pick without it |
| Write buffer multiplexer's die | the multiplexer's die (3,400 um square, 11.6 mm2) is set by its 25,369 pins and holds 1.21 mm2 of cells, which would fit in a die of about 1,500 um, so its wires say little about its wires in the block |
| Block ports in unit runs | the block's own ports (AXI, APB, interrupts) carry no reference pin in a unit's run and count from the clock port, while unit ports count from the clock pin of one of the unit's registers. A path from a block port to a unit port, such as the register block's worst path from `paddr` to `umon_read_slot` (+0.020 ns), therefore gains the unit's own clock tree delay (0.67 ns in that run), which differs from the delay of the block's tree |
| PF_LEVEL clamp | the clamp of PF_LEVEL into the PF_CFG range in the register block (`sbk_regs_pf`) is checked by the register bench against its own model (`regs_prefetch`), but no planted fault covers its lines and no assertion checks it |
| Formal proofs | `make formal` proves the victim choice unbounded (abc pdr) and checks the rest by bounded runs from reset or from any array contents: the bank pipeline to depth 7 (one copy per line, installs only into unlocked ways of the mask, relocations included), the bank's answers in issue order to depth 8, one port with a bank model to depth 8 (one response per transaction in order within its ID) and to depth 14 for progress, and the data unit for every word of one row (word 0 to depth 9, words 1 to 7 to depth 7 in CI, all eight to depth 9 in `make formal-full`; no error injected after the first write). `make formal-full` runs the pipeline to depth 8 and the port to depth 9, one step deeper than CI, as bounded runs that pass: the unbounded pipeline proof left 9 of its 17 assertions undecided under abc pdr after 5,693 s and was dropped, the pipeline was not tried at depth 9, and the port proof reached neither depth 12 nor, under abc bmc3, step 9 in 6 minutes. At depth 8 the pipeline proof needs one more assumption than in CI (a fill pass leaving D never hits its line, which the bank checker asserts), because the free array start otherwise gives a counterexample in step 7 that the design cannot reach. The port and data proofs cut their pure data paths (the write buffer, the R line register, the other words' encoders and every decoder, whose function `data.codec` proves), `fair.arb` assumes the arbiter's search order, which `fair.arb_order` proves apart, and `fair.alloc` assumes that a fill pass takes no MSHR, which `fair.fill` proves apart; each cut counts the signals it names, so a renamed signal fails the proof. `make formal-full` and `make formal-bugs` were not rerun on the release sources; the deliberate test bugs of the four wait order and arbiter proofs were (test plan, Formal proofs). The top level and a whole bank from reset did not fit the solver's time |
| CI time | CI must finish within its limit of 120 minutes, on a machine that may have two cores. The targets are at most 7,000 s of CPU for one `.ci/run` on the 8-core machine and at most 75 minutes for `.ci/run` pinned to two cores. On the last runs the CPU target is missed and the two-core target met by 9 seconds: 10,981 s of CPU and 1,717 s of wall clock on 8 cores (sources 5063407), and 4,491 s (74 minutes 51 seconds, 8,849 s of CPU) pinned to two cores with `taskset -c 0,1 bash .ci/run` (sources bcbd9aa), while `make pnr` ran on the other six cores for its first 40 minutes. On release 1.0.1 the same runs took 6,636 s of CPU and 4,387 s. `top_random` and `top_reset_traffic` run alone took the same CPU on the release sources and on 5063407 (38.1 and 38.7 s, 39.9 and 40.5 s), while in the 8-core run `top_random` took 79.4 s, so the rise is the machine's under the run's own eight jobs, but it was not measured again on an idle machine. A slower machine or more tests would pass 75 minutes on two cores, though not 120. The log gives the CPU seconds of every step and of the whole run, and the test plan (section CI time) gives the cost of each step |
| Coverage of other builds | `make coverage` in CI takes the default and minimum builds only, because each coverage build takes minutes of compiling. The m4, p8, max, b2s4 and monitor builds were not run with coverage, and the unit testbenches record none |
| Unreachable arbiter cover points | a port weight of 0 is turned into 1 by the register block, so the arbiter's branch for a weight of 0 and its six cover points cannot be reached at the top level |
| Miss bandwidth at 4 MSHRs per bank | downstream R is busy 87.7% of cycles, because the fill pass offer and the wake levels are registered for timing. The target is the default build's, which stays at 100% |
| Protocol models on a loaded machine | `make model` stops a checker at 300 s of wall clock. On the release sources at a load average of about 30 on 8 cores it stopped the message model at that limit, and with the limit raised (`MODEL_TIMEOUT=1800`) the four checkers took 1,058, 638, 1,000 and 314 s of wall clock but 996 s of CPU in all, generation and compilation included. On an idle machine each takes well under five minutes, but that was not measured on these sources |
| Counterexample tests against faulted designs | On sources 4232301, whose RTL is that of the release, `top_model_cex_1`, `top_model_cex_14`, `top_model_cex_16` and `top_model_cex_17` pass on a copy of the design that carries the fault of their trace (18 of the 22 fail). `top_victim_register_rush` and `top_partial_write_pairs` catch the faults of `top_model_cex_1` and `top_model_cex_16` (rows 25 and 26 of the fault table), first through bound checkers and, in copies built without assertions, through their own checks. `top_model_cex_21` catches the fault of `top_model_cex_14` (row 28). No test is shown to catch the quota wake fault of `top_model_cex_17` (`make model-cex-faults`, Protocol models, section Counterexample tests against faulted designs) |
| Model order at small builds | the reference model installs the misses of a burst that need a fill after the burst's last line request, unless a test holds the installs until the fills it has timed (`top_fill_same_set` does, at the default and b2s4 builds) |
| Proof build in simulation | tests written for 256 sets carry their set index bits above SETS_PER_BANK into the tag |
| Progress bound | the bound of the specification (section Fairness and progress) is sound but loose, because it multiplies worst cases that the hardware overlaps (2,161,484 cycles for one line at the default build, against longest waits of 660 cycles (default build) and 944 cycles (4 MSHRs per bank) that `top_progress_starvation` measures for the starved port). The composition of the proved parts (wait orders, arbiter, one port) into the cycle bound, and the buffer's ownership across banks, are checked in simulation only. A COMMIT of masks or quotas while a request waits adds a stated amount to its bound. The bank bench checks every decision at D against its own model of the wait order, exactly where the order is fixed and as bounds where the specification leaves a cycle open (test plan, section Bank); it does not check the buffer's ownership across banks or the counts of the order bounds. The bank leaves a source's wake gate (`behind`) low for the first of a quota order whose MSHRs go to an older waiter, which the specification leaves open; that source may then retry at D and be refused again, which costs arbitration slots but no order |
| Longest test | `top_alloc_epochs` runs in CI only in the coverage run, where it took 344 s of wall clock in the run at 7420047. In the simulator it took 756 s in `make test-long` on the idle machine at a2b393c, against the runner's limit of 1,200 s per test, and it reached that limit in an earlier `make test-long` at a load average of about 30 |
| Unknown values at the top level | the simulator's build of the top-level harness is two-state, like Verilator's: an unreset register or undriven net reads as 0 there, and the checkers' `$isunknown` assertions cannot fire. Unknown values are checked by the unit testbenches, which run four-state, and by the netlist test of `make pnr`, which is outside CI (test plan, section Simulators) |
| Release stress coverage | `top_release_mix` and its forms mix every feature under the scoreboard, but keep the events that lose data by the specification (invalidation, uncorrectable errors, failed downstream writes) on lines that no port writes and check error counts only as nonzero, and the short forms in CI end before the first epoch end of the allocation engine, whose reallocation under this traffic runs in the long forms. Failed write-backs of dirty lines that ports wrote are covered by `top_wb_error_traffic` and `top_wb_error_forward` and their forms, which check the error log, counts, interrupt and later reads exactly. Under traffic no port touches a line while its failed write-back is in flight, so a miss forwarded from a failed entry is checked only in model order, and those tests do not check HIT and MISS |
| Patrol rate at short intervals | a scrub request of a valid way holds the bank's correction slot for the patrol from D to E, and until its correction pass is performed when it found a correctable word, and the bank refuses the next scrub request meanwhile (microarchitecture manual, section ECC). In `bank_scrub_slots` a patrol of 16 valid ways of one set, sent back to back with the ports idle, was accepted over 91 cycles with no error in the set and over 151 cycles with a single error in every way. The specification (section Scrubbing) therefore gives a patrol over valid lines at SCRUB_INTERVAL below 8 up to 8 cycles a way with the ports idle, plus its correction passes, and `top_scrub_idle_b2s4` allows 1.25 times that. Lock and maintenance requests queued behind a refused scrub request wait with it, and the engine input's rate under a patrol at SCRUB_INTERVAL 1 was not measured |
| Prefetcher closure | the prefetcher's unit (`sbk_pf`) is laid out by `make pnr` beside the other units and meets every criterion (sources bcbd9aa), but its paths to and from the other units are timed only by the unit budgets of the constraints. Its proofs are limited to the pipeline harness with the prefetch request as a free input and the arbiter's fairness proof with the prefetch queue's valid free, and no proof covers the prefetch limits. The protocol model has no prefetch request. The planted faults cover `sbk_pf` (rows 54 to 61) but not the changed lines of the arbiter, port and register block, and no cover point names a prefetch level, drop reason or limit. Its register count is 7,377 bits against the plan's 6,000 (`make census`, sources 5063407) |
| Prefetch tests not yet run or written | the reallocation stall target has no form with prefetching; `top_pf_throttle_fall` and `top_pf_perf_progress` are long forms that passed once, under Verilator without coverage (test plan, section CI time), and were not run in the simulator; no prefetch test runs at the `min`, `p8` or `max` builds; no top-level test meets a prefetch with a lock release or with a correction pass started by a port read; the reference model predicts neither the victims of prefetch fills nor the LRU order with prefetching on, and only the hit-latency test runs in model order with prefetching on (test plan, section Prefetching at the top level) |
| Prefetch stream coverage margin | `top_pf_stream` measures 92.3% of demand reads covered against the 90% target. Lines 0 and 22 to 25 of every page are fetched by the demand itself, which the specification allows, so the margin is 2.3 points |
| Front-end bench | the front-end unit bench ties the prefetch queue off, so the arbiter's prefetch source is checked at the top level and in `fair.arb` only |
| Occupancy after an uncorrectable tag entry | OCC follows the stored owner of the dropped entry, as the specification states, so it can differ from the lines held until reset |
| Monitor directory at 128 rows | builds whose slice has 128 rows use 256-row macros, half of each unused, because the kit has no 128-row two-port macro |
| Allocation tie rule | the rule that ties between extents go to the smaller one cannot be told apart from the other choice by any way count seen in 2 million random snapshots of the reference model, so no test can fail on it |
| Rules without a test | no test writes LOCK_START, LOCK_END, MAINT_START, MAINT_END or SCRUB_INTERVAL while their engine runs, no test makes a preload that waited for a failing fill fail (it fetched the line itself in every case seen), and no top-level test runs a preload and maintenance of one line at once, a software COMMIT in the cycle of the allocation engine's commit, or exclusive accesses in several banks in one cycle (unit tests only) (test plan, section Meetings on one line at the top level) |

## Not run

- No layout of the whole block was run, and the bank was laid out at 8 sets, not at its 256 (section Place and route).
- `make synth`, `make census` and the netlist test of `make pnr` (`pnr-top-synth`, `pnr-top-sim`) are reported on sources 5063407, and the whole of `make pnr`, its unit layouts included, on sources bcbd9aa, whose RTL, constraints and layout settings are those of 5063407. Lint, `make test`, coverage, the proofs of `make formal` and the planted faults come from the CI runs at 5063407 and bcbd9aa, and `make test-long` from sources a2b393c, as section Measured results names them.
- `make coverage` covers the default and minimum builds only, and the unit testbenches record no coverage.
- `make formal-full` and `make formal-bugs` were not rerun on the sources of release 1.0, of release 1.0.1 or of the main branch after it. The deliberate test bugs of the wait order and arbiter proofs were, after their harness changed.
- `make model` was not rerun for release 1.0.1 or after it, whose changes the protocol models do not hold. On release 1.0 at its 300 s limit it stopped the message model on the loaded machine, and the complete run used `MODEL_TIMEOUT=1800` (section Known issues).
- No DRC or LVS run beyond the router's own check, no power analysis and no test of the block in a system were made.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design (`sbk_llc.f`), SRAM macro models (`sbk_macros_sim.f`), bound checkers (`sbk_sva.f`), lint waivers |
| `rtl/common/` | packages, interfaces, SECDED codecs, RAM wrappers, FIFO |
| `rtl/port/`, `rtl/bank/`, `rtl/evict/`, `rtl/regs/`, `rtl/umon/`, `rtl/alloc/`, `rtl/engine/`, `rtl/top/` | the units and the top level `sbk_llc` |
| `rtl/macros/` | simulation models of the IHP SG13G2 SRAM macros that the wrappers use |
| `rtl/checkers/` | checker modules with concurrent assertions, and their bind files |
| `dv/` | testbenches, reference model, formal harnesses, protocol models, test runner and mutants; see [dv/README.rst](dv/README.rst) |
| `doc/` | specification, architecture, design review, test plan and protocol models |
| `sw/` | register table, its generator, the generated C header and the check against the specification |
| `syn/` | constraints, the stage list of the synthesis reports, the register census and the layout configuration, unit wrappers and summary (`syn/layout/`) |
| `tools/` | tool commands and versions |
