AHB-Lite timeout monitor: formal and test results
=================================================

Results as run on the timeout block's bench and tests, with Yosys (``read_slang``), SBY, Yices,
abc pdr and Verilator 5.052. Every figure names the target that measured it.

The checker
-----------

``sva/zdma_ahb_timeout_chk.sv`` is bound to ``zdma_ahb_timeout``. It reads the state from the
pins: PASS is ``blocked`` low, TO_ERR1 the first blocked cycle, BLK_ERR1 a blocked cycle after a
transfer accepted while blocked, the second cycles follow them. Only ``a_state_*`` and the state
covers read the design's state register, through the bind. The bus-side ERROR rules are checked
while the slave keeps the AHB-Lite response rules (ERROR in two cycles, HREADYOUT high with no
data phase); the bench assumes nothing of the slave.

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
``a_pass_same_dp``           PASS: the bus and the slave are in the same data phase
``a_blocked_no_address``     outside PASS no address phase reaches the slave (``m_hsel`` 0,
                             ``m_htrans`` IDLE), even in the cycle the slave recovers
``a_blocked_hready``         outside PASS the slave's HREADY is its own HREADYOUT
``a_blocked_hrdata``         outside PASS ``s_hrdata`` is 0
``a_blocked_wdata``          outside PASS after an abandoned write, ``m_hwdata`` is that write's
                             data
``a_blocked_accept_error``   a transfer accepted outside PASS gets the block's own ERROR
                             (first cycle next), never the slave
``a_first_forwarded``        the first transfer accepted in PASS after a recovery reaches the
                             slave
``a_timeout_taken``          TIMEOUT_CYC wait cycles in PASS: the block leaves PASS
``a_timeout_not_early``      the block leaves PASS only after TIMEOUT_CYC wait cycles
``a_straight_to_err2``       a count completed in the slave's first ERROR cycle: TO_ERR2 at once
                             (HREADYOUT high, ERROR), a data phase of TIMEOUT_CYC + 1 cycles
``a_resp_*``                 TO_ERR1/BLK_ERR1 ERROR low, TO_ERR2/BLK_ERR2 ERROR high, BLOCKED
                             OKAY with zero wait
``a_recovered_pass``         from TO_ERR2, BLOCKED or BLK_ERR2 with no transfer accepted, PASS
                             in the cycle after the slave is no longer pending
``a_pending_blocked``        blocked while the abandoned data phase goes on
``a_flag``, ``a_count``,     the status pins: sticky flag (a new timeout wins a clear), count
``a_capture``                saturating at 255, capture of the timed-out transfer, all updated in
                             TO_ERR2 and seen from the next cycle
``a_state_*`` (6)            the design's state register is the state the pins show
============================ ==================================================================

Covers: every state, every transition out of PASS, TO_ERR2, BLOCKED and BLK_ERR2, a normal
transfer, a wait one cycle below the limit, a slave ERROR passed on, a timeout, a timeout straight
to TO_ERR2 (``c_straight_to_err2``), a recovery, a transfer accepted and refused in the cycle the
slave recovers (``c_refused_on_recovery``), the first transfer forwarded in PASS after a recovery
(``c_first_forwarded``), an abandoned write ended by the slave while blocked
(``c_abandoned_write``), a clear, a clear in the timeout cycle, and the count at 255 (left out of
the formal covers: 255 timeouts take over a thousand steps; the ``saturate`` tests reach it).

The bench
---------

``formal/ahb_timeout``: one master, the block and a second slave on the bus, HREADY taken from
the slave of the data phase; both slaves free (they may hang for ever). The assumptions are
``f_reset_step0`` (reset in step 0, ``rst_n`` free afterwards) and ``m_address_held_in_wait``
(AHB-Lite master: a transfer or BUSY presented with HREADY low is held, address, control and
master index, except that after the first cycle of an ERROR it may be cancelled to IDLE).

Strengthening invariants for k-induction, in the bench, proven by the pdr tasks and never assumed:
``inv_pending``, ``inv_wait`` and ``inv_record`` tie the design's pending flag, wait count and
recorded transfer (by hierarchical reference) to the checker's records; ``inv_one_dp``,
``inv_recorded`` and ``inv_pass_dp`` relate the data phases. With them k-induction closes at
depth 12 at every corner.

``make formal-ahb-timeout``
---------------------------

As run with ``FORMAL_JOBS=3`` (three tasks in parallel), 643 s in all (time: wall clock of each
task):

=============== ============ ========= ======= ============================================
task            engine       corner    time    result
=============== ============ ========= ======= ============================================
prv_t2_w32      abc pdr      2, 32     3 s     PASS: 42 proven
prv_t4_w32      abc pdr      4, 32     3 s     PASS: 42 proven
prv_t4_w64      abc pdr      4, 64     4 s     PASS: 42 proven
prv_t256_w32    abc pdr      256, 32   4 s     PASS: 42 proven
prv_t256_w64    abc pdr      256, 64   6 s     PASS: 42 proven
kin_t2_w32      smtbmc yices 2, 32     2 s     PASS: 42 proven
kin_t4_w32      smtbmc yices 4, 32     2 s     PASS: 42 proven
kin_t4_w64      smtbmc yices 4, 64     2 s     PASS: 42 proven
kin_t256_w32    smtbmc yices 256, 32   2 s     PASS: 42 proven
kin_t256_w64    smtbmc yices 256, 64   2 s     PASS: 42 proven
cov_t2_w32      smtbmc yices 2, 32     3 s     PASS: 28 reached
cov_t4_w32      smtbmc yices 4, 32     3 s     PASS: 28 reached
cov_t4_w64      smtbmc yices 4, 64     3 s     PASS: 28 reached
cov_t256_w32    smtbmc yices 256, 32   630 s   PASS: 28 reached
=============== ============ ========= ======= ============================================

Every prv and kin task proves all 42 assertions of its corner (36 of the checker, the bench's 6
invariants); every cover task reaches all 28 covers (the checker's 29 less
``c_count_saturated``). Cover depth is TIMEOUT_CYC + 24 (26, 28, 280). The slowest task is
``cov_t256_w32``: 630 s here, its last cover (``c_tr_blk_err2_pass``) reached at 630 s, against
the runner's 900 s limit per task (553 s and 611 s in two earlier runs of the same bench that
differed only in comments). It stays in the target.

Not run: TIMEOUT_CYC 65535 (lint corner only), the cover task at HDATA_W 64 and TIMEOUT_CYC 256.

A check that the new assertions can fail, not part of the target: five one-line faults, each in a
copy of the RTL (deliberate test faults, not in the product), run in ``prv_t4_w32``. Forwarding a
transfer outside PASS fails ``a_blocked_no_address``; ``s_hrdata`` passed through outside PASS
fails ``a_blocked_hrdata``; ``m_hwdata`` passed through outside PASS fails ``a_blocked_wdata``; a
timeout always to TO_ERR1 fails ``a_bus_error_second`` and ``a_resp_to_err2``; recovery taking
priority over a transfer accepted in the same cycle fails the bench's ``inv_pass_dp`` first (pdr
stops there) and the reference model in ``random`` at TIMEOUT_CYC 4 (cycle 19, ``s_hreadyout``).

Tests
-----

``tests/cases/ahb_timeout.list``: unit tests at TIMEOUT_CYC 4, 16 and 256 with HDATA_W 32, and 4
and 256 with HDATA_W 64, each against the reference model in every cycle, with the bound checker,
from random initial state; system tests with zdma_top at TIMEOUT_CYC 16 and 256 (HDATA_W 32) and
16 (HDATA_W 64). The model compares ``s_hrdata`` in every cycle (0 outside PASS) and ``m_hwdata``
in PASS and after an abandoned write. As run (``tb/run-tests`` with ``OMP_NUM_THREADS=3``): 57
passed, 0 failed.

============================== ===================================================== =========
tests                          stimulus and expectations                              result
============================== ===================================================== =========
``tmo_normal_*`` (5)           waits below the limit: no timeout, reads checked       pass
``tmo_hang_forever_*`` (5)     one word hangs for ever; reset in operation recovers   pass
``tmo_waits_above_*`` (5)      random waits up to 2 * TIMEOUT_CYC + 4; recoveries,    pass
                               first transfer forwarded after one
``tmo_hang_finite_*`` (5)      hangs of TIMEOUT_CYC - 1 to 10 * TIMEOUT_CYC; a        pass
                               transfer refused as the slave recovers, the first
                               forwarded after, an abandoned write ended while
                               blocked
``tmo_slave_error_*`` (5)      slave ERRORs after 0 to TIMEOUT_CYC + 1 waits; at      pass
                               least one timeout straight to TO_ERR2
``tmo_reset_*`` (5)            hangs with resets in operation                         pass
``tmo_saturate_*`` (5)         over 255 timeouts: the count saturates                 pass
``tmo_random_*`` (10)          all of it, two seeds per build                         pass
``tmo_sys_*_hangT..T+2`` (9)   channel 0's source hangs T to T + 2 cycles: channel 0  pass
                               BUS_ERROR, channels 1 to 3 OK, copies equal
``tmo_sys_*_hangforever`` (3)  channel 0's source hangs for ever: every channel ends  pass
============================== ===================================================== =========

The ``slave_error`` tests entered TO_ERR2 straight from PASS 69, 55 and 14 times (TIMEOUT_CYC 4,
16, 256 at HDATA_W 32) and 147 and 25 times (4, 256 at HDATA_W 64).

Lint
----

``verilator --lint-only -Wall`` and ``slang -Weverything -Werror`` of ``rtl/zdma_ahb_timeout.v``
with ``sva/zdma_ahb_timeout_chk.sv`` at HDATA_W 32 and 64 with TIMEOUT_CYC 2, 256 and 65535: no
message. ``verible-verilog-format --verify`` passes on the checker, the bench, the system-test
wrapper and the RTL.

Readings of the specification the checker and the model take
------------------------------------------------------------

- The write data of the abandoned transfer is the bus's HWDATA in the data phase's last cycle in
  PASS. An AHB-Lite master holds HWDATA through wait states; the bench does not assume it, so the
  checker takes that cycle's value.
- After an abandoned read, ``m_hwdata`` is not checked: the specification names only the write
  data. Address and control to the slave outside PASS are not checked either (the slave sees
  ``m_hsel`` 0 and IDLE).
- The cycle in which the slave ends the abandoned data phase (HREADY high) is still a blocked
  cycle; PASS is the next one, as the timing diagram shows (cycles r and r+1).
- A slave that holds HREADYOUT low with no data phase stalls the bus in PASS with no timeout: the
  specification counts only cycles in which the slave is pending.
