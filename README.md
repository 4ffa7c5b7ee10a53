# zugzwang-dma

Version 1.0. A DMA subsystem for the I/O controller chips of PLC racks, in Verilog-2005, for
50 MHz on sky130hd: three cores and the subsystem top that joins them, and companion cores for
the same chips, each usable alone.

Release 1.0 holds:

- `zdma_chan`: an AHB-Lite DMA channel with pin control (source, destination, word count, start,
  abort in; done, error, status, busy, start-ignored out). The start command is registered and
  validated one cycle later. SINGLE, INCR and INCR4/8/16 bursts, no burst across a 1 KB boundary,
  HDATA_W 32 or 64, BURST_MAX 1 to 16.
- `zdma_arb`: a clock-gated round-robin arbiter of 1 to 16 requesters that steps once every
  GATE_DIV (1 to 8) cycles while `cg_en` is high. An abort that arrives before the arbiter has
  sampled a request cancels it in every gated phase, so no requester can wait for a grant that
  will never come. Request-to-grant and abort-to-idle bounds hold for every `cg_en` pattern.
- `zdma_hang_mon`: raises `hang` after HANG_CYC cycles of "a requester waits, the arbiter is idle,
  nothing is pending" and freezes every state and pending bit, and the arbiter's divider phase and
  step enable, on pins until `hang_clear`.
- `zdma_top`: NREQ channels, one arbiter, the AHB master multiplexer and the hang monitor on one
  AHB-Lite master port.

Companion cores, each with its own file list, specification page, tests, formal bench and flow
settings:

- `zdma_ahb_timeout`: sits in front of one AHB-Lite slave, passes it through with no added cycle,
  ends a data phase held for TIMEOUT_CYC cycles with ERROR and blocks the slave until it completes
  the abandoned transfer; from the next cycle a transfer reaches the slave again with no added
  cycle, also one that a master kept on the bus through the ERROR or retried at once (`make test`,
  `make formal-ahb-timeout`); debug capture of the timed-out transfer on pins
  (`make pnr-zdma_ahb_timeout`: routed, 0 DRC, setup and hold met at both corners at 50 MHz).
- `zdma_apb_bridge`: AHB-Lite slave to APB4 master for NAPB (1 to 16) I/O modules on an address
  map, with byte strobes, PPROT, PSLVERR and an APB clock enable.
- `zdma_cg_ctl`: glitch-free clock-gating controller with wake-on-request; its `cg_en` drives
  `zdma_arb`; the gated clock leaves through the clock-gate wrapper `zdma_clock_gate`. The gate
  opens in every cycle of the synchronous reset, so a reset of any length, one cycle among them,
  reaches the gated domain (`make test` checks a register of the domain after every edge;
  `make pnr-zdma_cg_ctl`: routed, 0 DRC, setup and hold met at both corners at 50 MHz).
- `zdma_trace`: trigger-and-capture trace buffer for the handshake signals: mask/match, edge and
  external triggers, a pre- and post-trigger window, store-on-change entries with cycle counts in a
  RAM behind a wrapper, configuration and readout through an APB4 slave that steps at its
  master's clock enable `pclken`, so behind `zdma_apb_bridge` each transfer is taken once at any
  `pclken` pattern (`make test` runs the pair at `pclken` once every 1, 2, 4 and 8 cycles and at
  random; `make pnr-zdma_trace`: routed, 0 DRC, setup and hold met at both corners at 50 MHz).
- `zdma_sg`: scatter-gather descriptor fetcher in front of one `zdma_chan` (section below).

The specification is in `doc/` (reStructuredText), starting at `doc/index.rst`; the results of
each target as run are in `doc/results_*.rst`, and the known issues in `doc/known_issues.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | Verilog-2005, one module per file; `zdma_defs.vh` and `zdma_sg_defs.vh`; `*.f` file lists per core and for the top |
| `sva/` | bound SystemVerilog checkers and the plan's cover points, read by Verilator and by Yosys |
| `formal/` | SymbiYosys and eqy benches, one folder per core and one for the top |
| `tb/` | C++ Verilator tests with the AHB slave model and the reference models; `run-tests`; coverage, mutants and gate-level rules |
| `tests/cases/` | test lists and traffic settings the project writes |
| `tests/fixtures/` | the handshake module of *Formal for Post-Silicon Debug* and its fixed form |
| `lint/` | lint and elaboration rules and the one waiver file |
| `flow/` | OpenROAD flow settings and constraints per block (sky130hd) |

## Build and test

Needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc, Yices, Bitwuzla and
Boolector, eqy, Verible, Python 3, g++ and GNU make on PATH. The test command, which CI runs through
`.ci/run`:

    make lint test elab coverage formal-ci mutants

What runs where:

| target | where | what |
| --- | --- | --- |
| `make lint` | CI | Verilator `-Wall` and slang on every core and the top at their parameter corners, with the checkers; Verible's format check |
| `make test` | CI | every unit, top-level, companion and system test in `tests/cases/*.list`, assertions on, from random initial state |
| `make elab` | CI | Yosys reads every core: no latch (but the clock gate's one), loop, undriven or multiply driven net |
| `make coverage` | CI | line and branch coverage of the first release, at least 90% per block and in total, and every cover point of the plan |
| `make formal-ci` | CI | the formal subset: every bench's key control properties at the corners that fit CI's time (list in `doc/verification.rst`) |
| `make mutants` | CI | 30 one-line RTL faults, deliberate test bugs, each applied to a copy and killed by its test |
| `make formal` | outside CI | every formal bench whole: the latency and chunk-plan proofs at every corner, the top at 18 corners; 36 minutes with `FORMAL_JOBS=7` on 8 cores, every bench PASS, before the scatter-gather bench was added (`make formal-sg` alone: 43 minutes with `FORMAL_JOBS=2`, PASS) |
| `make formal-arb-extra` | outside CI | the arbiter's latency proofs that stay undecided; fails while they do |
| `make gls` | outside CI | the flow's synthesized netlist of `zdma_top`: reset from X in Icarus with every control output known, and the default-configuration top-level tests in Verilator; needs `FLOW_HOME` and `PDK_ROOT` |
| `make pnr` | outside CI | the stock OpenROAD flow takes each block to a routed layout; needs `FLOW_HOME` and `PDK_ROOT`; hours |

`.ci/run` on a clean clone with an empty HOME took 25 minutes on 8 cores for the six CI targets
(683 tests passed, coverage PASS, every formal-ci target PASS in 13 minutes, 30 mutants killed in
139 s). The whole formal set takes longer than CI's half hour; `make formal` runs it, and the
results pages say what each run gave.

## Scatter-gather fetcher (zdma_sg)

`zdma_sg` walks a linked list of 32-byte descriptors in memory (source, destination, word count
with LAST and IRQ flags, next pointer, and a STATUS word it writes back) in front of one
`zdma_chan`, which it drives through the channel's own pins. It has its own `zdma_req_hs` and
AHB-Lite master, so in a system it is one more requester on `zdma_arb`; HDATA_W 32 or 64. While
the channel copies, the next descriptor is fetched, and the channel restarts one cycle after its
`done` whenever that prefetch has ended; `doc/sg.rst` gives the hand-off formula, the bound on the
restart latency in general and the walk's abort-to-idle bound. Pins: head pointer, start, abort
in; busy, done, error, a 4-bit status code, start-ignored, an interrupt pulse per IRQ-flagged
descriptor written back, the count of descriptors written back and the current or failing
descriptor's address out. Fetch and write-back ERROR, misaligned descriptor pointers, the
channel's rejections and copy errors each end the walk with their own code; abort stops the walk
and aborts the channel.

What was run on it, on the tree as released:

- `make test`: 63 unit tests (`tests/cases/sg.list`: the fetcher and its channel on `zdma_arb` at
  NREQ 2, against a walk reference model; chains, burst shapes and 1 KB splits, every error and an
  abort in every state, reset in operation, HDATA_W 32 and 64) and 12 system tests
  (`tests/cases/sg_sys.list`: beside two plain channels on one arbiter at NREQ 4 and one master
  port; copies, grant order, hand-off rule and bounds checked), all passing.
- `make formal-sg` (in `make formal`): PASS, 25 tasks in 43 minutes with `FORMAL_JOBS=2`: the walk's
  state machine, the AHB-Lite rules on its port, no stuck requester with `zdma_arb` at NREQ 2, one
  ending per started descriptor, the stop on every error and on abort, the exact hand-off rule and
  the abort-to-idle bound, every cover reached; `make formal-sg-ci` (in CI): PASS in 84 s.
  The bench's limits are in `doc/results_formal_sg.rst`.
- `make lint` and `make elab`: four corners of HDATA_W and COMPLETED_W, with the bound checker.
- `make pnr-zdma_sg`: routed, 0 DRC, setup slack 4.284 ns at the slow corner and positive hold at
  both corners at 50 MHz (`doc/results_flow.rst`).
- Not run on it: coverage, mutants and gate-level simulation, which cover the first release only.

## What works in this release

- The targets of the table above, as reported in the results pages, on the tree as released.
- Known issues, with a line and a reason each, are in `doc/known_issues.rst`: none is a missing
  feature, a data corruption or a hang of the first release.
