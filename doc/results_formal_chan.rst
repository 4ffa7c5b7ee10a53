Formal results: channel
=======================

Results of ``make formal-chan`` as run. The target prints one row per property (property, corner,
engine, result, time) and a row per SymbiYosys task, and ends with ``PASS formal-chan`` only when
every task ended PASS and every property in it was proven or reached; a time-out (900 s a task),
UNKNOWN, ERROR or a missing status fails. It runs ``FORMAL_JOBS`` (default 2) tasks at a time.

The subsystem bench (``make formal-top``) has its own page, :doc:`results_formal_top`.

The bench
---------

One zdma_chan behind the real zdma_arb at NREQ 1, as the channel is used alone. The channel pins,
``cg_en`` and the AHB slave (HRDATA, HREADY, HRESP) are free inputs. Checkers: the channel checker
(context GATE_DIV of the corner, NREQ 1) and the requester/arbiter pair checker on the channel's
handshake and the arbiter's vectors. The bench itself adds the strengthening invariants of the
chunk-plan proof (below) and a cover of an abort in a cycle with the step enable low.

Assumptions, each named for its rule, and nothing else:

================================ ============================================================
assumption                       rule
================================ ============================================================
``f1_reset_step0``               reset in step 0; ``rst_n`` is free afterwards, so a reset in
                                 operation is part of every proof
``s1_idle_okay``                 AHB-Lite: with no data phase in progress (no transfer, or IDLE)
                                 the slave answers zero-wait OKAY
``s2_error_second``,             AHB-Lite: ERROR is a two-cycle response, HREADY low then high;
``s2_error_first_before``        OKAY otherwise, with any HREADY
================================ ============================================================

No zero-wait assumption and no assumption on ``cg_en`` is used. The abort-to-idle assertion
qualifies itself: an abort is measured only when HREADY was high for BURST_MAX + 4 cycles before
it and stays high until ``busy`` falls. A tenure with wait states that began earlier has then at
most BURST_MAX beats left, each completing in one ready cycle, so it has ended before the abort;
what is measured is the zero-wait figure of :doc:`latency`. ``cg_en`` is free in every cycle, so
the bound is proven for every pattern of the gating. The bound is kept in one function of the
checker: 2D + 1 at NREQ 1, max(2D + 1, T + D) at NREQ 2 and above (D = GATE_DIV, T = BURST_MAX +
1). This bench is at NREQ 1: L_AI = 3, 5 and 17 at GATE_DIV 1, 2 and 8.

Properties
----------

Channel checker: reset state; the error table (``done`` xor ``error``, status class; the CHECK
cycle after an accepted start, busy, with no request and no bus traffic, and CHECK in no other
cycle; the validation ending two cycles after the start with the status of the first failing
check on the registered command, ABORTED for an abort in the start cycle or in CHECK; otherwise
``busy`` and RD_REQ two cycles after the start and the requester in REQ one cycle later unless an
abort came; a start in CHECK ignored and flagged; ``busy`` rises only after an accepted start; the
ending of a running transfer with status BUS_ERROR over ABORTED over OK; levels hold until the
next accepted start; ``start_ignored`` set, cleared and held); not busy means no request, no
ownership, no bus traffic and idle control and master; the handshake outputs; no request with an
abort high, remembered or taken at the start; control state 0 to 5; AHB-Lite master rules (no
BUSY, IDLE unless owning, ownership covers the data phase, address and control held while HREADY
is low, HWDATA held through wait states, IDLE in the second ERROR cycle and the error ending the
cycle after it, NONSEQ first then SEQ with the address up by WB and the same HBURST and HWRITE,
beats at most and exactly as HBURST says unless an abort or an ERROR cut the burst, INCR only for
counts with no fixed-length type, no SEQ beat at a 1 KB boundary, word alignment, HSIZE the word,
HPROT ZDMA_HPROT_DATA); the chunk plan (the first beat of each burst at the next source or
destination address with the HBURST of N = min(left, BURST_MAX, words to the next 1 KB of each
address) and N > 0, each burst closing with its N beats unless an abort or an ERROR cut it, and an
OK ending only with no word left); aborts (no new address phase once an abort is remembered, the
ending the cycle after an abort before the sample, the grant handed back in one OWN cycle and done
ABORTED two cycles after the grant); abort-to-idle within L_AI; a tenure of at most BURST_MAX + 1
ready cycles (the arbiter bench's tenure bound T at zero wait).

Pair checker (written with the arbiter's bench): no stuck requester, one owner and one grant, the
pair invariants, and L_RG given tenures of at most T cycles.

Strengthening invariants of the chunk plan, asserted in the bench and proven with the rest (never
assumed). They read the units' registers by hierarchical name:

======================== ====================================================================
invariant                content
======================== ====================================================================
``a_inv_copy``           in CHECK and every tenure state the checker's next source, next
                         destination and words left equal the control's registers, and its
                         direction the control's
``a_inv_left``           words are left in every tenure state
``a_inv_abort``          while busy, the control's remembered abort is the checker's (abort in
                         the start cycle included)
``a_inv_error``          an ERROR seen by the checker is the master's, in a tenure state
``a_inv_data_phase``     the master's data phase is the checker's
``a_inv_master_tenure``  the master is out of IDLE only in a tenure; HTRANS is not IDLE exactly
                         in its address state
``a_inv_own``            the requester owns the bus exactly in the control's tenure states
``a_inv_tenure_open``    in a tenure the checker's burst is open, with a beat accepted once the
                         master has left its address state
``a_inv_master_first``   the first beat carries the control's address, direction, HBURST and
                         beat count
``a_inv_master_beats``   later beats: beats accepted, the one on the bus and those to come make
                         the burst's planned beats
``a_inv_master_last``    after the last address phase every planned beat was issued, unless an
                         abort or an ERROR cut the burst
======================== ====================================================================

The checker advances its copy of source, destination and words left by N after each chunk's
write burst, as the control does; with that, ``a_inv_copy`` is a set of plain register equalities,
which abc pdr decides. It also keeps each burst's planned beats from its first beat, so the beat
count of a burst is checked against a register.

Covers, all reached: every state of the transfer control (CHECK included) and of the AHB master
and their transitions; each burst type (INCR4/8/16 where BURST_MAX allows); read and write bursts;
a burst cut by the 1 KB boundary; a write wait state; ERROR on the first beat and on a later beat
and the next address phase shown in the first ERROR cycle; every ending and status; a start
ignored, and a start in CHECK; an abort in the start cycle, in CHECK, and in CHECK with a
validation error that wins; an abort in every requester phase; an abort on the last beat of
INCR16; a grant handed back; the longest tenure; abort-to-idle reaching L_AI exactly (the bound
is tight); an abort taken in a cycle with the step enable low (bench cover, GATE_DIV above 1);
grant given, abort taken and burst done.

Results as run
--------------

Corners: HDATA_W 32 and 64 (``w32``, ``w64``) by GATE_DIV 1, 2, 8 (``d1``, ``d2``, ``d8``),
BURST_MAX 16, COUNT_W 16; extra corner BURST_MAX 4 (``b4``). Yosys 0.69 with ``read_slang``,
ABC as shipped with it, Yices.

``make BUILD=<build> FORMAL_JOBS=2 formal-chan`` on a shared 8-core machine: 23 min 30 s wall for
the whole target, ``PASS formal-chan``. Times are per task, wall clock, two tasks at a time.

============= ============ ============================== ====== ======
task          engine       properties                     result time
============= ============ ============================== ====== ======
prv_w32_d1    abc pdr      65 proven                      PASS   281 s
prv_w32_d2    abc pdr      65 proven                      PASS   491 s
prv_w32_d8    abc pdr      65 proven                      PASS   450 s
prv_w64_d1    abc pdr      65 proven                      PASS   413 s
prv_w64_d2    abc pdr      65 proven                      PASS   463 s
prv_w64_d8    abc pdr      65 proven                      PASS   452 s
prv_w32_d2_b4 abc pdr      65 proven                      PASS   126 s
kin_w32_d1    smtbmc yices 6 proven, k-induction          PASS   2 s
kin_w32_d2    smtbmc yices 6 proven, k-induction          PASS   2 s
kin_w32_d8    smtbmc yices 6 proven, k-induction          PASS   2 s
kin_w64_d1    smtbmc yices 6 proven, k-induction          PASS   2 s
kin_w64_d2    smtbmc yices 6 proven, k-induction          PASS   2 s
kin_w64_d8    smtbmc yices 6 proven, k-induction          PASS   2 s
cov_w32_d1    smtbmc yices 66 reached                     PASS   20 s
cov_w32_d2    smtbmc yices 67 reached                     PASS   18 s
cov_w32_d8    smtbmc yices 67 reached                     PASS   21 s
cov_w64_d1    smtbmc yices 66 reached                     PASS   16 s
cov_w64_d2    smtbmc yices 67 reached                     PASS   17 s
cov_w64_d8    smtbmc yices 67 reached                     PASS   16 s
cov_w32_d2_b4 smtbmc yices 64 reached                     PASS   15 s
============= ============ ============================== ====== ======

A prove task holds 47 channel-checker assertions, 7 of the pair checker (``a_no_stuck``, one
owner, one grant, the invariants and L_RG) and the 11 bench invariants. Three channel assertions
(``a_hsize_word``, ``a_own_state``, ``a_req_state``) are reduced to constant true by Yosys before
the proof, so they hold by construction and get no row. The chunk-plan assertions are the last to
be decided: at the defaults' width (``prv_w32_d2``) ``a_plan_first_beat`` and
``a_run_ok_all_copied`` at 447 s and ``a_plan_beats`` at 491 s; at ``prv_w64_d8`` at 408 s and
451 s. ``a_abort_to_idle`` took 11 s to 173 s. The k-induction tasks prove ``a_no_stuck`` and the
pair invariants (depth 12, which succeeds at every corner); the channel's bus assertions and the
bench invariants are left out of them, since a slave may stall for any number of cycles. At
GATE_DIV 1 the step-enable-low cover is left out (unreachable); at BURST_MAX 4 the INCR8 and
INCR16 covers do not exist. ``c_abort_to_idle_tight`` is reached at every corner: L_AI is tight at
NREQ 1.

Reductions and what is not proven
---------------------------------

- This bench is at NREQ 1, where L_AI = 2D + 1. The NREQ 2 and above form, max(2D + 1, T + D),
  is asserted by the same checker on the subsystem bench; its results are on
  :doc:`results_formal_top`.
- No reduction of widths: 32-bit addresses, COUNT_W 16 and the full buffer in every run.
  BURST_MAX 4 is an extra corner, not a replacement.
- "Every accepted start ends" is proven in its safety form (at most one ending, its form and its
  cycle for the validation endings, and an abort forcing the ending within L_AI); that a transfer
  without abort ends is not a bounded property (the slave may stall) and is not claimed.
- Cover runs remove the assertions (proven by the prove runs) and leave out covers that cannot be
  reached by construction: the step-enable-low cover at GATE_DIV 1, the pair checker's ``stuck``
  cover (unreached, proven by the assertion) and its arbiter-FSM covers (the arbiter bench's).

Checks of the benches
---------------------

Run by hand on copies of the tree, not part of the target: deliberate test bugs, each in a copy,
each made ``prv_w32_d2`` fail, with the assertion named (abc pdr stops at the first failure).

============================================================ ======================== =====
change (in a copy)                                           failing assertion        step
============================================================ ======================== =====
destination advanced one word too many after a chunk         ``a_inv_copy``           18
the same, bench invariants left out                          ``a_plan_first_beat``    37
destination room to the 1 KB boundary one word too large     ``a_inv_master_beats``   10
the same, bench invariants left out                          ``a_no_kb_cross``        18
an abort in the CHECK cycle not taken by validation          ``a_check_ending``       4
checker bound L_AI - 1 instead of L_AI                       ``a_abort_to_idle``      11
============================================================ ======================== =====

Observations on the specification
---------------------------------

- An abort mid-burst ends an INCR4/8/16 burst early with IDLE. The specification asks for it; an
  AHB-Lite slave that relies on fixed-length bursts completing would see a short burst. The checker
  allows a short fixed-length burst only after an abort or an ERROR.
- An abort in the very cycle of the grant is not placed by the error table (before the grant, or
  mid-burst). The checker accepts either: the grant handed back, or beat 0 issued and the burst
  ended after it.
