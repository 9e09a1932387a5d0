# Sabik-LLC

Sabik-LLC is a 1 MiB, 16-way, four-bank, write-back and write-allocate last-level cache for a
quad-core flight computer, written in synthesizable SystemVerilog for IHP SG13G2 at 96 MHz on one
clock. It is a memory-side cache with 64-byte lines and a 40-bit physical address. Five AXI4 slave
ports (four cores and one I/O port) feed four banks, one AXI4 master goes to the memory controller,
and an APB4 port holds the configuration. Ways are divided among 16 partitions by way masks.

```
 s0..s3 (cores)   s4 (I/O)            APB4
      | AXI4 128     | AXI4 128         |
 +----v--------------v---------+   +----v------+   irq_err
 |  sbk_frontend               |   | sbk_regs  |-- irq_epoch
 |  5 x sbk_port (split, WCOL, |   | sbk_mask  |   irq_done
 |  RRB, R/B order), sbk_xmon, |   +----+------+
 |  4 x sbk_bank_arb (WRR)     |        | cfg (masks, quotas, weights)
 +--+-------+-------+-------+--+        |
    |       |       |       |  line requests / line responses
 +--v--+ +--v--+ +--v--+ +--v--+        |
 |bank0| |bank1| |bank2| |bank3| <------+
 |A T C| | ... | | ... | | ... |  tags, LRU, data (SECDED), 16 MSHRs, sbk_repl
 |D M E| |     | |     | |     |
 +--+--+ +--+--+ +--+--+ +--+--+
    | fills |  victims / bypass writes
 +--v-------v-------v-------v--+
 | sbk_evict (16 entries)      |
 | sbk_dnm (AXI4 master, poison|
 |          table)             |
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
| Utility monitors, allocation engine | not built |
| Lock and preload engine, maintenance engine, patrol scrubber | not built |
| Occupancy, hit, miss and write-back counters | not built (registers read 0) |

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
| `make model` | the protocol models, outside CI (needs Debian's `rumur`) |
| `make mutants` | planted faults against their tests (`UNIT=name` for one unit) |

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to first R beat | at most 8 cycles | 8 cycles | `make test` (`top_perf_hit_latency`) |
| Hit bandwidth, five ports, random 64-byte reads of resident lines | at least 3.2 beats per cycle | 5.0 beats per cycle | `make test` (`top_perf_hit_bw`) |
| Miss bandwidth, one port streaming misses, memory latency 60 cycles | downstream R busy at least 90% | 100% | `make test` (`top_dr9_miss_bandwidth`) |
| Miss bandwidth at 4 MSHRs per bank | reported | 90.2% | `make test` (`top_dr9_miss_bandwidth_m4`) |
| Isolation, disjoint masks, four partitions streaming | zero extra misses | 0 | `make test` (`top_isolation`) |
| Reallocation stall | zero stall cycles | not measured, allocation engine not built | |
| Clock, slow corner | 96 MHz (10.4 ns) | not met: worst slack -5.0 ns in the synthesis timing report, -0.05 ns register to register in its layout estimate | `make synth` |
| Protocol models, message and pipeline, two sizes each | no error or deadlock | none found, up to 3.6 million states per model | `make model` |
| Size, default build | | 1.02 million cells (143,308 registers, 291 SRAM macros), 63.1 mm2 of which 47.7 mm2 macros | `make synth` |

## Known issues

Each line is a missed target, a failing check or a feature not yet built.

| Item | State and reason |
| --- | --- |
| Clock | 96 MHz is not met in synthesis at the slow corner (worst slack -5.0 ns with wires estimated by fan-out before repair, `make synth`). One restructuring of the bank and the front end cut the worst paths by 1 to 7 ns. The paths left are the wake levels into the bank arbiters and stage A, the response router into the R output register, the exclusive monitor update, the MSHR emission into the stage D allocation, the eviction buffer grants and lookup, and the APB read mux. Hold, the fast corner and layout were not run. |
| Utility monitors and allocation engine | not built, so the reallocation target is not measured, UMON_CNT reads 0 and the EPOCH interrupt never rises |
| Lock and preload, maintenance, patrol scrub | not built, so LOCK_CMD and MAINT_CMD do nothing, and the rule that a fill never evicts a locked line is asserted but never exercised |
| Occupancy, hit, miss and write-back counters | not built, the registers read 0 |
| Coverage, formal proofs of the four invariants at 2 banks, 4 ways and 4 sets, netlist simulation, place and route, equivalence | not run yet, because they join once every unit runs at the top level |
| ECC and poison at the top level | the top-level testbench cannot flip array bits, so error injection and the poison round trip through the downstream master are checked only in the bank and eviction buffer testbenches |
| Scoreboard | checks each byte against the writes that were legal during the read, so a read that mixes two writes of one line under concurrent traffic is not caught |
| Planted faults | the table of 30 deliberate test bugs is committed, and every row was killed or waived (one, proved equivalent) on the RTL it was drawn on. The common and register shares run in CI. The bank and front end shares do not yet: the timing restructuring moved 14 of their lines and removed the text of rows 8, 17 and 19, and some port rows write gigabytes of log. The eviction buffer share waits for a fix of the runner's build check on `sbk_dnm` |
| Model counterexamples | the traces that `make model` found are listed in doc/models.rst, but their directed tests are not written yet |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design (`sbk_llc.f`), SRAM macro models (`sbk_macros_sim.f`), bound checkers (`sbk_sva.f`), lint waivers |
| `rtl/common/` | packages, interfaces, SECDED codecs, RAM wrappers, FIFO |
| `rtl/port/`, `rtl/bank/`, `rtl/evict/`, `rtl/regs/`, `rtl/top/` | the units and the top level `sbk_llc` |
| `rtl/macros/` | simulation models of the IHP SG13G2 SRAM macros that the wrappers use |
| `rtl/checkers/` | checker modules with concurrent assertions, and their bind files |
| `dv/` | testbenches, reference model, protocol models, test runner and mutants; see [dv/README.rst](dv/README.rst) |
| `doc/` | specification, architecture, design review, test plan |
| `sw/` | register table, its generator and the generated C header |
| `syn/` | constraints and the stage list of the synthesis reports |
| `tools/` | tool commands and versions |
