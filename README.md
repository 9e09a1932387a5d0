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

## Features

| Feature | State |
| --- | --- |
| Five AXI4 slaves, INCR, WRAP and FIXED bursts, narrow and unaligned, per-ID ordering | built, tested |
| Exclusive monitor of 16 reservations | built, tested |
| Weighted round-robin per bank over the ports and the engine input | built, tested |
| Bank pipeline A T C D M E, true LRU, 8-cycle hit | built, tested |
| 4 to 16 MSHRs per bank with read and write merging and per-partition quotas | built, tested |
| 16-entry eviction buffer with forwarding, one AXI4 master, poison table | built, tested |
| Way masks with shadow registers and COMMIT, victim inside the mask, bypass | built, tested |
| SECDED on data words and tag entries, inline tag correction, data correction passes | built, tested |
| APB4 registers, error log, interrupts | built, tested |
| Utility monitors: 8 slots of sampled tag directories and stack-distance counters | built, tested |
| Allocation engine: marginal-utility search, pins, minima, one-cycle commit | built, tested |
| Lock and preload engine: preload with relocation, release, suspend | built, tested |
| Maintenance engine: clean, invalidate, clean-invalidate by range, set/way and partition | built, tested |
| Patrol scrubber | built, tested |
| Occupancy, hit, miss and write-back counters per partition | built, tested |

## Running

```
make lint test elab
```

This is the test command that `.ci/run` runs after installing what it needs.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the parameter extremes |
| `make test` | every self-checking test, ending with `N passed, N failed` |
| `make elab` | synthesis lint: no unintended latch, combinational loop, undriven or multiply driven net |
| `make synth` | synthesis of the default build at the slow corner, reports in `build/synth/` (outside CI) |
| `make model` | the protocol models, outside CI (installs Debian's `rumur` when it is missing) |
| `make model-cex-faults` | each counterexample test on a copy of the design with a fault of its trace, outside CI |
| `make mutants` | planted faults against their tests (`UNIT=name` for one unit) |
| `make coverage` | Verilator line and branch coverage of the top-level tests, against the 90% target (outside CI) |

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Measured results

All 257 tests of `make test` passed in `.ci/run` on a clean clone of the main branch, together with lint, the synthesis lint and every planted-fault share (557 s on 8 cores).

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to first R beat | at most 8 cycles | 8 cycles | `make test` (`top_perf_hit_latency`) |
| Hit bandwidth, five ports, random 64-byte reads of resident lines | at least 3.2 beats per cycle | 5.0 beats per cycle | `make test` (`top_perf_hit_bw`) |
| Miss bandwidth, one port streaming misses, memory latency 60 cycles | downstream R busy at least 90% | 100% | `make test` (`top_dr9_miss_bandwidth`) |
| Miss bandwidth at 4 MSHRs per bank | reported | 90.2% | `make test` (`top_dr9_miss_bandwidth_m4`) |
| Isolation, disjoint masks, four partitions streaming | zero extra misses | 0 | `make test` (`top_isolation`) |
| Isolation with the monitors running, automatic allocation off | zero extra misses | 0 over two epochs | `make test` (`top_isolation_umon`) |
| Reallocation stall, same hit traffic on five ports with and without an epoch reallocation | zero stall cycles | 0 (identical handshake traces over 8,000 cycles) | `make test` (`top_perf_realloc_stall`) |
| Allocation engine run | well inside the shortest epoch (65,536 cycles) | 302 cycles for the longest case built (301 for the specification's example) | `make test` (`alloc_smoke`) |
| Clock, slow corner | 96 MHz (10.4 ns) | not met: worst slack -4.37 ns in the synthesis timing report, +0.16 ns register to register and -0.30 ns from `rst_n` to the handshake outputs in its layout estimate | `make synth` |
| Line and branch coverage of the design, top-level tests of the default build | at least 90% each | 98.5% of lines, 97.7% of branches (line points only in procedural blocks) | `make coverage` |
| Protocol models, message and pipeline, two sizes each | no error or deadlock | none found, up to 4.1 million states per model (pipeline runs with `MODEL_TIMEOUT=1500`, see Known issues) | `make model` |
| Size, default build | | 1.21 million cells (167,349 registers, 335 SRAM macros), 67.9 mm2 of which 50.0 mm2 macros | `make synth` |

## Known issues

Each line is a missed target, a failing check, a check not yet run or a known weakness.
No test of `make test` is known to fail.

| Item | State and reason |
| --- | --- |
| Clock | 96 MHz is not met after two restructuring attempts, the second on the new units, the bank, the front end, the eviction buffer and the register block. In the synthesis timing report at the slow corner (wires estimated by fan-out, before repair) the worst slack is -4.37 ns, in the lock walker's range arithmetic behind the LOCK_START registers, and the front end into stage A, the response router into the read return buffer, the monitor counters, the allocation engine's way assignment and the eviction buffer's reservation logic lie between -2 and -4 ns (`make synth`, per-stage table in `build/synth/summary.txt`). The layout estimate of the same run meets the clock register to register (+0.16 ns) and misses it by 0.30 ns only from `rst_n` to the ready and valid outputs, which the specification holds at 0 in every cycle of reset, so that gate sits behind the reset buffer tree. Hold, the fast corner and layout were not run. |
| Formal proofs | the four invariants are not yet proved with SymbiYosys at 2 banks, 4 ways and 4 sets, because the set count is fixed at 256 in the package and the proofs need a smaller build of it; only the SECDED codes are proved (`secded_formal`) |
| Netlist simulation, place and route, equivalence of the whole block | not run. `make pnr` does not exist yet |
| Coverage in CI | `make coverage` passes its 90% target but is not yet part of `.ci/run`. None of the test plan's cover points is written as a cover property yet, so they are not counted, and continuous assignments and package functions carry no line points |
| Protocol models on a loaded machine | `make model` stops a checker at 300 s of wall clock. On the shared machine (load average about 35 on 8 cores) it stopped the unchanged message model after 2.45 million states, and the updated pipeline model needed 489 s wall (303 s of CPU on two threads) for 4,051,118 states at the committed size and 593 s (330 s of CPU) for 3,573,890 states at the wide size, so none of them was shown under five minutes there (Protocol models, section Results) |
| Counterexample tests against faulted designs | `top_model_cex_1` and `top_model_cex_16` pass on a copy of the design that carries the fault of their trace (victim register checked for data only, no set hold after a partial-word write), and so do `top_model_cex_7` and `top_model_cex_22` with those faults, so no top-level test is shown to catch them (`make model-cex-faults`, Protocol models, section Counterexample tests against faulted designs) |
| Direct bypass write into a marked word | a write that goes downstream directly (its partition's mask is empty and no miss entry holds the line) and sets only some bytes of a word marked in the poison table is answered OKAY, because the bank never holds the word. The mark stays, so the word still reads as SLVERR after the next fill |
| Occupancy after an uncorrectable tag entry | OCC follows the stored owner of the dropped entry, as the specification states, so it can differ from the lines held until reset |
| Monitor directory at 128 rows | builds whose slice has 128 rows use 256-row macros, half of each unused, because the kit has no 128-row two-port macro |
| CI time | CI aims at ten minutes and took 557 s on 8 cores. On 2 cores `make test` alone would take about 23 minutes |
| Allocation tie rule | the rule that ties between extents go to the smaller one cannot be told apart from the other choice by any way count seen in 2 million random snapshots of the reference model, so no test can fail on it |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design (`sbk_llc.f`), SRAM macro models (`sbk_macros_sim.f`), bound checkers (`sbk_sva.f`), lint waivers |
| `rtl/common/` | packages, interfaces, SECDED codecs, RAM wrappers, FIFO |
| `rtl/port/`, `rtl/bank/`, `rtl/evict/`, `rtl/regs/`, `rtl/umon/`, `rtl/alloc/`, `rtl/engine/`, `rtl/top/` | the units and the top level `sbk_llc` |
| `rtl/macros/` | simulation models of the IHP SG13G2 SRAM macros that the wrappers use |
| `rtl/checkers/` | checker modules with concurrent assertions, and their bind files |
| `dv/` | testbenches, reference model, protocol models, test runner and mutants; see [dv/README.rst](dv/README.rst) |
| `doc/` | specification, architecture, design review, test plan |
| `sw/` | register table, its generator and the generated C header |
| `syn/` | constraints and the stage list of the synthesis reports |
| `tools/` | tool commands and versions |
