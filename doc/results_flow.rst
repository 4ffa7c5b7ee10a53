Layout results
==============

These are the figures of ``make pnr`` as run: the stock OpenROAD flow (OpenROAD 26Q2, Yosys 0.69
with the slang frontend) takes each block at its default parameters to a routed layout on
sky130hd. Setup and hold are checked at the slow corner (ss, 100 C, 1.60 V) and the fast corner
(ff, -40 C, 1.95 V) after extraction of the routed layout.

Command, from the repository root, on a clone of the tree::

    make pnr PNR_CORES=2

Two runs were made: run A on a snapshot of the working tree taken before the last edits of
zdma_chan_ctl, zdma_ahb_master, zdma_arb and zdma_top (comments, an illegal-state branch of the AHB
master and a lint attribute), with ``PNR_CORES=2``; run B on the landed tree with ``PNR_CORES=4``.
Run B of zdma_top had not finished when the tree landed; its row is that of run A.

Constraints
-----------

One clock ``clk`` of 20 ns (50 MHz) with 0.25 ns of uncertainty. Every other port is synchronous
to ``clk`` and has an input or output delay: at most 6 ns (30% of the period, the neighbour's
clock-to-output, logic and wiring), at least 0 ns (hold is checked on every port). Inputs are
driven by a ``sky130_fd_sc_hd__buf_2``; outputs drive 20 fF. There are no timing exceptions.

Results
-------

Slack in ns; cells are the standard cells with tap cells, without fill; area in um^2.

============= === ======= ======= ====== ====== ===== ====== ======= ======= ===
block         run setup   hold    setup  hold   DRC   cells  area    core    run
                  slow    slow    fast   fast                                min
============= === ======= ======= ====== ====== ===== ====== ======= ======= ===
zdma_arb      B   4.428   0.688   6.629  0.071  0     168    1291    2432    -
zdma_hang_mon B   8.158   0.656   11.970 0.047  0     486    4024    6277    -
zdma_chan     B   4.324   0.662   6.680  0.030  0     4064   40309   80938   -
zdma_top      A   0.913   0.648   9.888  0.041  0     17473  167856  340319  67
============= === ======= ======= ====== ====== ===== ====== ======= ======= ===

Run times are those of run A; run B's were not recorded. Run A gave the same zdma_arb and zdma_hang_mon figures as run B, and zdma_chan at 2.046 ns of
slow-corner setup slack with 4088 cells.

Every net is routed in every block, the router reports no DRC violation, no antenna violation
is left (the router added 3 diodes in zdma_top), and no slew, capacitance or fanout limit is
violated. The 50 MHz target holds at both corners in every block.

Critical paths at the slow corner:

- zdma_arb: ``own`` to ``gnt``. The grant is a function of ``own``, as specified, so this is a
  feed-through with 20 - 6 - 6 ns for the logic.
- zdma_hang_mon: ``pending`` to the hang counter, through the hang condition.
- zdma_chan: ``word_count`` to the ``status`` register, the validation at start (zero count,
  range) straight from the pins.
- zdma_top: the same path in channel 0, lengthened by hold buffers on the input; 0.913 ns left.

The zdma_top path is the one to watch: the minimum input delay of 0 ns against a clock tree of
about 1.6 ns makes the flow insert hold buffers on the pins (865 in zdma_top), and the
validation logic behind ``word_count`` then has little setup margin left. Registering the start
parameters before validation would remove the path from the pins.

Not run
-------

- Simulation of the routed netlist (one top-level test, and reset from X in Icarus with every
  control output known) is not part of ``make pnr`` and was not run.
- Extraction uses the platform's single nominal RC model at both corners; no minimum or maximum
  RC corner was run.
