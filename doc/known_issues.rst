Known issues
============

One line and a reason each: failing tests, missed targets, features not yet built, weaknesses.

- L_RG at NREQ 2 and 3 is an upper bound; that it is reached is not shown (the derivation's
  scenario needs a third channel).
- The latency bounds hold only with ``cg_en`` high from T + D cycles before the event; when the
  gating is switched on just before, a wait up to D longer was measured (72 for 70, 19 for 17 at the
  defaults). The formulas are stated with that premise; no bound is given for the switching case.
- An abort ends a fixed-length burst (INCR4/8/16) early with IDLE; a slave that cannot tolerate
  early burst termination is not supported.
- Verilator renames the port ``abort`` (a C library name) to ``__SYM__abort`` in its C++ model;
  the C++ harnesses use the renamed member, and the lint waiver for SYMRSVDWORD says why.
