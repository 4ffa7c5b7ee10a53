Known issues
============

One line and a reason each: failing tests, missed targets, features not yet built, weaknesses.

- The latency bounds hold only with ``cg_en`` already high before the event (T + D cycles for
  L_RG, T + 2D + 2 for L_AI); when the gating is switched on just before, a wait up to D longer was measured (72 for 70, 19 for 17 at the
  defaults). The formulas are stated with that premise; no bound is given for the switching case.
- An abort ends a fixed-length burst (INCR4/8/16) early with IDLE; a slave that cannot tolerate
  early burst termination is not supported.
- Verilator renames the port ``abort`` (a C library name) to ``__SYM__abort`` in its C++ model;
  the C++ harnesses use the renamed member, and the lint waiver for SYMRSVDWORD says why.
- ``m_hwdata`` carries the burst buffer's read register, which is not reset (a RAM output): it is
  unknown in a four-state simulation until the buffer is first written. It is data only; no
  control output depends on it.
- Timing before layout, estimated outside any make target (``make pnr`` gives the figures of
  record): the chunk-plan path into the address adders and the fan-out of ``m_hready`` into the
  buffer write enables at NREQ 16 have the least slack, about 1.7 ns and 0.8 ns of 20 ns at the
  slow corner.
- Not proven formally, checked in simulation only: the chunk-plan assertions of the channel
  checker (first address, HBURST and beat count of each burst, every word copied on an OK ending);
  abc pdr had not converged after 12 minutes. See the channel's formal results.
- The latency bounds are proven on the channel bench and at the top at NREQ 2; at the top at NREQ
  4 and above they did not converge in 15 minutes and are checked in simulation only. The channel
  checkers are not in the NREQ 16 top proofs for the same reason.
- That a transfer with no abort eventually ends is not claimed formally (the slave may stall);
  at most one ending per start is proven.
- The request-to-grant assertion (A7) on the arbiter bench is proven at nine corners, the
  defaults among them; at NREQ 4 GATE_DIV 8 BURST_MAX 16 and NREQ 16 GATE_DIV 2 BURST_MAX 16 abc
  pdr did not decide it in 900 s, and k-induction does not decide it at the defaults
  (``make formal-arb-extra``, which fails while they stay undecided). It is checked there in
  simulation only.
- Not yet built: simulation of the routed netlist (one top-level test, and reset from X in Icarus
  with every control output known), which a release needs beside ``make pnr``.
