Layout results
==============

These are the figures of ``make pnr`` as run: the stock OpenROAD flow (OpenROAD 26Q2, Yosys 0.69
with the slang frontend) takes each block at its default parameters to a routed layout on
sky130hd. Setup and hold are checked at the slow corner (ss, 100 C, 1.60 V) and the fast corner
(ff, -40 C, 1.95 V) after extraction of the routed layout; ``flow/check-pnr`` fails a block that
is not fully routed, has a router DRC violation or a negative slack at either corner.

Runs, from the repository root on clones of the tree:

- first release: ``make pnr PNR_CORES=2 PNR_BLOCKS="zdma_arb zdma_chan zdma_hang_mon"`` and
  ``make pnr-zdma_top PNR_CORES=3``, on the tree with the registered start command and the
  divider phase in the frozen state (the RTL of release 1.0), on a machine shared with other
  builds (load 10 to 20);
- companion cores: ``make pnr-<block> PNR_CORES=2`` for each, on its RTL as released;
- ``make pnr PNR_CORES=2`` again on a clone of the released tree before the scatter-gather fetcher
  was added: every block gave the figures below to the last digit (the flow is deterministic);
- ``make pnr-zdma_sg PNR_CORES=2`` on the fetcher's RTL as released;
- ``make pnr-zdma_cg_ctl PNR_CORES=2`` on the clock-gating controller with the reset term in its
  gate enable, twice (in the work tree and on a clone of the tree), the same figures both times;
  the controller's earlier layout, without the term, gave setup/hold 7.679/0.588 ns slow and
  11.896/0.019 ns fast with 143 cells;
- ``make pnr-zdma_ahb_timeout PNR_CORES=2`` and ``make pnr-zdma_trace PNR_CORES=2`` on a clone of
  the tree with the timeout monitor's forwarding of a transfer once the slave is no longer
  pending, and the trace buffer's ``pclken`` input. Their earlier layouts gave setup/hold
  4.615/0.679 ns slow and 6.706/0.038 ns fast with 935 cells (zdma_ahb_timeout, reproduced to the
  last digit on a clone of the tree before these changes) and 2.711/0.693 ns slow and
  6.809/0.029 ns fast with 12096 cells (zdma_trace).

Constraints
-----------

One clock ``clk`` of 20 ns (50 MHz) with 0.25 ns of uncertainty. Every other port is synchronous
to ``clk`` and has an input or output delay: at most 6 ns (30% of the period, the neighbour's
clock-to-output, logic and wiring), at least 0 ns (hold is checked on every port). Inputs are
driven by a ``sky130_fd_sc_hd__buf_2``; outputs drive 20 fF. There are no timing exceptions. The
clock-gating controller's gated clock ``gclk`` is a generated clock at its clock-gate cell and,
like ``clk``, has no port delay (:doc:`cg_ctl`).

Results
-------

Slack in ns; cells are the standard cells with tap cells, without fill; area in um^2.

================ ======= ======= ====== ====== ===== ====== ======= =======
block            setup   hold    setup  hold   DRC   cells  area    core
                 slow    slow    fast   fast
================ ======= ======= ====== ====== ===== ====== ======= =======
zdma_arb         4.466   0.665   6.643  0.061  0     172    1313    2432
zdma_hang_mon    8.158   0.656   11.970 0.047  0     486    4024    6277
zdma_chan        3.323   0.670   6.895  0.017  0     4209   41172   82373
zdma_top         2.055   0.639   11.226 0.040  0     17528  168115  340319
zdma_ahb_timeout 4.931   0.659   6.758  0.038  0     989    9285    9774
zdma_apb_bridge  2.580   0.658   6.046  0.034  0     1266   10704   19399
zdma_cg_ctl      5.122   0.645   6.834  0.043  0     145    1166    2432
zdma_trace       3.064   0.669   6.414  0.018  0     12095  157766  336597
zdma_sg          4.284   0.649   6.572  0.033  0     2445   18928   23543
================ ======= ======= ====== ====== ===== ====== ======= =======

Every net is routed in every block, the router reports no DRC violation, and the 50 MHz target
holds at both corners in every block. zdma_top took 92 minutes on three cores of the shared
machine.

Critical paths at the slow corner:

- zdma_arb: ``own`` to ``gnt``. The grant is a function of ``own``, as specified, so this is a
  feed-through with 20 - 6 - 6 ns for the logic.
- zdma_hang_mon: ``pending`` to the hang counter, through the hang condition.
- zdma_chan and zdma_top: register to register, the words left through the chunk plan into the
  destination (zdma_chan) or source (zdma_top) address register. The start command is registered before validation, so no path runs
  from the ``word_count`` pins through the range adders any more: the slack at the top rose from
  0.913 ns (the previous release's layout, validation from the pins) to 2.055 ns.
- zdma_ahb_timeout: the write-data feed-through ``s_hwdata`` to ``m_hwdata`` (8 ns for the logic,
  4.9 left).
- zdma_apb_bridge: ``m_pslverr`` to ``s_hresp``, the AHB response decoded from the APB slave's as
  specified.
- zdma_cg_ctl: ``rst_n`` to the ``gate_en`` pin, the reset term of the gate's enable, a
  feed-through with 20 - 6 - 6 ns for the logic. Its path to the clock-gate cell's enable is
  timed as the cell's setup and hold against ``clk`` and is not the worst.
- zdma_trace: ``probe`` through the change detection and trigger logic to a RAM entry, the probe
  used in the cycle it arrives.
- zdma_sg: ``abort`` to ``arb_cancel``, the requester's cancel, a feed-through as in the channel
  (:doc:`handshake`).

Not run
-------

- Simulation of the routed netlist; ``make gls`` simulates the synthesized netlist of zdma_top
  (:doc:`results_gls`).
- Extraction uses the platform's single nominal RC model at both corners; no minimum or maximum
  RC corner was run.
