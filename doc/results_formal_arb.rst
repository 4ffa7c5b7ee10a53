Arbiter and request handshake: formal results
=============================================

Results as run by ``make formal-arb`` on the bench in ``formal/arb``, with Yosys 0.69
(``read_slang``), SBY 0.68, ABC as shipped with Yosys, Yices 2.7.0 and Bitwuzla 0.8.2. The target
prints the full table and keeps it in ``build/formal-arb/runs/results.txt``; the tables below
condense it. Times are wall-clock seconds of each SymbiYosys run, two runs at a time
(``FORMAL_ARB_JOBS=2``) on a shared machine; the whole target took @TOTAL@.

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
      ``a_pointer_range``, ``a_phase_range``, ``a_state_legal``; I5 ``a_idle_pending_not_own``;
      also ``a_own_not_taken`` (an owner is never sampled) and ``a_req_state`` (pair)
table ``a_hs_next``, ``a_hs_req``, ``a_hs_cancel``, ``a_hs_own``, ``a_hs_grant_take``
      (requester): the requester table and its outputs
===== ======================================================================================

``!stuck`` with every assertion
-------------------------------

One run per corner and engine holds A1 to A6 and A8 at once (every assertion is proven; none is
assumed). k-induction is smtbmc with Yices, mode prove, k = 8.

@PROVE_TABLE@

cover(stuck)
------------

Mode cover, depth 40, smtbmc with Bitwuzla (it decides the one unreachable cover in seconds where
Yices takes minutes at NREQ 16), assertions compiled out. ``cover(stuck)`` must stay unreached and
the activity covers must be reached (reported step).

@STUCK_TABLE@

State and branch covers
-----------------------

Mode cover, depth 40, smtbmc with Yices, assertions compiled out: every state and transition of
the requester (each instance) and of the arbiter, the step-enable holds, the divider phases, the
round-robin branches and each requester winning a sample and taking a grant, the pending-bit
priorities, an abort taken in every divider phase and in a cycle with ``step_en`` low, a dropped
grant, all requesters pending at once, a request the latency bound applies to, and the activity
covers.

@FSM_TABLE@

Covers that stay unreached, each ruled out by assertions proven at the same corner by both
engines (table above):

=================================== ========== =========================================================
cover                               corners    proven assertions that rule it out
=================================== ========== =========================================================
``c_arb_hold_idle``, ``_sample``,   GATE_DIV 1 ``a_step_phase``, ``a_phase_range``: ``phase`` is 0, so
``_grant``; ``c_abort_step_low``               ``step_en`` is high in every cycle
``c_phase_restart``                 GATE_DIV 1 ``a_phase_range``: ``phase`` is always 0
``c_rr_wrap``                       NREQ 1     ``a_pointer_range``: the pointer is always 0
``c_arb_grant_grant``               NREQ 1     ``a_taken_rule``, ``a_winner_range``, ``a_own_not_taken``,
                                               ``a_state_next``: in GRANT the only requester is taken, so
                                               nobody owns and GRANT always steps to IDLE
=================================== ========== =========================================================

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

@LATENCY_TABLE@

Not converged, not in the target: abc pdr at NREQ 4, GATE_DIV 8, BURST_MAX 16 (L_RG 96) hit its
900 s limit (TIMEOUT); NREQ 16 at GATE_DIV 2 (L_RG 286) @N16_NOTE@. k-induction (smtbmc Yices,
k = 30) of A7 at the defaults returns UNKNOWN in 3 s: the wait counters admit unreachable states
that no depth of this order excludes.

Findings
--------

- L_RG needs ``cg_en`` high before the request too. With the qualification "``cg_en`` high from
  the request to the grant" only, abc pdr found a trace at the defaults with a wait of 71 > 70:
  with ``cg_en`` low every cycle is enabled, requester 3 takes a grant in step 11 and requester 1
  is sampled in step 12, one cycle later, not D; ``cg_en`` is high from step 12; requester 0
  requests in step 13; grants follow in steps 30 (requester 1, 17 cycles after the request where
  the derivation allows P - D = 16), 48, 66 and 84 (requester 0). The checker therefore applies
  the bound only to requests with ``cg_en`` high for T + GATE_DIV cycles before them, which the
  proof above covers.
- Invariant I5 as written in :doc:`handshake` ("a pending bit belongs to a requester in WAIT or
  IDLE") is false for REQ: with GATE_DIV above 1 a requester can be back in REQ with its pending
  bit still set and the arbiter IDLE (``c_pending_left_req``, reached). The checker asserts the
  part that holds, never OWN.
