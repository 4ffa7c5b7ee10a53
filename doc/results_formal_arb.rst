Arbiter and request handshake: formal results
=============================================

Results as run by ``make formal-arb`` on the bench in ``formal/arb``, with Yosys 0.69
(``read_slang``), SBY 0.68, ABC as shipped with Yosys, Yices 2.7.0 and Bitwuzla 0.8.2. The target
prints the full table and keeps it in ``build/formal-arb/runs/results.txt``; the tables below
condense it. Times are wall-clock seconds of each SymbiYosys run, two runs at a time
(``FORMAL_ARB_JOBS=2``) on a shared machine; the whole target took 18 min 41 s, and all 120 rows
of its table passed.

The bench
---------

The top is the test wrapper ``zdma_arb_pair`` (NREQ ``zdma_req_hs`` requesters and one
``zdma_arb``), read with ``read_slang``. Its channel-side inputs ``need``, ``abort``, ``burst_end``
and ``cg_en`` are free. Three checkers are bound: ``sva/zdma_req_hs_chk.sv`` to every requester,
``sva/zdma_arb_chk.sv`` to the arbiter and ``sva/zdma_pair_chk.sv`` (generic vectors) to the
wrapper. Each property is a clocked ``assert property`` of one expression with
``disable iff (!rst_n)``, history in helper registers; Verilator reads the same text.

The assumptions, all of them, in ``formal/arb/zdma_arb_env.sv``:

==== ===================================================================== ====================
id   assumption                                                            rule
==== ===================================================================== ====================
F1   ``rst_n`` low in step 0, high afterwards                              reset in step 0
F2   latency runs only: an owner's ``burst_end`` comes in its T-th cycle   the channel's tenure
     of ownership at the latest, T = BURST_MAX + 1                         at a zero-wait slave
==== ===================================================================== ====================

Cover runs compile the assertions out (``ZDMA_CHK_NO_ASSERT``), so that no assertion acts as a
constraint on the traces, and carry the ordinary-activity covers (grant given, abort taken, burst
done) that must be reached: a strangled environment cannot produce them (*Ordinary-activity covers
and over-constraint*). Steps count from the reset step 0; a clocked property reports in the step
after the cycle it samples.

Assertions and the rows of the verification plan:

===== ======================================================================================
row   assertions (checker)
===== ======================================================================================
A1    ``a_no_stuck`` (pair): no requester in WAIT with ``pending`` and ``taken`` both clear
A2    ``a_own_onehot`` (pair), ``a_gnt_onehot`` (arbiter and pair)
A3    ``a_gnt_rule``, ``a_taken_rule`` (arbiter): ``gnt`` and ``taken`` equal their equations
A4    ``a_pending_rule`` (arbiter): cancel, else request, else grant, else hold; 0 after reset
A5    ``a_rr_sample``, ``a_rr_hold`` (arbiter): winner and pointer at the sample, held otherwise
A6    ``a_gated_frozen``, ``a_state_next``, ``a_step_phase`` (arbiter): nothing gated moves after
      a cycle with ``step_en`` low; the state table; ``step_en`` and ``phase`` follow the
      step-enable table
A7    ``a_latency_rg`` (pair, one per requester): request-to-grant at most L_RG
A8    I2 ``a_own_not_pending``; I3 ``a_own_onehot``, ``a_own_state``; I4 ``a_winner_range``,
      ``a_pointer_range``, ``a_phase_range``, ``a_state_legal``; I5 ``a_own_not_pending``,
      ``a_idle_pending_not_own``;
      also ``a_own_not_taken`` (an owner is never sampled) and ``a_req_state`` (pair)
table ``a_hs_next``, ``a_hs_req``, ``a_hs_cancel``, ``a_hs_own``, ``a_hs_grant_take``
      (requester): the requester table and its outputs
===== ======================================================================================

``!stuck`` with every assertion
-------------------------------

One run per corner and engine holds A1 to A6 and A8 at once (every assertion is proven; none is
assumed). k-induction is smtbmc with Yices, mode prove, k = 8.

==== ======== ======= ==== =========== ====
NREQ GATE_DIV abc pdr time k-induction time
==== ======== ======= ==== =========== ====
1    1        PASS    0    PASS        0
1    2        PASS    0    PASS        0
1    8        PASS    0    PASS        0
4    1        PASS    1    PASS        1
4    2        PASS    1    PASS        0
4    8        PASS    1    PASS        1
16   1        PASS    3    PASS        2
16   2        PASS    3    PASS        2
16   8        PASS    3    PASS        1
==== ======== ======= ==== =========== ====

cover(stuck)
------------

Mode cover, depth 40, smtbmc with Bitwuzla (the faster solver for a cover that must run to full
depth), assertions compiled out. ``cover(stuck)`` must stay unreached and
the activity covers must be reached (reported step).

==== ======== ============ =========== =========== ========== ====
NREQ GATE_DIV cover(stuck) grant given abort taken burst done time
==== ======== ============ =========== =========== ========== ====
1    1        unreached    6           4           8          1
1    2        unreached    6           4           8          1
1    8        unreached    6           4           8          2
4    1        unreached    6           4           8          4
4    2        unreached    6           4           8          5
4    8        unreached    6           4           8          6
16   1        unreached    6           4           8          19
16   2        unreached    6           4           8          20
16   8        unreached    6           4           8          24
==== ======== ============ =========== =========== ========== ====

State and branch covers
-----------------------

Mode cover, depth 40, smtbmc with Yices, assertions compiled out: every state and transition of
the requester (each instance) and of the arbiter, the step-enable holds, the divider phases, the
round-robin branches and each requester winning a sample and taking a grant, the pending-bit
priorities, an abort taken in every divider phase and in a cycle with ``step_en`` low, a dropped
grant, all requesters pending at once, a request the latency bound applies to, and the activity
covers.

Points count cover instances, the activity covers included; "last step" is the deepest
reached cover.

==== ======== ====== ======= ========= ========= =========== =========== ========== ====
NREQ GATE_DIV points reached unreached last step grant given abort taken burst done time
==== ======== ====== ======= ========= ========= =========== =========== ========== ====
1    1        52     45      7         21        6           4           8          5
1    2        55     53      2         22        6           4           8          8
1    8        67     65      2         28        6           4           8          7
4    1        121    116     5         21        6           4           8          23
4    2        124    124     0         22        6           4           8          21
4    8        136    136     0         28        6           4           8          26
16   1        397    392     5         21        6           4           8          177
16   2        400    400     0         22        6           4           8          165
16   8        412    412     0         28        6           4           8          231
==== ======== ====== ======= ========= ========= =========== =========== ========== ====

Covers that stay unreached, each ruled out by assertions proven at the same corner by both
engines (table above):

================================== ========== ================================================
cover                              corners    proven assertions that rule it out
================================== ========== ================================================
``c_arb_hold_idle``, ``_sample``,  GATE_DIV 1 ``a_step_phase``, ``a_phase_range``: ``phase`` is
``_grant``; ``c_abort_step_low``              0, so ``step_en`` is high in every cycle
``c_phase_restart``                GATE_DIV 1 ``a_phase_range``: ``phase`` is always 0
``c_rr_wrap``                      NREQ 1     ``a_pointer_range``: the pointer is always 0
``c_arb_grant_grant``              NREQ 1     ``a_taken_rule``, ``a_winner_range``,
                                              ``a_own_not_taken``, ``a_state_next``: in GRANT
                                              the only requester is taken, so nobody owns
                                              and GRANT always steps to IDLE
================================== ========== ================================================

``c_pending_left_req`` (a pending bit left by an abort in REQ after a stale sample, seen with the
arbiter IDLE and the requester back in REQ) exists only for GATE_DIV above 1, where it is reached
at step 8; with every cycle enabled the arbiter samples such a bit before the requester returns
to REQ.

Request-to-grant latency
------------------------

A7 counts, per requester, the cycles from REQ; in WAIT the count may not exceed L_RG of
:doc:`latency`. It applies to a request when ``cg_en`` was high for the T + GATE_DIV cycles before
the request and stays high to the grant, and no tenure in the wait exceeds T. The run holds A7 with
every other assertion and assumption F2, engine abc pdr.

==== ======== ========= ==== ======= ====
NREQ GATE_DIV BURST_MAX L_RG abc pdr time
==== ======== ========= ==== ======= ====
1    1        16        3    PASS    0
1    2        16        6    PASS    0
1    8        16        24   PASS    2
4    1        16        71   PASS    118
4    2        1         24   PASS    7
4    2        4         24   PASS    15
4    2        16        70   PASS    701
4    8        1         96   PASS    403
16   1        1         48   PASS    193
==== ======== ========= ==== ======= ====

Undecided, and so kept out of ``make formal-arb``: ``make formal-arb-extra`` runs them and fails
while they stay undecided. As run: abc pdr at NREQ 4, GATE_DIV 8, BURST_MAX 16 (L_RG 96) and at
NREQ 16, GATE_DIV 2, BURST_MAX 16 (L_RG 286) reached the 900 s limit (TIMEOUT, 901 s each);
k-induction (smtbmc Yices, k = 30) of A7 at the defaults returns UNKNOWN in 3 s, as the wait
counters admit unreachable states that no induction depth of this order excludes. A7 is
therefore proven by abc pdr only, at the corners of the table, and undecided at every other
corner.

Notes
-----

- The premise of the latency figures, ``cg_en`` high from T + D cycles before the request, is the
  condition under which A7 applies the bound. Without it, with ``cg_en`` high from the request to
  the grant only, abc pdr found a wait of 71 at the defaults (a development run of this bench, not
  a target): ``cg_en`` low makes every cycle enabled, requester 3 takes a grant in step 11 and
  requester 1 is sampled in step 12, one cycle later instead of D; ``cg_en`` is high from step 12;
  requester 0 requests in step 13; grants follow in steps 30 (requester 1, 17 cycles after the
  request where the derivation allows P - D = 16), 48, 66 and 84 (requester 0).
- I5 is asserted as its state part: no pending bit for a requester in OWN (``a_own_not_pending``,
  and ``a_idle_pending_not_own`` with the arbiter IDLE). A requester back in REQ with its pending
  bit still set and the arbiter IDLE is reachable for GATE_DIV above 1 (``c_pending_left_req``).
