Known issues
============

One line and a reason each: failing tests, missed targets, features not yet built, weaknesses.

- L_RG is an upper bound but not exact at NREQ 2 (12 of 35 corners of GATE_DIV {1,2,3,4,8} x
  BURST_MAX {1,2,3,4,8,15,16}, e.g. 21 reachable against 35 at GATE_DIV 1, BURST_MAX 16) and at
  NREQ 3 with GATE_DIV 1 and BURST_MAX 3 or more: the derivation's scenario needs a third channel
  whose second request is pending in time. Found by an exhaustive search of the reference model's
  state space (NREQ up to 5); not yet a make target.
- The latency bounds hold only with ``cg_en`` already high before the event (T + D cycles for
  L_RG, T + 2D + 2 for L_AI); when the gating is switched on just before, a wait up to D longer was measured (72 for 70, 19 for 17 at the
  defaults). The formulas are stated with that premise; no bound is given for the switching case.
- An abort ends a fixed-length burst (INCR4/8/16) early with IDLE; a slave that cannot tolerate
  early burst termination is not supported.
- Verilator renames the port ``abort`` (a C library name) to ``__SYM__abort`` in its C++ model;
  the C++ harnesses use the renamed member, and the lint waiver for SYMRSVDWORD says why.
