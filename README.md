# zugzwang-dma

A DMA subsystem for the I/O controller chips of PLC racks, in Verilog-2005, for 50 MHz on
sky130hd: three cores and the subsystem top that joins them.

- `zdma_chan`: an AHB-Lite DMA channel with pin control (source, destination, word count, start,
  abort in; done, error, status, busy, start-ignored out). SINGLE, INCR and INCR4/8/16 bursts,
  no burst across a 1 KB boundary, HDATA_W 32 or 64, BURST_MAX 1 to 16.
- `zdma_arb`: a clock-gated round-robin arbiter of 1 to 16 requesters that steps once every
  GATE_DIV (1 to 8) cycles while `cg_en` is high. An abort that arrives before the arbiter has
  sampled a request cancels it in every gated phase, so no requester can wait for a grant that
  will never come.
- `zdma_hang_mon`: raises `hang` after HANG_CYC cycles of "a requester waits, the arbiter is idle,
  nothing is pending" and freezes every state and pending bit on pins until `hang_clear`.
- `zdma_top`: NREQ channels, one arbiter, the AHB master multiplexer and the hang monitor on one
  AHB-Lite master port.

The specification is in `doc/` (reStructuredText), starting at `doc/index.rst`; results of each
target as run are in `doc/results_*.rst`, and the known issues in `doc/known_issues.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | Verilog-2005, one module per file; `zdma_defs.vh`; `*.f` file lists per core and for the top |
| `sva/` | bound SystemVerilog checkers, read by Verilator and by Yosys |
| `formal/` | SymbiYosys and eqy benches: `arb`, `eqy`, `repro`, `hang_mon`, `chan`, `top` |
| `tb/` | C++ Verilator tests with the AHB slave model and the reference models; `run-tests` |
| `tests/cases/` | test lists and traffic settings the project writes |
| `tests/fixtures/` | the handshake module of *Formal for Post-Silicon Debug* and its fixed form |
| `lint/` | lint and elaboration rules and the one waiver file |
| `flow/` | OpenROAD flow settings and constraints per block (sky130hd) |

## Build and test

Needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc and Yices, eqy and
Verible on PATH, and g++ and GNU make. The test command, which CI runs through `.ci/run`:

    make lint test elab

Other targets: `make formal` (every formal bench; or `formal-arb`, `formal-eqy`, `formal-repro`,
`formal-hang`, `formal-chan`, `formal-top` one by one) and `make pnr` (the stock OpenROAD flow on
each block; needs `FLOW_HOME` and `PDK_ROOT`; outside the per-landing CI).

## What works today

- `make test`: unit tests of the arbiter pair and of the hang monitor against C++ reference
  models, and top-level tests of `zdma_top` against the AHB slave model and the reference models
  of the copy and the grant order, at the defaults, NREQ 16 with GATE_DIV 8, HDATA_W 64, NREQ 1
  and GATE_DIV 1; the planted-bug hang test; latency measured against the specification's
  formulas.
- `make formal-repro` reproduces the documents' table on their own module; `make formal-eqy`
  shows the arbiter pair equivalent to their fixed module; `make formal-hang` proves the hang
  monitor.
- `make lint` and `make elab` at the parameter corners.
- The results of the other formal benches and of the layout are in `doc/results_*.rst`, with what
  was run and what was not.
