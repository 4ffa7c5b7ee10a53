Gate-level simulation results
=============================

These are the figures of ``make gls`` as run: zdma_top at its default parameters (NREQ 4,
GATE_DIV 2, HDATA_W 32, BURST_MAX 16, HANG_CYC 64, COUNT_W 16) synthesized to a sky130hd netlist,
then simulated with the cell models of the sky130_fd_sc_hd kit. Tools: the stock OpenROAD flow
(Yosys 0.69 with the slang frontend), Icarus Verilog 13.0, Verilator 5.052.

Command, from the repository root::

    make gls

It needs ``FLOW_HOME`` (the OpenROAD flow) and ``PDK_ROOT`` (with sky130A); it stops with a
message when either is missing, and a tool missing from the path (iverilog, vvp, verilator) is a
failure. Everything it makes is under ``$(BUILD)/gls``; ``GLS_CORES`` (default 2) sets the jobs of
synthesis, of the Verilator build and of the test runner.

What it runs
------------

.. code-block:: text

   rtl/ (file list rtl/zdma_top.f)
     |  stock flow, make synth with flow/zdma_top/config.mk
     v
   zdma_top netlist (the flow's 1_2_yosys.v, the input of floorplanning)
     |                                   |
     |  Icarus, kit cell models          |  Verilator, kit cell models, tb/top harness
     v                                   v
   gls_reset_x                         gls_top_* (tb/top's default-configuration tests)

1. **Synthesis.** The flow's own synthesis step (``make -f $FLOW_HOME/Makefile synth``) with
   ``flow/zdma_top/config.mk``, so the netlist is the one layout starts from: slang frontend,
   ``SYNTH_ARGS = -noabc``. The flow maps cells with the platform's typical library
   (tt, 25 C, 1.80 V); the slow and fast libraries of the config are the sign-off corners of the
   later steps. The step runs again only when the RTL or the flow configuration changes.
2. **Reset from X (Icarus).** ``tb/gls/zdma_gls_reset_tb.v`` on the netlist with the kit's
   ``primitives.v`` and ``sky130_fd_sc_hd.v``, ``-DFUNCTIONAL -DUNIT_DELAY=#1``. Every flop starts
   at X, and the bench first checks that the outputs are unknown before the first clock edge (so
   the check can fail). ``rst_n`` is held low for 4 cycles with every other input at a defined
   idle value (no start or abort, zero addresses and counts, ``m_hready`` high, OKAY response,
   ``cg_en`` high), then released for 8 idle cycles. From the last reset cycle on, each cycle,
   every bit of ``done``, ``error``, ``status``, ``busy``, ``start_ignored``, ``m_htrans``,
   ``m_hburst``, ``m_hwrite``, ``m_hmaster``, ``hang``, ``frozen_state``, ``m_haddr``,
   ``m_hsize`` and ``m_hprot`` must be 0 or 1; the bench names each output and bit that is not,
   and exits non-zero. The widths follow the RTL's default parameters, and that of
   ``frozen_state`` is read from the netlist; a port width mismatch stops the build.
3. **Top-level tests (Verilator).** The tb/top harness (``tb/top/tb_top.cpp`` and its headers,
   unchanged) built on the netlist with the kit's cell models, ``-DFUNCTIONAL -DUNIT_DELAY=``,
   ``--x-initial unique --x-assign unique``, run with ``+verilator+rand+reset+2``, against the
   same AHB slave model and reference models. Every row of ``tests/cases/top.list`` for the
   default configuration runs on it, with its seed and arguments, renamed ``gls_top_*``; the
   runner is ``tb/run-tests`` (a test passes on exit 0 and its PASS line).

``m_hwdata`` is not required to be known after reset: it carries the burst buffer's read
register, which is not reset (see Known issues). In this run it read 0 after reset, as no channel
owns the bus and the multiplexer passes no channel's data.

The harness and the netlist
---------------------------

The bound checkers of ``sva/`` bind to RTL module internals and are not in the gate-level build.
The tb/top harness reads only zdma_top's ports: the stimulus inputs, the AHB master port, the
channel outputs, ``hang`` and ``frozen_state``. The state it checks each cycle (requester,
control and master state of each channel, arbiter state, winner, pointer, pending) comes from
the ``frozen_state`` pins, which the netlist keeps. The one place it looks beyond the ports is
the count of failed assertions of the bound checkers, which is zero in a build without them; the
build defines ``ZDMA_TB_GATE_LEVEL``, and each test then prints that the bound checkers did not
run. No change to tb/top was needed.

Cell models in Verilator
------------------------

Verilator reads the kit's cell models and its primitive tables, but evaluates the sequential
tables with blocking updates: in a chain of two ``sky130_fd_sc_hd__dfxtp_1`` the second flop
takes the first one's new value on the same edge (seen on a two-flop chain, where Icarus with the
same models gives the expected one-cycle delay). On the netlist, ``gls_top_one_copy`` then failed
at cycle 37: the first write beat's HWDATA was not the word read.

The nearest working route keeps the kit's cell models and its combinational tables, and replaces
the one sequential table the netlist's flops use (``udp_dff$P``, under ``dfxtp`` and ``edfxtp``)
by ``tb/gls/zdma_gls_udp_dff_p.v``, the same rising-edge flop with a non-blocking update; it
defines the kit's guard macro so the kit's table is skipped. With it every test below passes. The
build turns on Verilator's BLKSEQ warning (fatal, like every warning of this build), so a netlist
that used a cell built on another of the kit's flop tables (asynchronous set or reset) would stop
the build instead of racing. Icarus uses the kit's tables unchanged.

Lint waivers of the Verilator build (``tb/gls/waivers.vlt``, each with its reason there), limited
to the netlist file:

=========== ===================================================================================
warning     reason
=========== ===================================================================================
PINMISSING  the tie cell ``conb_1`` has a high and a low output; synthesis connects only one
SYMRSVDWORD the port ``abort`` keeps its RTL name; Verilator renames it in the C++ model
=========== ===================================================================================

The kit's files carry a ``timescale`` and the netlist does not, so the build gives the netlist
the kit's (``--timescale 1ns/1ps``). No warning of the cell models is waived.

Results
-------

The run below was made on the working tree with ``frozen_state`` of 50 bits (9 * NREQ + 14), on
a machine shared with other jobs (load about 15 on 8 cores), ``GLS_CORES`` 2.

==================================== =========================================================
item                                 as run
==================================== =========================================================
netlist                              11209 cells, 137070 um^2 (flow's synthesis report);
                                     2832 flops (656 ``dfxtp_1``, 2176 ``edfxtp_1``), no latch
synthesis                            48 s
Icarus build                         2 s
Verilator build of the netlist       96 s
tests                                about 30 s (51 tests, 2 at a time)
``make gls`` from an empty build     2 min 56 s
``gls_reset_x``                      PASS: every listed output known from the last reset
                                     cycle to the 8th idle cycle
``gls_top_*``                        50 passed, 0 failed
==================================== =========================================================

The 50 top-level tests on the netlist are those of the default configuration: one copy, all
channels, burst types, 1 KB splits (source, destination, both), zero count, misaligned, range,
overlap, maximum count, start while busy, the check cycle, bus errors on the first, middle and
last beat of reads and writes, aborts in each phase (15), reset in operation, the latency
figures and bounds (with ``cg_en`` high and for any ``cg_en``), utilisation at GATE_DIV 2 and
random traffic on 10 seeds (mixed, zero-wait, waits, errors).

Two checks were made once by hand, outside ``make gls``, to see that the benches can fail: a copy
of the netlist with the ``hang`` flop fed back from its own output (so never reset) made
``gls_reset_x`` report ``hang`` unknown and exit 1; and the Verilator build with the kit's own
flop table failed ``gls_top_one_copy`` as described above.

Not run
-------

- The routed netlist (after clock tree, hold buffers and repair) was not simulated; this is the
  netlist of synthesis. Neither netlist was simulated with timing (no SDF).
- Only the default parameters: the other tb/top configurations (NREQ 16 with GATE_DIV 8,
  HDATA_W 64, NREQ 1, GATE_DIV 1) have no netlist here.
- The bound checkers (sva/) do not run on the netlist; the C++ checker and reference models do.
- The Verilator run is two-state: unknown values become random initial values, not X; X
  propagation is checked only by the Icarus reset bench, and only for reset with idle inputs and
  ``cg_en`` high.
- No equivalence check of the netlist against the RTL.
