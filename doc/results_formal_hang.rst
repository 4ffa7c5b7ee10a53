Hang monitor: formal and test results
=====================================

Results as run on the hang monitor's bench and tests, with Yosys 0.69 (``read_slang``), SBY 0.68,
Yices 2.7.0 and Verilator 5.052. Every figure names the target that measured it.

The bench
---------

``sva/zdma_hang_mon_chk.sv`` is bound to ``zdma_hang_mon`` and sees only its ports. It counts on
its own the cycles of the condition with the monitor armed (no hang, no ``hang_clear``) and checks:

========================== ==================================================================
assertion                  claim
========================== ==================================================================
``a_hang_on_time``         HANG_CYC armed cycles of the condition: ``hang`` is high now
``a_hang_not_early``       ``hang`` rises only after HANG_CYC armed cycles of the condition
``a_hang_holds``           ``hang`` stays high until a ``hang_clear``
``a_clear_drops``          ``hang_clear`` in cycle k: ``hang`` low in k+1
``a_frozen_follows``       not frozen: ``frozen_state`` is the previous cycle's ``state_in``
``a_frozen_holds``         frozen: ``frozen_state`` unchanged while ``hang`` stays high
``a_frozen_is_completing`` while hung, ``frozen_state`` is the state of the completing cycle
``a_reset_clears``         the cycle after a reset: ``hang`` low and ``frozen_state`` zero
========================== ==================================================================

The formal bench (``formal/hang_mon``) leaves every input free and assumes only reset in step 0;
``rst_n`` is free afterwards, so a reset in operation is inside the proof. NREQ is 4 and STATE_W 46
(the width the top uses at its defaults).

``make formal-hang``
--------------------

Each assertion proven with both engines at HANG_CYC 64, 3 and 1 (time: seconds from the start of
the run to the result; k-induction proves all assertions at once). k-induction depth HANG_CYC + 6;
the shortest that closes is HANG_CYC + 2 in each corner.

========================== ========== ========== ========= ========= ========= =========
assertion                  64 pdr     64 k-ind.  3 pdr     3 k-ind.  1 pdr     1 k-ind.
========================== ========== ========== ========= ========= ========= =========
``a_hang_on_time``         1.70       2.90       0.80      0.71      0.85      0.81
``a_hang_not_early``       1.70       2.90       0.88      0.71      0.93      0.81
``a_hang_holds``           0.76       2.90       0.73      0.71      0.85      0.81
``a_clear_drops``          0.76       2.90       0.73      0.71      0.85      0.81
``a_frozen_follows``       0.76       2.90       0.73      0.71      0.85      0.81
``a_frozen_holds``         0.76       2.90       0.73      0.71      0.85      0.81
``a_frozen_is_completing`` 1.97       2.90       0.88      0.71      0.93      0.81
``a_reset_clears``         1.62       2.90       0.88      0.71      0.93      0.81
========================== ========== ========== ========= ========= ========= =========

All 48 are PROVEN. Covers, smtbmc yices, depth 2 * HANG_CYC + 8 (136 at 64, 14 at 3): the re-arm
cover needs the reset step, HANG_CYC cycles of the condition, a clear in the first hang cycle,
HANG_CYC more and the second hang, 2 * HANG_CYC + 3 steps. Every cover is reached (reported step,
time in seconds):

=============================== ============== =============
cover                           HANG_CYC 64    HANG_CYC 3
=============================== ============== =============
``c_hang_raised``               66, 3.24       5, 0.57
``c_hang_set`` (count wraps)    65, 2.70       4, 0.50
``c_hang_hold``                 67, 6.18       6, 0.69
``c_hang_hold_after_cond``      67, 6.71       6, 0.73
``c_frozen_against_change``     67, 5.39       6, 0.65
``c_hang_clear``                66, 3.24       5, 0.61
``c_clear_while_cond``          66, 3.83       5, 0.61
``c_rearmed`` (second hang)     131, 8.75      9, 0.79
``c_reset_while_hung``          66, 4.56       5, 0.53
``c_count_increment``           3, 0.50        3, 0.37
``c_count_reset_on_cond``       3, 0.57        3, 0.44
``c_count_reset_on_clear``      3, 0.53        3, 0.40
``c_reset_while_counting``      3, 0.61        3, 0.47
=============================== ============== =============

26 of 26 reached. The target took 15 s of wall time with ``JOBS=2``. The count covers do not exist
at HANG_CYC 1 (the count has one value), so no cover run is made there.

Not run in the target: HANG_CYC 65535, the top of the range. abc pdr was tried once and had not
decided all eight assertions after 300 s; k-induction would need a depth of 65537.

While the bench was brought up, eleven hand-made faulty monitors (early hang, no hold, clear
ignored, no freeze, freeze one cycle late, count not restarted by a clear or by the condition
dropping, pins not reset, wrong condition, clear while low ignored, pins held in the clear cycle)
were each run at HANG_CYC 3 and 64 with abc pdr; every one failed at least one assertion. They are
not part of the repository.

``make test``: the hang list
----------------------------

``tests/cases/hang.list``, 18 tests, each from random initial state with the checker bound; the
unit tests compare ``hang`` and ``frozen_state`` with the C++ model every cycle. Run with
``tb/run-tests`` on this list, as ``make test`` does: **18 passed, 0 failed**, 1.1 s for the list.

================================================= ========================================= ======
test                                              what                                      result
================================================= ========================================= ======
hang_short_h64, hang_short_h3                     condition runs of every length below      pass
                                                  HANG_CYC; no hang
hang_exact_h64, hang_exact_h3                     a run of exactly HANG_CYC: hang from      pass
                                                  c+HANG_CYC, frozen on the state of
                                                  c+HANG_CYC-1, held without the
                                                  condition, released by the clear
hang_interrupted_h64, hang_interrupted_h3         runs cut by each term of the condition    pass
                                                  and by a clear
hang_rearm_h64, hang_rearm_h3                     clears while the condition holds: hang    pass
                                                  again HANG_CYC cycles after each
                                                  release; a clear held several cycles
hang_reset_h64, hang_reset_h3                     reset mid-count and while hung, 1 to 3    pass
                                                  cycles long
hang_random_h64_s1 to s3, hang_random_h3_s1 to s3 200,000 cycles of random inputs each      pass
hang_top_planted                                  zdma_top with the planted requester       pass
                                                  (below)
hang_top_fixed                                    the same stimulus on the product top      pass
================================================= ========================================= ======

HANG_CYC 64 runs at NREQ 4 and STATE_W 46; HANG_CYC 3 at NREQ 16 and STATE_W 154. The random
runs must see every event they exist for; at seed 1 they counted, at HANG_CYC 64 and 3: first
hang 28 and 211, re-armed hang 1371 and 13343, clear while the condition holds 1333 and 10193,
reset while hung 21 and 204.

The top-level test
------------------

``hang_top_planted`` builds ``zdma_top`` at its defaults with ``tb/planted/zdma_req_hs.v``, a
deliberate test bug made from the product requester by ``tb/planted/rules.mk``: the abort exit of
WAIT is removed, as in the unfixed module of *Formal for Post-Silicon Debug*, section "A
Hypothesis, Then a Proof". A zero-wait AHB memory answers the bus. Channel 0 copies 8 words; the
test lands its abort in the cycle after a request pulse in which the step enable is low (phase
computed from the rule in :doc:`handshake`, and checked against every sample the pins show). As
run: abort in cycle 83, the condition from cycle 84, ``hang`` from cycle 148 (84 + 64), pins
frozen on the reference state (requester 0 WAIT, everything else idle, winner 0, pointer 1),
unmoved while channel 1, started in the completing cycle, copies 16 words, released by
``hang_clear``; the condition returns when channel 1 is done (cycle 179) and ``hang`` rises again
at 243 (179 + 64), winner 1, pointer 2; a reset in operation clears it. ``hang_top_fixed``: same
stimulus, channel 0 ends with done ABORTED the cycle after the abort, ``hang`` never rises, the
condition is never seen.
