Coverage results
================

Line and branch coverage of the first release's RTL and the counts of the verification plan's
cover points, as measured by ``make coverage`` with Verilator 5.052 and ``verilator_coverage``.

What ``make coverage`` runs
---------------------------

1. Every test binary that the lists below run is rebuilt under ``$(BUILD)/coverage`` with the
   rules and flags of ``make test`` (assertions on, random initial state) plus
   ``--coverage-line --coverage-user``, the exclusions ``tb/coverage/exclude.vlt`` and the cover checker ``sva/zdma_plan_cov_*.sv``. The
   target stops if a binary's Verilator build does not have coverage on.
2. The first release's lists (``arb``, ``hang``, ``planted`` and ``top`` in ``tests/cases``, and
   ``coverage.list`` if present) are run as ``make test`` runs them, two tests at a time; each
   harness writes its counts at exit. The target stops on a test failure not in
   ``tests/known-failures.txt``, and if the number of count files is not the number of tests run
   on a Verilated model (the exhaustive latency searches are plain C++ and write none).
3. ``verilator_coverage --write`` merges the counts; ``--annotate`` writes annotated sources to
   ``$(BUILD)/coverage/annotate`` for finding what was missed.
4. ``tb/coverage/cov_summary.py`` sums the merged points per RTL file and in total, prints the
   points never reached and the count of each plan cover point, and fails below 90% of the lines
   or of the branches of any file or of the total, on an unreached plan cover point, on any input
   line it cannot parse, and on an exclusion whose line no longer reads as written.

What the figures count
----------------------

Verilator's ``--coverage-line`` writes two point types to ``coverage.dat``; a point is one block of
code, summed over instances, parameter corners and tests, and counts as hit if its total is not
zero.

========= ==================================================================================
figure    points of the merged ``coverage.dat``
========= ==================================================================================
line      every point of type ``line`` (page ``v_line``): the body of each ``always`` block,
          each case item, and each arm of an ``if`` / ``else if`` chain, which Verilator marks
          as ``line`` points (``if``, ``elsif``, ``else``)
branch    every arm of a decision: the points of type ``branch`` (page ``v_branch``: both arms
          of a two-way ``if`` and of each ``?:``) together with the ``line`` points that are an
          arm (case items and the arms of ``if`` / ``else if`` chains)
========= ==================================================================================

So the branch figure counts the arms of every ``if``, ``case`` and ``?:``, not only the
``v_branch`` points. Continuous assignments outside a ``?:`` make no point; a file with none of
either kind is named in the exclusions file and the target fails if it gains points. Only files
of the first release in ``rtl/`` count. Points in the bound checkers, in the test wrapper and in
the planted copy of ``zdma_req_hs`` that ``tb/planted/rules.mk`` makes in the build folder (a
deliberate test bug, built into ``hang_top_planted`` only) are left out; ``hang_top_fixed`` runs
the product RTL and counts.

Figures
-------

``make coverage`` with two jobs (``JOBS=2``), 251 tests of ``arb.list``,
``hang.list``, ``planted.list`` and ``top.list``, all passed. Hit / points and per cent:

======================= ================== ==================
RTL file                line               branch
======================= ================== ==================
``zdma_arb.v``          21 / 21, 100.0%    27 / 27, 100.0%
``zdma_req_hs.v``       7 / 7, 100.0%      15 / 15, 100.0%
``zdma_chan.v``         no points          no points
``zdma_chan_ctl.v``     26 / 26, 100.0%    50 / 50, 100.0%
``zdma_ahb_master.v``   10 / 10, 100.0%    25 / 26, 96.2%
``zdma_buf.v``          2 / 2, 100.0%      4 / 4, 100.0%
``zdma_ahb_mux.v``      2 / 2, 100.0%      no points
``zdma_hang_mon.v``     2 / 2, 100.0%      8 / 8, 100.0%
``zdma_top.v``          no points          no points
total                   70 / 70, 100.0%    129 / 130, 99.2%
======================= ================== ==================

Target: at least 90% of the lines and of the branches in each file and in total. Met.

One point is never reached: ``zdma_ahb_master.v``, the ``if (resp_error)`` arm in the address
state with ``m_hready`` high. It is taken only when a slave answers ERROR with HREADY high in the
first cycle, which the AHB-Lite two-cycle ERROR response rules out (the master leaves for its ERR
state in the first, HREADY-low cycle). The slave model of the tests keeps to the protocol, so no
test reaches it; it is left in the figure, not excluded. A test would need a slave model that
breaks the protocol on purpose: ERROR on a data phase of the address state with HREADY high.

No new test was needed: ``tests/cases/coverage.list`` does not exist (``make coverage`` runs it
when it does).

Exclusions
----------

All exclusions are in ``tb/coverage/exclude.vlt``, each with its reason beside it; the coverage
builds read it. An exclusion by line carries the text of each excluded line, and ``make
coverage`` fails if the RTL no longer reads so.

========================= ===================================================================
exclusion                 reason
========================= ===================================================================
``zdma_req_hs.v``, the    the state register has two bits and all four values are named
``default`` arm of the    states: the arm cannot be taken
state case
``zdma_chan.v``,          no line or branch point exists: instances and wiring only (channel
``zdma_top.v``            wiring is checked by the top-level tests against the reference model)
``zdma_ahb_mux.v``        no branch point exists: an AND-OR multiplexer in one loop
========================= ===================================================================

The default arms of the other state cases (arbiter, transfer control, AHB master) are not
excluded: their registers have unnamed values, and the random initial state reaches them before
the first reset.

Cover points
------------

``sva/zdma_plan_cov_*.sv`` holds the cover points of the verification plan ("Cover points"), one
checker module per scope, bound to ``zdma_req_hs``, ``zdma_arb``, ``zdma_chan_ctl``,
``zdma_ahb_master``, ``zdma_top`` and ``zdma_hang_mon``. Each is a clocked ``cover property`` of one
expression, history in helper registers, so that Yosys (``read_slang``) reads them as well. The
counts below are cycles, summed over instances, corners and tests.

================================= ============ ===============================================
cover point                              count plan item
================================= ============ ===============================================
``c_plan_abort_wait_step_low``           2,574 corner: abort in WAIT, ``step_en`` low
``c_plan_abort_last_beat_incr16``          844 corner: abort on the last beat of INCR16
``c_plan_error_first_beat``                986 corner: ERROR on the first beat
``c_plan_all16_raise_div8``                305 corner: 16 requesters at once, GATE_DIV 8
``c_plan_hs_idle``                  15,333,039 requester states and transitions
``c_plan_hs_req``                    1,688,285
``c_plan_hs_wait``                  39,109,444
``c_plan_hs_own``                    6,599,668
``c_plan_hs_idle_idle``             13,619,288
``c_plan_hs_idle_req``               1,688,285
``c_plan_hs_req_idle``                 176,771
``c_plan_hs_req_wait``               1,511,147
``c_plan_hs_wait_wait``             37,598,297
``c_plan_hs_wait_own``                 802,329
``c_plan_hs_wait_idle``                704,174
``c_plan_hs_own_own``                5,797,339
``c_plan_hs_own_idle``                 801,508
``c_plan_arb_idle``                  4,341,952 arbiter states, transitions stepped and held
``c_plan_arb_sample``                1,624,730
``c_plan_arb_grant``                 4,798,650
``c_plan_arb_idle_idle``             1,874,896
``c_plan_arb_idle_sample``             834,077
``c_plan_arb_sample_grant``            833,860
``c_plan_arb_grant_grant``           2,432,680
``c_plan_arb_grant_idle``              833,191
``c_plan_arb_held_idle``             1,629,737
``c_plan_arb_held_sample``             790,653
``c_plan_arb_held_grant``            1,532,110
``c_plan_abort_phase0``                338,189 abort taken in each divider phase
``c_plan_abort_phase1``                 82,088
``c_plan_abort_phase2``                 16,926
``c_plan_abort_phase3``                 15,084
``c_plan_abort_phase4``                 14,133
``c_plan_abort_phase5``                 13,210
``c_plan_abort_phase6``                 12,454
``c_plan_abort_phase7``                 12,012
``c_plan_grant_given``                 833,363 grant given
``c_plan_all_pending``                 934,802 all requesters pending at once
``c_plan_burst_single``                 10,491 each burst type
``c_plan_burst_incr``                   57,069
``c_plan_burst_incr4``                   8,877
``c_plan_burst_incr8``                   7,291
``c_plan_burst_incr16``                104,089
``c_plan_burst_done``                  192,539 burst done
``c_plan_done``                         50,821 done, error, start ignored
``c_plan_error``                         4,961
``c_plan_start_ignored``                15,751
``c_plan_hang_raised``                  44,796 hang raised, cleared in the condition, re-armed
``c_plan_hang_clear_cond``              34,826
``c_plan_hang_rearmed``                 44,068
================================= ============ ===============================================

Every one of the 50 cover points is reached; ``$(BUILD)/coverage/summary.txt`` lists the count of
each. Definitions, where the plan leaves a choice: "abort taken" is a ``cancel`` that clears a
pending request (before the sample); the abort on the last beat of INCR16 is an abort while the
16th address phase of an INCR16 is on the bus; ERROR on the first beat is an ERROR response to
the data phase of beat 0; "re-armed" is a hang raised again after a ``hang_clear``; done, error
and start ignored are counted as they rise. Phases 1 to 7 exist only at GATE_DIV 8 (phase 1 also
at GATE_DIV 2), and the 16-requester corner only at NREQ 16 GATE_DIV 8: those points are reached
in the builds of those corners and stay at zero in the others, as the counts are summed.

The other checkers' own covers are counted in the same run but not gated by ``make coverage``:
of their 138 cover points, one is unreached, ``c_stuck`` of ``sva/zdma_pair_chk.sv``, the cover of
a stuck requester, which the pair's assertion ``a_no_stuck`` rules out.

What was not run
----------------

- Toggle, expression and FSM coverage were not measured (``--coverage-toggle`` and
  ``--coverage-expr`` are off); the figures are line and branch points only.
- The companion blocks' lists (``ahb_timeout.list``, ``cg_ctl.list``) and their RTL are not in
  these figures; neither is any other file in ``rtl/`` outside the nine of the first release.
- The gate-level tests are not part of ``make coverage``.
- Run time on 2 cores of the shared machine (``JOBS=2``): 18 to 22 minutes with every binary
  rebuilt (builds 9 to 14 minutes, depending on the machine's load; the 251 tests 5 to 8), and 5
  minutes when the binaries are up to date. On 8 cores it was not run: estimated from the 2-core
  runs at about 7 minutes with every binary rebuilt, as the longest single build takes about 4
  minutes and the longest test about 25 s.
