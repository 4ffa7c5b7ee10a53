Results: mutants
================

``make mutants`` checks that the tests catch real faults. Its table,
``tb/mutants/mutants.tsv``, holds 30 one-line faults of the release-1 RTL. These are deliberate
test bugs. None is a switch in the product, and ``rtl/`` is never changed. Each row gives the
file, the line, the old text (it must occur once in that line), the new text and the test that
must catch the fault.

What the target does
--------------------

For each row, in parallel (``MUTANT_JOBS``, 4 by default):

1. Copy the tracked and new files of the tree into a folder of its own under ``$(BUILD)/mutants``.
2. Replace the old text in that line of the copy, after checking that the line holds it exactly
   once, and check that the copy differs from ``rtl/`` in that one line only.
3. Build, in the copy, the one binary that the row's test runs (``make BUILD=<copy>/build
   <binary>``), then run the test's line from ``tests/cases/*.list`` through ``tb/run-tests``.
4. Classify the result:

   ============ ================================================================================
   class        when
   ============ ================================================================================
   killed       the test fails and its log has the harness's own ``FAIL <name>`` line (a
                reference-model or protocol check, or the cycle watchdog) or a bound checker's
                ``Assertion failed`` message
   survived     the test passes; or it does not build, runs past ``MUTANT_TIMEOUT`` (120 s) of
                wall-clock time, or fails with neither of those lines (a crash). None of these is
                a kill
   equivalent   a row marked ``equivalent``: eqy (``tb/mutants/equiv.eqy``) proves the mutated
                unit, with its submodules, equal to the product's at its default parameters
   waived       a survivor whose row gives the reason; two at most
   error        the old text is not found once at its line, the test is not found once in the
                lists, or a test of the table fails on the product
   ============ ================================================================================

Each binary that the table uses is also built from an unchanged copy, and every test of the table
that runs on it must pass there. A kill therefore comes from the fault, not from a test that
already fails.

The target prints one line per row, then ``N killed, N survived, N waived, N equivalent``, then
the number of errors and the time. It fails on any survivor, any error, more than two waivers,
and a table that does not have 30 rows, 15 in each pool.

The draw
--------

The lines were drawn once, on the final RTL of release 1, by ``make mutants-draw``. Candidates
are the statement lines of ``zdma_arb``, ``zdma_req_hs``, ``zdma_chan``, ``zdma_chan_ctl``,
``zdma_ahb_master``, ``zdma_buf``, ``zdma_ahb_mux``, ``zdma_hang_mon`` and ``zdma_top``. These
lines are left out: comments, begin/end-only lines, always heads, declarations without a value,
instance heads, parameter-range checks, unused sinks, and the default arm of a case (it recovers
from illegal states, which reset cannot reach). Lines that touch an FSM state, a handshake,
pending, grant, taken, cancel, abort, error, HREADY/HRESP, hang, start or validation go into the
control pool; the rest go into the other pool. The table's header gives the exact rule. Each pool
is drawn with::

    shuf -n 15 --random-source=<(yes zdma-mutants) <pool>

The control pool had 263 candidates and the other pool 291. No line came from ``zdma_buf``
(2 candidates). Each drawn line carries one fault that changes behaviour: an operator, a
constant, a condition, a case selector or label, an index, a connection or a parameter.

Results as run
--------------

``make -f Makefile -f tb/mutants/rules.mk mutants MUTANT_JOBS=2`` (the rules file named on the
command line), on 2026-12-19, with Verilator 5.052 and Yosys 0.69:

    **30 killed, 0 survived, 0 waived, 0 equivalent**, 0 errors.

The three product builds (tb-arb n4_d2, tb-top def and tb/hang h64) passed all 9 tests of the
table. Of the 30 kills, 15 came from a bound checker's assertion and 15 from the harness's own
checks: the reference models and the AHB slave's protocol checks. The cycle watchdog killed
none, because in every row a check failed first.

=== ======= =================== ======================================================= ===================== ====================================
id  pool    file:line           fault (old to new)                                      test                  first failure
=== ======= =================== ======================================================= ===================== ====================================
m01 control zdma_req_hs:36      WAIT exit ``abort && !taken`` to ``abort && taken``     arb_rand_n4_d2        reference model, cycle 9
m02 control zdma_ahb_master:141 ERROR in LAST goes to IDLE, not ERR                     top_err_read_last     assertion a_tenure_bound
m03 control zdma_req_hs:51      ``cancel = abort && !taken`` to ``cancel = abort``      arb_rand_n4_d2        reference model, cycle 8
m04 control zdma_chan_ctl:191   label ``CTL_CHECK`` to the unused code ``3'd6``         top_one_copy          assertion a_check_runs
m05 control zdma_req_hs:38      label ``ZDMA_HS_OWN`` to ``ZDMA_HS_IDLE``               arb_rand_n4_d2        reference model, cycle 18
m06 control zdma_ahb_master:80  default next state ``state_reg`` to ``MST_IDLE``        top_one_copy          AHB slave: SEQ address
m07 control zdma_arb:118        pending hold ``pending_reg[i]`` to ``1'b0``             arb_rand_n4_d2        reference model, cycle 7
m08 control zdma_chan_ctl:176   ``case (state_reg)`` drops state bit 0                  top_one_copy          assertion a_check_only_after_start
m09 control zdma_top:133        ``chan_req[i]`` to ``chan_req[NREQ-1-i]``               top_one_copy          assertion a_req_state (pair)
m10 control zdma_chan_ctl:112   zero-count check ``==`` to ``!=``                       top_zero_count        assertion a_check_ending
m11 control zdma_ahb_mux:53     HMASTER from ``own[i]`` to ``own[0]``                   top_one_copy          assertion a_mux_hmaster
m12 control zdma_hang_mon:70    ``hang = hang_reg`` to ``hang = hang_next``             hang_exact_h64        assertion a_hang_not_early
m13 control zdma_ahb_master:202 buffer read without ``m_hready``                        top_random_waits_s7   AHB slave: HWDATA changed
m14 control zdma_chan:86        requester's ``grant_take`` left unconnected             top_one_copy          assertion a_idle_unless_own
m15 control zdma_ahb_mux:50     ``s_hsize[i*3+:3]`` to ``s_hsize[i+:3]``                top_all_channels      AHB slave: HSIZE
m16 other   zdma_ahb_master:137 data-phase flag kept set after the last beat (``1'b1``) top_random_mixed_s1   copy model: HWDATA not the word read
m17 other   zdma_top:67         ``ARB_BASE = 8 * NREQ`` to ``8 * NREQ + 1``             top_one_copy          assertion a_state_map
m18 other   zdma_ahb_master:85  beat index hold to zero                                 top_random_waits_s7   copy model: HWDATA not the word read
m19 other   zdma_top:183        multiplexer HADDR from ``chan_hwdata``                  top_one_copy          AHB slave: HADDR not aligned
m20 other   zdma_chan_ctl:232   status ZERO to OK                                       top_zero_count        assertion a_check_ending
m21 other   zdma_ahb_master:83  HBURST hold to ``ZDMA_HBURST_INCR``                     top_one_copy          AHB slave: control changed in burst
m22 other   zdma_chan_ctl:240   abort in CHECK: status ABORTED to OK                    top_abort_check_cycle assertion a_run_ok_all_copied
m23 other   zdma_chan:143       master's ``m_hprot`` left unconnected                   top_one_copy          assertion a_hprot_data
m24 other   zdma_top:160        arbiter ``GATE_DIV`` to 1                               top_one_copy          frozen phase/step enable vs model
m25 other   zdma_chan_ctl:267   status reset value NONE to OK                           top_one_copy          assertion a_status_none
m26 other   zdma_arb:86         ``pointer`` pin from ``pointer_next``                   arb_rand_n4_d2        reference model, cycle 6
m27 other   zdma_arb:101        wrap search ``j >= 0`` to ``j >= 1``                    arb_rand_n4_d2        reference model, cycle 511
m28 other   zdma_hang_mon:37    ``COUNT_LAST`` one less                                 hang_exact_h64        assertion a_hang_not_early
m29 other   zdma_arb:149        pointer reset value 0 to 1                              arb_rand_n4_d2        reference model, cycle 1
m30 other   zdma_chan_ctl:125   ``left_ext`` upper bits set (``{PLAN_W{1'b1}}``)        top_one_copy          assertion a_plan_first_beat
=== ======= =================== ======================================================= ===================== ====================================

Per unit: zdma_chan_ctl 7, zdma_ahb_master 6, zdma_arb 4, zdma_req_hs 3, zdma_top 4,
zdma_ahb_mux 2, zdma_hang_mon 2, zdma_chan 2, zdma_buf 0.

Time
----

The last run took 742 s of wall-clock time with ``MUTANT_JOBS=2``, and 11.4 min of CPU time (user
and system). It ran on the shared 8-core machine with a load average of about 19 from other work.
Two earlier runs of the same table on the same machine took 915 s and 637 s. The time goes into
the 33 Verilator builds (30 mutants and 3 product builds); each test runs for under 2 s. The aim
of about 8 minutes on 8 cores at ``MUTANT_JOBS=4`` was not measured: that run was not made.

What was not run
----------------

- ``MUTANT_JOBS=4`` on an idle machine (see Time).
- The ``equivalent`` and ``waived`` paths are not used by this table, because nothing survived.
  The eqy script was tried only on test rows outside the table, on the RTL before the draw. It
  proved ``haddr_reg + WB`` rewritten as ``WB + haddr_reg`` in zdma_ahb_master equivalent in
  8 s, refused ``haddr_reg + WB + WB``, and proved an unconnected channel HPROT in zdma_top
  equivalent in 117 s. mcy was not used.
- No row was killed by the cycle watchdog, so the table does not exercise that path. A time-out
  (checked with a 0.3 s limit), a build error, a survivor, a waiver and an old text that is not
  found were each tried on test rows outside the table.
- No new test was needed, so there is no ``tests/cases/mutants.list``.
- Only the default-parameter builds were used (tb-top def, tb-arb n4_d2, tb/hang h64). A fault
  that shows only at another parameter corner would need a row whose test runs at that corner.
