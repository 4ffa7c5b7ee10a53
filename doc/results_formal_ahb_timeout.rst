AHB-Lite timeout monitor: formal and test results
=================================================

Results as run on the timeout block's bench and tests, with Yosys 0.69 (``read_slang``), SBY
0.68, Yices 2.7.0, Boolector 3.2.4, abc pdr and Verilator 5.052. Every figure names the target
or the command that measured it.

The checker
-----------

``sva/zdma_ahb_timeout_chk.sv`` is bound to ``zdma_ahb_timeout``. It reads the state from the
pins and from its own model of the slave's data phase, built from the ``m_`` pins as the page
defines *pending*: from the cycle after an address phase the slave accepts up to and including
the cycle with ``m_hready`` high that ends it. PASS is ``blocked`` low, TO_ERR1 the first blocked
cycle, BLK_ERR1 the cycle after a transfer refused while the slave was pending, the second cycles
follow them, and BLOCKED is every other blocked cycle. The slave is *open* in PASS and in
TO_ERR2, BLOCKED and BLK_ERR2 while it is not pending, *closed* otherwise. Only ``a_state_*``
and the state covers read the design's state register, through the bind. The bus-side ERROR
rules are checked while the slave keeps the AHB-Lite response rules (ERROR in two cycles,
HREADYOUT high with no data phase); the bench assumes nothing of the slave.

============================ ==================================================================
assertion                    claim
============================ ==================================================================
``a_reset_pass``             PASS in the cycle after a reset
``a_bus_error_first/second`` the bus sees ERROR in two cycles, HREADYOUT low then high
``a_dp_bound``               no data phase lasts more than TIMEOUT_CYC + 2 cycles
``a_inv_len_pass/blocked``   invariants of the checker's own counts (make the bound inductive)
``a_pass_response``          PASS: HREADYOUT, HRESP and HRDATA are the slave's
``a_pass_address``           PASS: HSEL, HADDR, HTRANS and control reach the slave unchanged
``a_pass_wdata``             PASS: HWDATA reaches the slave unchanged
``a_pass_hready``            PASS: the slave's HREADY is the bus's
``a_pass_same_dp``           PASS: the bus and the slave are in the same data phase (while the
                             slave keeps the response rules)
``a_inv_pass_dp``            the same whatever the slave does (makes the pending model
                             k-inductive)
``a_control_follows``        HADDR, HWRITE, HSIZE, HBURST and HPROT follow the bus in every
                             state
``a_open_bus``               open: the slave sees the bus's HSEL, HTRANS and HREADY
``a_open_forwarded``         a transfer accepted while the slave is open is accepted by the slave
                             in the same cycle
``a_closed_no_address``      closed (pending outside PASS, TO_ERR1, BLK_ERR1): ``m_hsel`` 0,
                             ``m_htrans`` IDLE, even in the cycle the slave completes
``a_closed_hready``          closed: the slave's HREADY is its own HREADYOUT
``a_blocked_hrdata``         outside PASS ``s_hrdata`` is 0
``a_blocked_wdata``          outside PASS after an abandoned write, ``m_hwdata`` is that write's
                             data
``a_forwarded_pass``         a transfer forwarded in TO_ERR2, BLOCKED or BLK_ERR2: PASS next
                             (``blocked`` low) with the slave's response
``a_refused_error``          a transfer accepted in TO_ERR2, BLOCKED or BLK_ERR2 while the slave
                             is pending (its completing cycle included): the block's own ERROR
                             next (BLK_ERR1)
``a_first_forwarded``        the first transfer accepted in PASS after a recovery reaches the
                             slave
``a_timeout_taken``          TIMEOUT_CYC wait cycles in PASS: the block leaves PASS
``a_timeout_not_early``      the block leaves PASS only after TIMEOUT_CYC wait cycles
``a_straight_to_err2``       a count completed in the slave's first ERROR cycle: TO_ERR2 at once
                             (HREADYOUT high, ERROR), a data phase of TIMEOUT_CYC + 1 cycles
``a_straight_pending``       in that TO_ERR2 the slave is pending, so a transfer there is refused
``a_resp_*``                 TO_ERR1/BLK_ERR1 ERROR low, TO_ERR2/BLK_ERR2 ERROR high, BLOCKED
                             OKAY with zero wait
``a_recovered_pass``         from TO_ERR2, BLOCKED or BLK_ERR2 with no transfer accepted and the
                             slave not pending after the cycle: PASS next
``a_pending_blocked``        blocked while the abandoned data phase goes on (the slave pending
                             on anything but a transfer forwarded the cycle before)
``a_inv_blocked_pending``    the slave is pending in every BLOCKED cycle
``a_flag``, ``a_count``,     the status pins: sticky flag (a new timeout wins a clear), count
``a_capture``                saturating at 255, capture of the timed-out transfer, all updated in
                             TO_ERR2 and seen from the next cycle
``a_state_*`` (6)            the design's state register is the state the pins show, which
                             follows the page's next-state table
============================ ==================================================================

Covers: every state, every transition out of PASS, TO_ERR2, BLOCKED and BLK_ERR2, and the two
recoveries with a forwarded transfer (``c_tr_to_err2_pass_forwarded``,
``c_tr_blk_err2_pass_forwarded``); a normal transfer, a wait one cycle below the limit, a slave
ERROR passed on, a timeout, a timeout straight to TO_ERR2 (``c_straight_to_err2``), a recovery,
a transfer forwarded in TO_ERR2 (``c_forwarded_to_err2``: the master kept it through the ERROR)
and one in BLK_ERR2 (``c_forwarded_blk_err2``: a retry right after a refusal), a transfer refused
in the very cycle the slave completes (``c_refused_on_completion``), the first transfer forwarded
in PASS after a recovery (``c_first_forwarded``), an abandoned write ended by the slave while
blocked (``c_abandoned_write``), a clear, a clear in the timeout cycle, and the count at 255 (left
out of the formal covers: 255 timeouts take over a thousand steps; the ``saturate`` tests reach
it). A transfer forwarded in BLOCKED has no cover: it cannot happen, as ``a_inv_blocked_pending``
proves.

The bench
---------

``formal/ahb_timeout``: one master, the block and a second slave on the bus, HREADY taken from
the slave of the data phase; both slaves free (they may hang for ever). The assumptions are
``f_reset_step0`` (reset in step 0, ``rst_n`` free afterwards) and ``m_address_held_in_wait``
(AHB-Lite master: a transfer or BUSY presented with HREADY low is held, address, control and
master index, except that after the first cycle of an ERROR it may be cancelled to IDLE). A
master that keeps its next transfer through the block's ERROR, or retries at once, is within
them.

Strengthening invariants for k-induction, all assertions proven by the pdr tasks and never
assumed: in the checker ``a_inv_len_pass``, ``a_inv_len_blocked``, ``a_inv_pass_dp`` and
``a_inv_blocked_pending``; in the bench ``inv_pending``, ``inv_wait`` and ``inv_record``, which
tie the design's pending flag, wait count and recorded transfer (by hierarchical reference) to
the checker's records, and ``inv_one_dp``, ``inv_recorded`` and ``inv_pass_dp``, which relate the
data phases. With them k-induction closes at depth 12 at every corner. The cover tasks use
Boolector: at TIMEOUT_CYC 256 the run unrolls some 260 steps before the first timeout cover, and
there Yices takes over twice as long (below).

``make formal-ahb-timeout``
---------------------------

``make FORMAL_JOBS=2 formal-ahb-timeout`` (two tasks in parallel), on the RTL with forwarding:
PASS, 404 s in all (time: wall clock of each task):

=============== ================ ========= ======= ============================================
task            engine           corner    time    result
=============== ================ ========= ======= ============================================
prv_t2_w32      abc pdr          2, 32     6 s     PASS: 49 proven
prv_t4_w32      abc pdr          4, 32     6 s     PASS: 49 proven
prv_t4_w64      abc pdr          4, 64     8 s     PASS: 49 proven
prv_t256_w32    abc pdr          256, 32   7 s     PASS: 49 proven
prv_t256_w64    abc pdr          256, 64   8 s     PASS: 49 proven
kin_t2_w32      smtbmc yices     2, 32     3 s     PASS: 49 proven
kin_t4_w32      smtbmc yices     4, 32     3 s     PASS: 49 proven
kin_t4_w64      smtbmc yices     4, 64     5 s     PASS: 49 proven
kin_t256_w32    smtbmc yices     256, 32   3 s     PASS: 49 proven
kin_t256_w64    smtbmc yices     256, 64   4 s     PASS: 49 proven
cov_t2_w32      smtbmc boolector 2, 32     6 s     PASS: 32 reached
cov_t4_w32      smtbmc boolector 4, 32     7 s     PASS: 32 reached
cov_t4_w64      smtbmc boolector 4, 64     7 s     PASS: 32 reached
cov_t256_w32    smtbmc boolector 256, 32   369 s   PASS: 32 reached
=============== ================ ========= ======= ============================================

Every prv and kin task proves all 49 assertions of its corner (43 of the checker, the bench's 6
invariants); every cover task reaches all 32 covers (the checker's 33 less
``c_count_saturated``). Cover depth is TIMEOUT_CYC + 24 (26, 28, 280). The slowest task is
``cov_t256_w32``: its last cover (``c_tr_blk_err2_pass_forwarded``) reached at 367 s, against
the runner's 900 s limit per task. With Yices as the cover engine the same target, with the same
covers, ended ``cov_t256_w32`` by the runner's time-out (900 s, at step 258 of 280, before the
timeout covers), and the cover task on the RTL and checker without forwarding took 915 s with
Yices in the same session (``sby`` alone on a scratch copy, no runner limit). With Boolector the
task took 390 s (``sby`` alone) and 343 s (the target) in two earlier runs with the same covers.

Not run: TIMEOUT_CYC 65535 (lint corner only), the cover task at HDATA_W 64 and TIMEOUT_CYC 256.

On the RTL without forwarding
-----------------------------

The same bench on a copy of the RTL as it was before forwarding (every transfer accepted in
TO_ERR2, BLOCKED or BLK_ERR2 refused, the slave closed outside PASS), run by the runner with
every task of the target but ``cov_t256_w32``, and by a bounded check at TIMEOUT_CYC 4 to depth
28 that goes on past each failure (``smtbmc --keep-going``): no task passes. The failing
assertions, over all of them: ``a_open_bus``, ``a_open_forwarded`` (the slave closed in an open
TO_ERR2 or BLK_ERR2 cycle), ``a_forwarded_pass``, ``a_recovered_pass``, ``a_resp_blocked``,
``a_state_blocked``, ``a_state_blk_err1``, ``a_state_blk_err2``, ``a_inv_blocked_pending`` and
``a_inv_len_blocked`` (BLK_ERR1 where the table gives PASS). The kin tasks at TIMEOUT_CYC 2
and 4 fail on ``a_open_bus`` and ``a_open_forwarded`` in the base case; at 256, where 12 steps
hold no timeout, the induction step fails on them and the tasks end UNKNOWN. The cover tasks
leave the four forwarding covers unreached
(``c_forwarded_to_err2``, ``c_forwarded_blk_err2``, ``c_tr_to_err2_pass_forwarded``,
``c_tr_blk_err2_pass_forwarded``). ``a_closed_*``, ``a_refused_error`` and
``a_pending_blocked`` are not violated within the bounded check's 28 steps: that RTL closes the
slave in a superset of the closed cycles.

Faults, each a one-line change in a copy of the RTL with forwarding (deliberate test faults, not
in the product), run by the bounded check above; every one fails:

================================================ ==============================================
fault                                            failing assertions
================================================ ==============================================
slave open in TO_ERR2, BLOCKED and BLK_ERR2      ``a_closed_no_address``, ``a_closed_hready``,
even while pending                               ``a_bus_error_first``
HREADY to the slave from the bus only in PASS    ``a_open_bus``, ``a_open_forwarded``,
                                                 ``a_dp_bound``, ``a_timeout_taken``,
                                                 ``a_inv_len_pass``, ``a_inv_pass_dp``,
                                                 ``inv_wait``
every transfer accepted in TO_ERR2, BLOCKED or   ``a_forwarded_pass``, ``a_recovered_pass``,
BLK_ERR2 to BLK_ERR1 (forwarded yet refused)     ``a_resp_blocked``, ``a_state_blocked``,
                                                 ``a_state_blk_err1``, ``a_state_blk_err2``,
                                                 ``a_inv_blocked_pending``, ``a_inv_len_blocked``
every transfer accepted there to PASS (refused   ``a_refused_error``, ``a_pending_blocked``,
yet PASS)                                        ``a_pass_same_dp``, ``a_bus_error_first``,
                                                 ``a_dp_bound``, ``a_timeout_taken``,
                                                 ``a_inv_len_pass``, ``a_inv_pass_dp``,
                                                 ``inv_pass_dp``, ``inv_wait``
================================================ ==============================================

Tests
-----

``tests/cases/ahb_timeout.list``: unit tests at TIMEOUT_CYC 4, 16 and 256 with HDATA_W 32, and 4
and 256 with HDATA_W 64, each against the reference model in every cycle, with the bound checker
(its assertions compiled in by ``--assert``), from random initial state; system tests with
zdma_top at TIMEOUT_CYC 16 and 256 (HDATA_W 32) and 16 (HDATA_W 64). Built by the test rules of
``tb/ahb_timeout`` and run with the pass rule of ``tb/run-tests`` (exit 0 and a ``PASS`` line),
two tests at a time, on the checker and RTL of the formal run above: 77 passed, 0 failed. Not run
through ``make test``, which runs every list of the project.

================================== ======================================================= ======
tests                              stimulus                                                result
================================== ======================================================= ======
``tmo_normal_*`` (5)               waits below the limit                                   pass
``tmo_hang_forever_*`` (5)         one word hangs for ever; reset in operation             pass
``tmo_waits_above_*`` (5)          random waits up to 2 * TIMEOUT_CYC + 4                  pass
``tmo_hang_finite_*`` (5)          hangs of TIMEOUT_CYC - 1 to 10 * TIMEOUT_CYC            pass
``tmo_slave_error_*`` (5)          slave ERRORs after 0 to TIMEOUT_CYC + 1 waits           pass
``tmo_reset_*`` (5)                hangs with resets in operation                          pass
``tmo_saturate_*`` (5)             over 255 timeouts                                       pass
``tmo_keep_through_error_*`` (5)   a master that keeps its next transfer through ERROR     pass
``tmo_retry_at_once_*`` (5)        a master that retries at once with IDLE then NONSEQ     pass
``tmo_random_*``, ``_keep_*`` (20) all of it, two seeds per build, two kinds of master     pass
``tmo_sys_*_hangT..T+2`` (9)       channel 0's source hangs T to T + 2 cycles              pass
``tmo_sys_*_hangforever`` (3)      channel 0's source hangs for ever                       pass
================================== ======================================================= ======

Every ``keep_through_error`` and ``retry_at_once`` test forwarded transfers from both TO_ERR2 and
BLK_ERR2 (3 to 5 from TO_ERR2 and 27 to 36 from BLK_ERR2 per test, as the tests count them).

Lint
----

``make lint-zdma_ahb_timeout-32-2 lint-zdma_ahb_timeout-32-256 lint-zdma_ahb_timeout-32-65535
lint-zdma_ahb_timeout-64-2 lint-zdma_ahb_timeout-64-65535`` (``verilator --lint-only -Wall`` and
``slang -Weverything -Werror`` of ``rtl/zdma_ahb_timeout.v`` alone and with
``sva/zdma_ahb_timeout_chk.sv``): PASS, no message. ``verible-verilog-format --verify`` passes on
the checker, the bench, the system-test wrapper and the RTL.

Readings of the specification the checker and the model take
------------------------------------------------------------

- The write data of the abandoned transfer is the bus's HWDATA in the data phase's last cycle in
  PASS. An AHB-Lite master holds HWDATA through wait states; the bench does not assume it, so the
  checker takes that cycle's value.
- After an abandoned read, ``m_hwdata`` is not checked: the specification names only the write
  data. Address and control follow the bus in every state (``a_control_follows``).
- The slave's pending state is the checker's own model from the ``m_`` pins, ended by
  ``m_hready`` as the page defines it. In PASS the bus and the slave share their data phase
  (``a_inv_pass_dp``), which holds with any slave as long as the bus's HREADY is the block's
  HREADYOUT during the block's data phase, as every AHB-Lite interconnect makes it.
- The cycle in which the slave ends the abandoned data phase (HREADY high) is still a closed
  cycle: a transfer accepted in it is refused, and with none PASS is the next one, as the timing
  diagram shows (cycles r and r+1).
- The next-state table's row for a transfer accepted in BLOCKED while the slave is not pending
  never applies: the slave is pending in every BLOCKED cycle (``a_inv_blocked_pending``), so
  transfers are forwarded from TO_ERR2 and BLK_ERR2 only, and none from a TO_ERR2 entered straight
  from PASS (``a_straight_pending``).
- A transfer accepted in TO_ERR1 or BLK_ERR1 is not specified and not checked: the block's own
  HREADYOUT is low there, so the bus's HREADY is low in a legal interconnect.
- A slave that holds HREADYOUT low with no data phase stalls the bus in PASS with no timeout: the
  specification counts only cycles in which the slave is pending.
