Verification plan
=================

Independence
------------

The RTL, the bound checkers with the formal benches, and the C++ tests with their reference models
are written separately, each from this specification. Expected values come from the reference
models, never from the design.

Make targets
------------

======================== ===================================================================
target                   what it runs
======================== ===================================================================
``make lint``            Verilator ``--lint-only -Wall`` and slang on each core and on zdma_top
                         at the parameter corners; ``verible-verilog-format --verify`` on every
                         RTL and checker file. Waivers in ``lint/waivers.vlt``, each with its
                         reason
``make test``            every C++ unit and top-level test (list in ``tests/cases/*.list``);
                         prints ``N passed, N failed``; fails on a failure not in
                         ``tests/known-failures.txt``
``make elab``            Yosys ``read_slang`` of the whole design at the parameter corners;
                         fails on a latch, a combinational loop, an undriven or a multiply
                         driven net
``make formal-arb``      ``!stuck`` with abc pdr and with k-induction at NREQ {1,4,16} x
                         GATE_DIV {1,2,8}; cover(stuck) in its own run; covers of every state
                         and branch and of ordinary activity
``make formal-eqy``      eqy: the pair at NREQ 1, GATE_DIV 2 against the documents' fixed module
``make formal-repro``    the documents' table reproduced on their own module
``make formal-hang``     the hang monitor's bench
``make formal-chan``     the channel's bench: zdma_chan behind zdma_arb at NREQ 1
``make formal-top``      the subsystem's bench: zdma_top at NREQ {1,4,16} x GATE_DIV {1,2,8} x
                         HDATA_W {32,64}
``make formal``          every bench in turn, their tables in one, a summary line per bench
``make formal-ci``       the subset of the formal benches CI runs (below)
``make coverage``        Verilator line and branch coverage of the first release from the test
                         lists, 90% per block and in total, and the plan's cover points
``make mutants``         30 one-line RTL faults, each applied to a copy and run against its test
``make gls``             the synthesized netlist of zdma_top: reset from X in Icarus, top-level
                         tests in Verilator (outside the per-landing CI)
``make pnr``             the stock OpenROAD flow on each block (outside the per-landing CI)
======================== ===================================================================

Bound checkers
--------------

One per core in ``sva/``, bound to the RTL module. Each property is written so that Verilator
(concurrent SVA) and Yosys (a clocked ``assert property`` of one expression, or an immediate
assertion, with history in helper registers) both read it. Assumptions live in the formal benches,
never in a checker.

zdma_arb with its requesters (``sva/zdma_arb_chk.sv``, ``sva/zdma_req_hs_chk.sv``):

==== =========================================================================================
id   property
==== =========================================================================================
A1   ``!stuck``: no requester in WAIT with its pending bit and ``taken`` both clear
A2   at most one ``own`` bit; at most one ``gnt`` bit
A3   ``gnt`` only with ``step_en``, in GRANT, to ``winner``, with nobody owning
A4   pending rules: cancel clears, else request sets, else grant clears, else hold
A5   round robin: at the sample, ``winner`` is the first pending at or after ``pointer``
A6   gated side unchanged while ``step_en`` is low; ``step_en`` follows the phase rule
A7   request-to-grant within L_RG, for every ``cg_en`` pattern (given tenures of at most T
     cycles)
A8   invariants I2 to I5 of :doc:`handshake`
==== =========================================================================================

zdma_chan (``sva/zdma_chan_chk.sv``): address phase held while HREADY is low; NONSEQ then SEQ;
address increments by WB; beats per HBURST; no burst crosses 1 KB; no traffic without ownership;
IDLE in the second ERROR cycle; every accepted start ends in exactly one ending; no traffic on a
validation ending; L_AI under a zero-wait slave.

zdma_top (``sva/zdma_top_chk.sv``): at most one owner; the mux routes the owner; ``hang`` low.
``sva/zdma_top_pair_bind.sv`` binds the pair checker onto zdma_top's vectors, so A1 to A8 run in
every top-level test as well.

zdma_hang_mon (``sva/zdma_hang_mon_chk.sv``): ``hang`` rises exactly HANG_CYC cycles after the
condition starts, never earlier, never without it; ``frozen_state`` holds while ``hang`` is high;
clear and reset behave as in :doc:`hang_monitor`.

Formal assumptions
------------------

The list is short, each entry names the rule it models:

==== ========================================================== ===============================
id   assumption                                                 rule
==== ========================================================== ===============================
F1   ``rst_n`` low in step 0, high afterwards                   reset in step 0
F2   (latency runs only) an owner's tenure ends within T cycles the channel's tenure at a
                                                                zero-wait slave, proven on the
                                                                channel's bench
F3   (chan and top benches) HRESP ERROR lasts two cycles,        AHB-Lite slave response rules
     HREADY low then high; OKAY otherwise with any HREADY
==== ========================================================== ===============================

Cover points
------------

The four corners of the requirements, each a cover in a bench and a directed test:

- an abort in the cycle the enable is low (``step_en`` low, requester in WAIT, ``cancel``);
- an abort on the last beat of INCR16;
- ERROR on the first beat;
- all 16 requesters raising at once at GATE_DIV 8.

Also: every state and transition of the requester and the arbiter, an abort taken in each divider
phase, grant given, burst done, all requesters pending at once, each burst type, done, error,
start ignored, hang raised, cleared while the condition holds, re-armed.

Test list
---------

Unit tests of the arbiter (``tb/arb``), against a cycle-level C++ reference model checked every
cycle: random traffic on fixed seeds at NREQ {1, 4, 16} x GATE_DIV {1, 2, 8} with reset in
operation and random initial state; all 16 requesters at once at GATE_DIV 8 (order and latency of
each); an abort in an enable-low cycle; an abort in the sample cycle (dropped grant); an abort after
the sample; ``cg_en`` toggling mid-traffic; request-to-grant latency against L_RG.

Unit tests of the hang monitor (``tb/hang``), against a C++ model: condition runs shorter than,
exactly and longer than HANG_CYC; interrupted runs; clear while the condition holds; reset in
operation; random initial state; random inputs.

Top-level tests (``tb/top``), with the AHB slave memory model (sparse memory, random wait states,
ERROR on chosen addresses, master-side protocol checks) and the reference model of the copy and of
the grant order, at the defaults, NREQ 16 GATE_DIV 8, HDATA_W 64 and NREQ 1: one copy; all channels
at once; every burst type; 1 KB splits on the source and on the destination; zero count;
misaligned; range; start while busy; ERROR on the first, a middle and the last beat of reads and of
writes; an abort in every phase, among them an enable-low cycle and the last beat of INCR16; all 16
requesters at once at GATE_DIV 8; reset in operation; random traffic on fixed seeds from random
initial state; latency at the defaults against L_RG and L_AI; bus utilisation of one and of all
channels at GATE_DIV 1 and 2. Every top-level test checks that ``hang`` stays low, and a cycle
watchdog fails a test that stops making progress.

Planted test bugs
-----------------

These are deliberate test bugs, applied to copies built for one test only; none is a switch in the
product.

========================== ========================================== ================================
copy                       change                                     test that must see it
========================== ========================================== ================================
zdma_req_hs, made in the   WAIT ignores abort: the abort exit of WAIT hang_top_planted: ``hang`` rises
build folder by            removed (the documents' unfixed module)    HANG_CYC cycles after the
``tb/planted/rules.mk``                                               condition began; the frozen
                                                                      pins hold the reference state
                                                                      and ``hang_clear`` releases them
========================== ========================================== ================================

The 30 one-line RTL faults of ``make mutants`` are deliberate test bugs of the same kind, each
applied to its own copy of the tree; their table is ``tb/mutants/mutants.tsv``
(:doc:`results_mutants`). The trace buffer's system test ``trace_sys_planted`` runs on the
planted copy above too, and says so in its output.

Formal in CI
------------

``make formal-ci`` runs, in turn: ``formal-arb-ci`` (the !stuck proofs with abc pdr and
k-induction at NREQ {1,4,16} x GATE_DIV {1,2,8}, cover(stuck) unreached within 40, every state,
branch and activity cover, and A7 at NREQ 1 to 3 and at the defaults), ``formal-eqy``,
``formal-repro``, ``formal-hang``, ``formal-chan-ci`` (no stuck requester and the pair
invariants by k-induction at every corner, every cover, the whole checker at BURST_MAX 4),
``formal-top-ci`` (the top and pair checkers at NREQ 1 with every checker and at NREQ 16, at every
GATE_DIV and HDATA_W, and their covers), and the companion cores' benches that fit. ``make
formal`` runs every bench whole: the channel bench's full-burst proofs (several minutes a task),
the subsystem bench at NREQ 2 and 4, and the companions' long corners. Each property of the
benches is also a concurrent assertion of a bound checker that runs in ``make test``.

Results
-------

The results of each target, as run, are in the results chapters, each beside the target that
produced it: :doc:`results_formal_arb`, :doc:`results_formal_eqy`, :doc:`results_formal_hang`,
:doc:`results_formal_chan`, :doc:`results_formal_top`, :doc:`results_coverage`,
:doc:`results_mutants`, :doc:`results_gls`, :doc:`results_flow` and the companions' pages.

``make formal FORMAL_JOBS=7`` on a clean clone of the released tree, 8 cores: every bench PASS in
36 minutes (formal-arb 198 s, formal-eqy 5 s, formal-repro 6 s, formal-hang 9 s, formal-chan
439 s, formal-top 662 s, formal-ahb-timeout 580 s, formal-apb-bridge 15 s, formal-cg-ctl 17 s,
formal-trace 215 s). The scatter-gather fetcher's bench came after that run: ``make formal-sg``
alone took 43 minutes with ``FORMAL_JOBS=2`` (:doc:`results_formal_sg`). ``make formal-ci`` in
``.ci/run``, with the fetcher's subset ``formal-sg-ci`` (97 s of it): 9 minutes. The timeout monitor's and
the trace buffer's benches changed after these runs; :doc:`results_formal_ahb_timeout` and
:doc:`results_formal_trace` give the runs of their benches as they stand.
