Scatter-gather fetcher: formal results
======================================

Results of ``make formal-sg`` and ``make formal-sg-ci`` as run on the bench in ``formal/sg``, with
Yosys 0.69 (``read_slang``), SBY 0.68, ABC as shipped with Yosys and Yices 2.7.0. Both targets use
the channel bench's runner (``formal/chan/run_sby.py``): one row per property and one per task,
and ``PASS`` only when every task ended PASS and every property in it was proven or reached; a
time-out, UNKNOWN, ERROR or a missing status fails. Every figure below names the target that
measured it.

The bench
---------

``formal/sg/zdma_sg_fv.sv``: ``zdma_sg`` with the real ``zdma_chan`` behind it (COUNT_W 16), both
on one ``zdma_arb`` at NREQ 2, requester 0 the fetcher and requester 1 its channel, their AHB-Lite
outputs through ``zdma_ahb_mux`` onto one master port and one slave. ``head_addr``, ``start``,
``abort``, ``cg_en``, HRDATA, HREADY and HRESP are free inputs in every cycle; the channel's pins
are the fetcher's. Nothing of the descriptors is narrowed: source, destination, count, flags and
next pointer are whatever the slave returns, so misaligned and out-of-range copies, zero counts,
misaligned pointers and chains through any address are all inside the proofs.

Assumptions, each named for its rule, and nothing else (``formal/chan/zdma_ahb_slave_env.sv``, the
channel and top benches' slave environment, on the shared port):

================================ ============================================================
assumption                       rule
================================ ============================================================
``f1_reset_step0``               reset in step 0; ``rst_n`` is free afterwards, so a reset in
                                 operation is part of every proof
``s1_idle_okay``                 AHB-Lite: with no data phase in progress the slave answers
                                 zero-wait OKAY
``s2_error_second``,             AHB-Lite: ERROR is a two-cycle response, HREADY low then high;
``s2_error_first_before``        OKAY otherwise, with any number of wait states
================================ ============================================================

No bound on wait states is assumed: every property proven here is a safety property.

Checkers, each read with the bench and bound by its own file or instantiated by the bench:

=============================== ==============================================================
checker                         where
=============================== ==============================================================
``sva/zdma_sg_chk.sv``          bound to ``zdma_sg`` (pins only): the walk, its endings, the
                                channel side, the jobs, ``completed`` and ``irq``, the AHB-Lite
                                master rules on the fetcher's own port
``sva/zdma_req_hs_chk.sv``      bound to both requesters (the fetcher's and the channel's)
``sva/zdma_arb_chk.sv``         bound to the arbiter
``sva/zdma_pair_chk.sv``        instantiated by the bench on the arbiter's vectors at NREQ 2:
                                ``a_no_stuck`` and the pair invariants; in the ``lat`` tasks
                                also ``a_latency_rg`` for both requesters, with T =
                                max(BURST_MAX, B_F) + 1 (B_F 4 at HDATA_W 32, 2 at 64)
bench lemmas                    ``a_no_req_taken``, ``a_no_stale_pending`` (below)
bench bound                     ``a_walk_abort_to_idle`` in the ``ai`` tasks (below)
=============================== ==============================================================

Tasks: ``prv`` proves every assertion of every checker and the bench lemmas with abc pdr;
``ci`` is CI's subset of ``prv`` (below); ``lat`` proves the request-to-grant bound of the pair
checker, and ``ai`` the walk's abort-to-idle bound, each with the pair, arbiter and requester
checkers; ``kin`` proves no stuck requester, the pair invariants and the arbiter and requester
checkers by k-induction (depth 12), the fetcher's checker and the bench lemmas removed (they
need the walk's history and are not k-inductive); ``cov`` reaches every cover with smtbmc and
Yices, assertions removed, to depth 75; ``cov_tight`` reaches the abort-to-idle bound (below).

Limits of the bench
-------------------

What the bench narrows, and so what the proofs do not cover:

- NREQ 2 only: the fetcher and its own channel, no plain channels beside them (the system test
  ``sg_sys_*`` puts more channels on the arbiter).
- The channel at BURST_MAX 2 (every corner) and BURST_MAX 4 (``w32_d2_b4``); not 8 or 16. The
  fetcher's own tenure does not depend on it (INCR4 or two-beat INCR, and SINGLE).
- GATE_DIV 1 and 2, and 8 for the abort-to-idle bound only. ``cg_en`` is free, so every pattern
  of the gating at those dividers is inside the proofs.
- COMPLETED_W 16 in the proofs and 1 in the cover runs (so that ``c_completed_saturated`` is
  reached after two write-backs).
- The cover runs are bounded: depth 75 (45 for ``cov_tight``), and what is not reached by then
  is a failure.

The bench lemmas
----------------

Four covers of the generic arbiter and requester checkers need a requester back in REQ while the
arbiter still has it sampled: ``c_hs_req_abort_taken`` (both requesters), ``c_pend_req_over_gnt``,
``c_pending_left_idle`` and ``c_pending_left_req``. On the arbiter's own bench, with free
requesters, they are reached. Here only a stop of the walk cancels a request, and a new request
needs a new walk (STOP, IDLE, CHECK, FETCH), longer than the dropped arbitration round at
GATE_DIV 1 and 2. The bench asserts this (``a_no_req_taken``: no requester in REQ while
``taken``; ``a_no_stale_pending``: a pending bit only in WAIT) and the prv tasks prove it, so the
four covers are left out of the cover runs as unreachable, with a proof, not by choice. Neither
lemma is assumed anywhere.

Two bounds
----------

``lat`` tasks: the pair checker's ``a_latency_rg`` for both requesters, request-to-grant within
L_RG = (N - 1) P + F of :doc:`latency` at N = 2, with T = max(BURST_MAX, B_F) + 1, the
longest zero-wait tenure of either requester (the fetch: B_F beats and its last data phase).
L_RG is 13 at ``w32_d2`` (T 5, D 2) and 7 at ``w64_d1`` (T 3, D 1). As on the channel bench, the
checker voids a request whose wait saw a tenure longer than T; nothing is assumed of the slave.

``ai`` tasks: the bench's ``a_walk_abort_to_idle``, the walk's abort-to-idle bound of
:doc:`sg` (Errors and abort): ``busy`` low at most L_AI + 2 cycles after an abort while busy,
L_AI = max(2D + 1, T + D) at N = 2 with the same T: L_AI + 2 is 8, 9 and 19 at HDATA_W 32 and
6, 7 and 19 at 64, for GATE_DIV 1, 2 and 8 (the one place the bench goes to 8). As in the channel's
checker, an abort is measured only when HREADY was high for T + 3 cycles before it and stays
high until ``busy`` falls, so that the zero-wait figure applies; ``c_walk_abort_measured``
(cover runs) shows the premise is met, and ``c_walk_abort_worst`` (``cov_tight`` runs, GATE_DIV
8, where 2D + 1 is the larger term) reaches the bound exactly: the bound is tight there. At
GATE_DIV 1 and 2 it is not: in scratch runs outside the target, with the bound lowered in a copy
of the bench, abc pdr proves L_AI and refutes L_AI - 1 at ``w32_d2``, and proves L_AI + 1 and
refutes L_AI at ``w64_d1`` (worst cases 7 and 5 cycles against 9 and 6).

Properties and the issue
------------------------

============================== ================================================================
the issue asks for             proven by
============================== ================================================================
the fetcher's state machine    ``a_walk_next`` (every row of the transition table and no other
                               transition), ``a_reset_idle``, ``a_busy_state``,
                               ``a_chan_start_state``, ``a_chan_abort_state``, ``a_restart``
                               (the hand-off rule s_(k+1) = max(d_k, e_(k+1)) + 1)
AHB-Lite master rules on its   ``a_no_busy_trans``, ``a_idle_unless_own``,
port                           ``a_own_covers_data``, ``a_nonseq_first``, ``a_seq_follows``,
                               ``a_addr_hold``, ``a_hwdata_hold``, ``a_hsize_word`` and
                               ``a_hprot_data`` (folded, below), and the job shapes
                               ``a_fetch_shape``,
                               ``a_wb_shape``, ``a_job_beats``, ``a_seq_count``
no stuck requester with        ``a_no_stuck`` with the pair invariants (``a_own_onehot``,
zdma_arb at NREQ 2             ``a_own_not_pending``, ``a_own_not_taken``,
                               ``a_idle_pending_not_own``), the requester and arbiter checkers,
                               by abc pdr and by k-induction
every started descriptor ends  ``a_chan_start_idle`` (the channel is idle at every
exactly once                   ``chan_start``), ``a_chan_start_ended`` (the previous descriptor
                               has ended), ``a_idle_chan_ended`` (the walk ends only once the
                               channel has ended every descriptor it was given),
                               ``a_busy_rise``, ``a_busy_fall_ends``, ``a_ending_code``,
                               ``a_end_onehot`` (one ending per accepted start)
the walk stops on any error    ``a_walk_next`` (the error and abort rows), ``a_chan_start_clean``
and on abort (no hand-off, no  (no ``chan_start`` after an abort, a stop or an error of this
job after it)                  walk), ``a_no_request_after_stop``, ``a_stop_no_new_beat``,
                               ``a_need``
============================== ================================================================

Properties Yosys reduces to constant true before any solver sees them, because the signals
they compare are the same decodes in the design, are not listed by the runner: ``a_req_pin``,
``a_own_pin``, ``a_cancel_abort``, ``a_hsize_word``, ``a_hprot_data`` (fetcher's checker),
``a_hs_req``, ``a_hs_cancel``, ``a_hs_own`` (requester checker), ``a_req_state``,
``a_own_state`` (pair checker) and, at GATE_DIV 1, ``a_phase_div1``, ``a_step_phase`` and the
channel requester's ``a_hs_grant_take``. The runner lists 51 of the
fetcher checker's 56 assertions.

The rest of the checker is proven with it: the endings and their levels (``a_start_clears``,
``a_busy_no_ending``, ``a_done_class``, ``a_error_class``, ``a_status_none``,
``a_ending_desc_addr``, ``a_check_ending``, ``a_check_quiet``, ``a_levels_hold``,
``a_desc_hold``, ``a_desc_walk``), start while busy and abort while idle (``a_ignored_*``,
``a_abort_idle_ignored``), the command handed to the channel (``a_chan_command``), the jobs
(``a_start_bus_idle``, ``a_idle_no_jobs``), the STATUS word (``a_wb_data``,
``a_wb_status_code``), ``completed`` and ``irq`` (``a_completed``, ``a_irq``) and the cause of
the requester's cancel (``a_cancel_cause``; the rest of its wiring is folded, above).

Covers
------

The cover runs carry every cover of the fetcher's checker (every walk state, every row of the
transition table, the three endings held in LAST, every ending code on the pins, an abort in the
start cycle and in every state, the channel's endings in COPY, and the activity: a descriptor
fetched, a grant, a hand-off with R = 1 and one after WAIT, a chain of three done OK, a zero
count written back, a write-back counted under a stop, ``irq``, start ignored, ``completed``
saturating, a second job asked for right after the first), every state, transition and branch
cover of the requester and arbiter checkers, the pair checker's activity covers (grant given,
abort taken, burst done, an abort in each divider phase, a dropped grant, all pending), and the
bench's: ``c_chan_aborted`` (the real channel ends a descriptor ABORTED under the stop),
``c_abort_step_low_wait`` (the fetcher's request cancelled in a cycle with the step enable low,
GATE_DIV 2) and ``c_walk_abort_measured``.

Left out, each with its reason:

============================ =============== ================================================
covers                       where           why
============================ =============== ================================================
``c_hs_req_abort_taken``     every corner    unreachable here: proven by the bench lemmas
(both requesters),                           ``a_no_req_taken`` and ``a_no_stale_pending``
``c_pend_req_over_gnt``,                     (reached on the arbiter's bench)
``c_pending_left_idle``,
``c_pending_left_req``
``c_arb_hold_*``,            GATE_DIV 1      unreachable: the step enable is high in every
``c_abort_step_low``,                        cycle (``a_phase_div1``, ``a_step_phase``)
``c_phase_restart``
``c_chain_three_done``       ``w32_d2``      run time only: with ``cg_en`` low the trace is
                                             that of ``w32_d1`` (step 55, about eleven
                                             minutes); reached at the three other corners
============================ =============== ================================================

``make formal-sg``
------------------

As run with ``FORMAL_JOBS=2`` (two tasks at a time) on a shared machine: ``PASS formal-sg``, 25
tasks, 2579 s (43 min) wall for the target. Corner: HDATA_W, GATE_DIV, channel BURST_MAX,
COMPLETED_W. Time: wall clock of each task as the runner measures it; the runner's limit is
1800 s a task. Every property the runner lists for a task is in the count.

================ ============ ============ ===== =================
task             engine       corner       time  result
================ ============ ============ ===== =================
cov_w32_d1       smtbmc yices 32, 1, 2, 1  706 s PASS: 138 reached
cov_w32_d2       smtbmc yices 32, 2, 2, 1  275 s PASS: 146 reached
prv_w32_d1       abc pdr      32, 1, 2, 16 652 s PASS: 75 proven
prv_w32_d2       abc pdr      32, 2, 2, 16 546 s PASS: 77 proven
prv_w64_d1       abc pdr      64, 1, 2, 16 559 s PASS: 75 proven
prv_w64_d2       abc pdr      64, 2, 2, 16 532 s PASS: 77 proven
prv_w32_d2_b4    abc pdr      32, 2, 4, 16 711 s PASS: 77 proven
cov_w64_d1       smtbmc yices 64, 1, 2, 1  389 s PASS: 138 reached
cov_w64_d2       smtbmc yices 64, 2, 2, 1  406 s PASS: 147 reached
ci_w32_d2        abc pdr      32, 2, 2, 16 96 s  PASS: 69 proven
ci_w64_d1        abc pdr      64, 1, 2, 16 84 s  PASS: 67 proven
lat_w32_d2       abc pdr      32, 2, 2, 16 9 s   PASS: 28 proven
lat_w64_d1       abc pdr      64, 1, 2, 16 7 s   PASS: 26 proven
ai_w32_d1        abc pdr      32, 1, 2, 16 6 s   PASS: 25 proven
ai_w32_d2        abc pdr      32, 2, 2, 16 6 s   PASS: 27 proven
ai_w64_d1        abc pdr      64, 1, 2, 16 6 s   PASS: 25 proven
ai_w64_d2        abc pdr      64, 2, 2, 16 6 s   PASS: 27 proven
ai_w32_d8        abc pdr      32, 8, 2, 16 8 s   PASS: 21 proven
ai_w64_d8        abc pdr      64, 8, 2, 16 9 s   PASS: 21 proven
cov_tight_w32_d8 smtbmc yices 32, 8, 2, 16 12 s  PASS: 1 reached
cov_tight_w64_d8 smtbmc yices 64, 8, 2, 16 11 s  PASS: 1 reached
kin_w32_d1       smtbmc yices 32, 1, 2, 16 3 s   PASS: 20 proven
kin_w32_d2       smtbmc yices 32, 2, 2, 16 2 s   PASS: 22 proven
kin_w64_d1       smtbmc yices 64, 1, 2, 16 2 s   PASS: 20 proven
kin_w64_d2       smtbmc yices 64, 2, 2, 16 2 s   PASS: 22 proven
================ ============ ============ ===== =================

Each prv task proves 51 assertions of the fetcher's checker, the requester checker on both
requesters, the arbiter checker, the pair checker (``a_no_stuck`` and the invariants) and the two
bench lemmas (75 at GATE_DIV 1, where Yosys folds two more to constants). The descriptor address
and data checks are the slow ones: ``a_chan_command``, ``a_desc_walk``, ``a_ending_desc_addr``,
``a_fetch_shape`` and ``a_wb_shape`` are proven last, the walk's control (``a_walk_next``,
``a_need``, ``a_restart``) in about two minutes. Earlier runs of the same target on the same
RTL, one with an earlier version of the checker, took 8 to 11 minutes a prv task.

``make formal-sg-ci``
---------------------

CI's subset (in ``FORMAL_CI_TARGETS``): ``ci_w32_d2`` and ``ci_w64_d1``, the prv tasks without
the descriptor address and data checks (``a_chan_command``, ``a_desc_walk``,
``a_ending_desc_addr``, ``a_desc_hold``, ``a_fetch_shape``, ``a_wb_shape``, ``a_wb_data``,
``a_wb_status_code``), so the walk state machine, the endings, one ending per descriptor, the
jobs, no stuck requester and the AHB-Lite rules, with abc pdr; and ``kin_w32_d2``,
``kin_w64_d1``, no stuck requester by k-induction. As run with ``FORMAL_JOBS=2``: ``PASS
formal-sg-ci`` in 84 s wall.

========== ============ ============ ==== ===============
task       engine       corner       time result
========== ============ ============ ==== ===============
ci_w32_d2  abc pdr      32, 2, 2, 16 84 s PASS: 69 proven
ci_w64_d1  abc pdr      64, 1, 2, 16 56 s PASS: 67 proven
kin_w32_d2 smtbmc yices 32, 2, 2, 16 2 s  PASS: 22 proven
kin_w64_d1 smtbmc yices 64, 1, 2, 16 2 s  PASS: 20 proven
========== ============ ============ ==== ===============

The same four tasks took 96, 84, 2 and 2 s inside ``make formal-sg``.

Not proven here
---------------

- The walk's abort-to-idle bound is proven only under its zero-wait premise (above); how wait
  states add is the latency page's statement, not a proof. The restart latency R is not asserted
  as a cycle bound here; ``a_restart`` proves the exact hand-off rule it follows from.
- The channel's own checker (``sva/zdma_chan_chk.sv``) is not bound here; the channel's bench
  proves it alone (:doc:`results_formal_chan`).
- No liveness: that a walk ends at all depends on the slave; every property is a safety property.
- The corners outside the limits above: NREQ above 2, BURST_MAX 8 and 16, and GATE_DIV 8 for
  everything but the abort-to-idle bound.
