# zugzwang-dma

A DMA subsystem for the I/O controller chips of PLC racks, in Verilog-2005, for 50 MHz on
sky130hd: an AHB-Lite DMA channel (`zdma_chan`), a clock-gated round-robin arbiter that shares the
bus among channels (`zdma_arb`), a hang monitor (`zdma_hang_mon`), and the subsystem top that joins
them (`zdma_top`). Each core ships with its own formal bench.

The specification is in `doc/` (reStructuredText), starting at `doc/index.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | Verilog-2005, one module per file; `*.f` file lists per core and for the top |
| `sva/` | bound SystemVerilog checkers |
| `formal/` | SymbiYosys and eqy benches |
| `tb/` | C++ Verilator tests, AHB slave model, reference models |
| `tests/cases/` | test lists and seeds the project writes |
| `tests/fixtures/` | files taken from elsewhere, each citing its source |
| `lint/` | lint rules and the one waiver file |
| `flow/` | OpenROAD flow settings and constraints (sky130hd) |

## Build and test

Needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and Verible on PATH, and
g++ and GNU make. The test command, which CI runs through `.ci/run`:

    make lint test elab

## What works today

Nothing yet is claimed here beyond the specification; see `doc/known_issues.rst`.
