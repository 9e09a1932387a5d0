# Sabik-LLC

Sabik-LLC is a 1 MiB, 16-way, four-bank shared last-level cache for IHP SG13G2 at 96 MHz, written in
SystemVerilog. It has five AXI4 slave ports, one AXI4 master to memory and an APB4 register port.

## Running

```
make lint test elab
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the parameter extremes |
| `make test` | every self-checking test, ending with `N passed, N failed` |
| `make elab` | synthesis lint: no unintended latch, combinational loop, undriven or multiply driven net |
| `make synth` | synthesis of the default build at the slow corner, reports in `build/synth/` (outside CI) |
| `make model` | protocol models (outside CI) |
| `make mutants` | planted faults against their tests (`UNIT=name` for one unit) |

`.ci/run` installs what the checks need and runs `make lint test elab`. The tools and the step
each one runs are listed in [tools/README.rst](tools/README.rst).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design (`sbk_llc.f`), SRAM macro models (`sbk_macros_sim.f`), bound checkers (`sbk_sva.f`), lint waivers |
| `rtl/common/` | packages, interfaces, SECDED codecs, RAM wrappers, FIFO |
| `rtl/macros/` | simulation models of the IHP SG13G2 SRAM macros that the wrappers use |
| `rtl/checkers/` | checker modules with concurrent assertions, and their bind files |
| `dv/` | tests, test runner and mutants; see [dv/README.rst](dv/README.rst) |
| `syn/` | constraints and the stage list of the synthesis reports |
| `tools/` | tool commands and versions |
