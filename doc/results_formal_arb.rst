Arbiter and request handshake: formal results
=============================================

Results as run by ``make formal-arb`` on the bench in ``formal/arb``, with Yosys 0.69
(``read_slang``), SBY 0.68, ABC as shipped with Yosys, Yices 2.7.0 and Bitwuzla 0.8.2. The target
prints the full table and keeps it in ``build/formal-arb/runs/results.txt``; the tables below
condense it. Times are wall-clock seconds of each SymbiYosys run, two runs at a time
(``FORMAL_JOBS=2``) on a shared machine; the whole target took 16 min 26 s, and all 132 rows
of its table passed. ``make formal-arb-extra`` runs the latency runs kept outside (see
*Request-to-grant latency*).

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
F2   latency and L_RG cover runs only: an owner's ``burst_end`` comes in   the channel's tenure
     its T-th cycle of ownership at the latest, T = BURST_MAX + 1          at a zero-wait slave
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
A6    ``a_gated_frozen``, ``a_state_next``, ``a_phase_next``, ``a_step_phase``,
      ``a_phase_div1`` (arbiter): nothing gated moves after a cycle with ``step_en`` low; the
      state table; the ``phase`` port is 0 after reset, then 0 after a cycle with ``cg_en`` low
      and one on otherwise, wrapping at GATE_DIV-1; ``step_en == (phase == 0)``; ``phase`` is
      always 0 at GATE_DIV 1
A7    ``a_latency_rg`` (pair, one per requester): request-to-grant at most L_RG, for every
      pattern of ``cg_en``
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
1    1        PASS    2    PASS        2
1    2        PASS    2    PASS        1
1    8        PASS    2    PASS        1
4    1        PASS    3    PASS        2
4    2        PASS    3    PASS        2
4    8        PASS    3    PASS        2
16   1        PASS    10   PASS        5
16   2        PASS    10   PASS        5
16   8        PASS    10   PASS        6
==== ======== ======= ==== =========== ====

cover(stuck)
------------

Mode cover, depth 40, smtbmc with Bitwuzla (the faster solver for a cover that must run to full
depth), assertions compiled out. ``cover(stuck)`` must stay unreached and
the activity covers must be reached (reported step).

==== ======== ============ =========== =========== ========== ====
NREQ GATE_DIV cover(stuck) grant given abort taken burst done time
==== ======== ============ =========== =========== ========== ====
1    1        unreached    6           4           8          2
1    2        unreached    6           4           8          3
1    8        unreached    6           4           8          3
4    1        unreached    6           4           8          9
4    2        unreached    6           4           8          12
4    8        unreached    6           4           8          14
16   1        unreached    6           4           8          52
16   2        unreached    6           4           8          55
16   8        unreached    6           4           8          61
==== ======== ============ =========== =========== ========== ====

State and branch covers
-----------------------

Mode cover, depth 40, smtbmc with Yices, assertions compiled out: every state and transition of
the requester (each instance) and of the arbiter, the step-enable holds, the divider phases, the
round-robin branches and each requester winning a sample and taking a grant, the pending-bit
priorities, an abort taken in every divider phase and in a cycle with ``step_en`` low, a dropped
grant, all requesters pending at once, a request the latency bound applies to, a grant within
the bound to a request whose wait saw ``cg_en`` switch, and the activity covers.

Points count cover instances, the activity covers included; "last step" is the deepest
reached cover.

==== ======== ====== ======= ========= ========= =========== =========== ========== ====
NREQ GATE_DIV points reached unreached last step grant given abort taken burst done time
==== ======== ====== ======= ========= ========= =========== =========== ========== ====
1    1        53     46      7         8         6           4           8          5
1    2        56     54      2         8         6           4           8          6
1    8        68     66      2         9         6           4           8          6
4    1        122    117     5         10        6           4           8          16
4    2        125    125     0         10        6           4           8          17
4    8        137    137     0         10        6           4           8          18
16   1        398    393     5         10        6           4           8          168
16   2        401    401     0         10        6           4           8          128
16   8        413    413     0         10        6           4           8          133
==== ======== ====== ======= ========= ========= =========== =========== ========== ====

Covers that stay unreached, each ruled out by assertions proven at the same corner by both
engines (table above):

================================== ========== ================================================
cover                              corners    proven assertions that rule it out
================================== ========== ================================================
``c_arb_hold_idle``, ``_sample``,  GATE_DIV 1 ``a_phase_div1``, ``a_step_phase``: ``phase``
``_grant``; ``c_abort_step_low``              is 0, so ``step_en`` is high in every cycle
``c_phase_restart``                GATE_DIV 1 ``a_phase_div1``: ``phase`` is always 0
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

A7 counts, per requester, the cycles from REQ; in every WAIT cycle the count may not exceed
L_RG. The bound applies for every pattern of ``cg_en``: its only premise is the tenure length,
and a request whose wait sees a tenure over T cycles is void. L_RG is computed in one place, in
the pair checker, from D = GATE_DIV, B = BURST_MAX, N = NREQ and T = B + 1:

- P = max(3D, T + D), the longest round: sample, GRANT and grant pulse, or the owner's release
  just missed by an enabled cycle, the next one up to D later;
- F = max(3D, T + D - 1) for N >= 4 and for N = 3 with D >= 2, else 3D, the first round;
- L_RG = (N - 1) * P + F; 75 at the defaults (N 4, D 2, B 16).

The bench reads L_RG from the checker (slang's elaborated parameters) for its labels and depths.
Each latency run holds A7 with every other assertion and assumption F2, engine abc pdr. A cover
run of its own (mode cover, smtbmc Yices, assertions compiled out, F2 assumed) asks for a grant
taken exactly L_RG cycles after its request (``c_latency_rg_reached``), at a depth of
L_RG + 4D + 8 steps; where it is reached the bound is exact.

==== ======== ========= ==== ======= ==== ================ ====
NREQ GATE_DIV BURST_MAX L_RG abc pdr time cover of L_RG     time
==== ======== ========= ==== ======= ==== ================ ====
1    1        16        3    PASS    1    reached, step 6  1
1    2        16        6    PASS    1    reached, step 9  1
1    8        16        24   PASS    1    reached, step 27 2
2    2        16        25   PASS    6    reached, step 28 3
3    1        16        39   PASS    23   reached, step 42 10
3    2        16        56   PASS    43   reached, step 63 124
4    1        16        71   PASS    227  not run          -
4    2        1         24   PASS    5    reached, step 27 7
4    2        4         27   PASS    9    reached, step 30 7
4    2        16        75   PASS    94   reached, step 82 681
4    8        1         96   PASS    111  not run          -
4    8        16        99   PASS\*  242  not run          -
16   1        1         48   PASS    205  not run          -
==== ======== ========= ==== ======= ==== ================ ====

\* with the lemmas below. Where the cover is reached, the proof and the cover together give
L_RG exactly: 75 at the defaults, and at NREQ 3 39 at GATE_DIV 1 (first round 3D) and 56 at
GATE_DIV 2 (first round T + D - 1). The cover at the defaults is run by
``make formal-arb-extra`` (681 s); the covers at the corners marked "not run" were not run, as
their L_RG exceeds 60 cycles or NREQ is 16, and the cover run would be longer still.

Lemmas (``ZDMA_CHK_LATENCY_INV``, in the pair checker, each an assertion proven in the same run;
nothing is assumed beyond F1 and F2):

- ``a_lat_tenure_within``: no tenure exceeds T cycles, so ``a_lat_not_void``: no wait is void;
- ``a_lat_cnt_wait``: a requester's count is zero outside WAIT;
- ``a_lat_phase_seen``: the cycles since the last enabled cycle stay below GATE_DIV;
- ``a_lat_busy_tenure``: with the arbiter in SAMPLE or GRANT an owner is in its second cycle or
  later; ``a_lat_idle_owner``: with the arbiter IDLE the owner is the last winner;
- ``a_lat_progress`` (one per requester, where F >= P - 1): in WAIT, the count, plus the worst
  time W to the next grant pulse (from the arbiter state, the cycles to the next enabled cycle
  and the owner's remaining tenure), plus P for each grant the round robin may still give
  before this requester's (the winner's, if another, and one per index from the search start
  up to this requester), is at most L_RG.

The progress lemma is the latency derivation stated as an invariant; it implies A7.

Kept out of ``make formal-arb``, in ``make formal-arb-extra`` (30 min 5 s, 1 row of 5 passed:
the cover above), which fails while any of them is undecided:

==== ======== ========= ==== ============================== ======== ====
NREQ GATE_DIV BURST_MAX L_RG run                            result   time
==== ======== ========= ==== ============================== ======== ====
4    2        16        75   k-induction, smtbmc Yices k=30 UNKNOWN  5
4    8        16        99   abc pdr, no lemmas             TIMEOUT  901
16   2        16        303  abc pdr, no lemmas             TIMEOUT  901
16   2        16        303  abc pdr, with the lemmas       TIMEOUT  901
==== ======== ========= ==== ============================== ======== ====

k-induction returns UNKNOWN as the wait counts admit unreachable states that no induction depth
of this order excludes. At NREQ 4, GATE_DIV 8, BURST_MAX 16 abc pdr decides A7 only with the
lemmas. A7 is therefore proven by abc pdr at the 13 corners of the first table and undecided at
NREQ 16, GATE_DIV 2, BURST_MAX 16, with and without the lemmas; the unit tests check it there in
simulation.

Not run
-------

- A7 at the parameter corners not in the tables above. At NREQ 16, BURST_MAX 16 with GATE_DIV 1
  and 8 (L_RG 287 and 399) abc pdr with the lemmas was run once, as ``make formal-arb-extra``'s
  rows ``latency_pdr_inv_n16_d1_b16`` and ``latency_pdr_inv_n16_d8_b16``: both timed out at
  900 s (undecided).
- The lemmas at corners other than NREQ 4, GATE_DIV 8, BURST_MAX 16 and NREQ 16, GATE_DIV 2,
  BURST_MAX 16.

Notes
-----

- The previous form of A7 applied only with ``cg_en`` high from T + D cycles before the request;
  it is replaced by the bound for every pattern of ``cg_en``, whose round P = max(3D, T + D)
  covers an enabled cycle placed by a ``cg_en`` switch just before the owner's release.
- I5 is asserted as its state part: no pending bit for a requester in OWN (``a_own_not_pending``,
  and ``a_idle_pending_not_own`` with the arbiter IDLE). A requester back in REQ with its pending
  bit still set and the arbiter IDLE is reachable for GATE_DIV above 1 (``c_pending_left_req``).
