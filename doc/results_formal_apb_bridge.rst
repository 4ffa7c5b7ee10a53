AHB-Lite to APB4 bridge: formal and test results
================================================

Results as run on the bridge's bench and tests, with Yosys 0.69 (``read_slang``), SBY 0.68,
Yices 2.7.0 and Verilator 5.052. Every figure names the target that measured it.

The checker
-----------

``sva/zdma_apb_bridge_chk.sv`` is bound to ``zdma_apb_bridge``. It follows each AHB transfer from
the ports (decode, strobes and PPROT from the specification page) and reads two design registers
by name, ``ahb_state_reg`` and ``apb_state_reg``, only to compare them with the page's encodings.

=============================== ==============================================================
assertions                      claim
=============================== ==============================================================
``a_psel_onehot0``,             at most one PSEL; PENABLE only with PSEL; SETUP for one APB
``a_penable_with_psel``,        edge, then ACCESS; ACCESS only after SETUP or a waited ACCESS;
``a_setup_to_access``,          PSEL, PADDR, PWRITE, PWDATA, PSTRB, PPROT held through ACCESS;
``a_access_after_setup``,       PENABLE falls after the ACCESS that samples PREADY high
``a_access_wait_holds``,
``a_access_ends``
``a_stable_between_edges``      every APB output changes only after a cycle with ``pclken``
                                high, or at a reset
``a_idle_keeps_fields``,        idle: PADDR, PWRITE, PWDATA, PSTRB, PPROT keep their values;
``a_pstrb_read_zero``,          PSTRB 0 on reads; all APB outputs 0 after a reset
``a_reset_values``
``a_setup_on_time``,            each mapped, aligned transfer gets its SETUP at the first APB
``a_setup_only_when_due``,      edge at or after its address phase (read) or its first
``a_no_early_setup``,           data-phase cycle (write), to the slave of its region, with its
``a_apb_idle_outside``,         address, direction, strobes, PPROT and HWDATA; no other SETUP;
``a_complete_started``,         APB idle outside a mapped transfer; SETUPs counted against
``a_count_match``               accepted transfers
``a_resp_idle``,                the AHB response of each data-phase cycle: OKAY with no wait
``a_resp_err1``,                outside a transfer, the two-cycle ERROR of a refused transfer,
``a_resp_err2``,                wait states until the APB access completes, then OKAY, or the
``a_resp_apb_wait``,            first ERROR cycle on PSLVERR; HRDATA the selected slave's
``a_resp_apb_okay``,            PRDATA, 0 when none
``a_resp_apb_error``,
``a_hrdata_mux``
``a_error_second_cycle``,       ERROR is HREADYOUT low then high
``a_error_first_cycle``
``a_hready_trusted``            HREADY equals HREADYOUT in the bridge's own data phase
``a_ahb_state``,                the state registers hold the page's encodings (the unused APB
``a_apb_state``                 code is never seen after reset)
``a_k1_read_complete``,         with ``pclken`` high since the address phase: a read completes
``a_k1_read_progress``,         in data-phase cycle 2, a write in 3, plus one per wait state
``a_k1_write_complete``,
``a_k1_write_progress``
=============================== ==============================================================

The bench
---------

``formal/apb_bridge`` instantiates the bridge as the only slave on its bus: ``s_hready`` is
``s_hreadyout``. The AHB master keeps the AHB-Lite master rules, each an assumption named for its
rule: ``m_address_control_held`` (address and control held while a NONSEQ or SEQ transfer waits,
except HTRANS going to IDLE in the first ERROR cycle) and ``m_write_data_held`` (HWDATA held
through a waited write data phase). The APB slaves (PREADY, PSLVERR, PRDATA) and ``pclken`` are
free; reset is assumed in step 0 only, so a reset in operation is inside the proof. Corners:
NAPB 1, 2 and 4 with the default map, and map1 at NAPB 2 and 4: overlapping regions (the lowest
index wins), a base and a size off the word grid (slave 0 at ``0x4000_0002``, ``0x1FFE`` bytes),
a region running past 2^32 (``0xFFFF_FF00``, 4 KB) and one ending at it (``0x8000_0000``).

``make formal-apb-bridge``
--------------------------

The target ran every task below with ``FORMAL_JOBS=2`` in 54 s of wall time; the runner fails on
anything but every assertion proven and every cover reached. Assertions, abc pdr (seconds from
the start of the task to the proof):

========================== == == == ======= =======
assertion                  n1 n2 n4 n2_map1 n4_map1
========================== == == == ======= =======
``a_access_after_setup``   3  3  3  2       4
``a_access_ends``          3  3  3  2       4
``a_access_wait_holds``    4  4  4  3       9
``a_ahb_state``            4  4  4  3       5
``a_apb_idle_outside``     4  4  4  3       5
``a_apb_state``            4  4  4  3       5
``a_complete_started``     4  4  4  3       5
``a_count_match``          7  8  8  9       10
``a_error_first_cycle``    4  4  4  3       5
``a_error_second_cycle``   3  3  4  3       5
``a_hrdata_mux``           3  3  3  2       4
``a_hready_trusted``       2  2  2  2       3
``a_idle_keeps_fields``    9  9  13 10      15
``a_k1_read_complete``     5  6  6  5       7
``a_k1_read_progress``     5  6  6  5       7
``a_k1_write_complete``    5  6  6  5       7
``a_k1_write_progress``    5  6  6  5       7
``a_no_early_setup``       4  4  4  3       5
``a_penable_with_psel``    4  4  4  3       5
``a_psel_onehot0``         14 3  4  3       5
``a_pstrb_read_zero``      4  3  4  3       5
``a_reset_values``         4  4  4  3       5
``a_resp_apb_error``       4  4  4  3       5
``a_resp_apb_okay``        4  4  4  3       5
``a_resp_apb_wait``        3  3  4  3       5
``a_resp_err1``            4  4  4  3       5
``a_resp_err2``            4  4  4  3       5
``a_resp_idle``            4  4  4  3       5
``a_setup_on_time``        14 12 18 18      20
``a_setup_only_when_due``  4  4  4  3       5
``a_setup_to_access``      6  7  7  7       12
``a_stable_between_edges`` 4  4  7  3       9
========================== == == == ======= =======

All 160 are PROVEN. Covers, smtbmc yices, depth 16, assertions removed (step reached, seconds):

========================== ==== ==== ==== ======= =======
cover                      n1   n2   n4   n2_map1 n4_map1
========================== ==== ==== ==== ======= =======
``c_accept_in_err2``       4, 2 4, 3 4, 4 4, 3    4, 3
``c_access_between_edges`` 4, 2 4, 3 4, 3 4, 2    4, 2
``c_access_to_idle``       2, 1 2, 1 2, 1 2, 1    2, 1
``c_access_to_setup``      5, 3 5, 3 5, 4 5, 3    5, 3
``c_access_wait``          4, 2 4, 3 4, 3 4, 2    4, 3
``c_ahb_state_apb``        3, 2 3, 2 3, 2 3, 1    3, 2
``c_ahb_state_err1``       3, 2 3, 2 3, 2 3, 1    3, 2
``c_ahb_state_err2``       4, 2 4, 3 4, 4 4, 3    4, 3
``c_ahb_state_idle``       2, 1 2, 1 2, 1 2, 1    2, 1
``c_apb_state_access``     4, 2 4, 3 4, 3 4, 2    4, 2
``c_apb_state_idle``       2, 1 2, 1 2, 1 2, 1    2, 1
``c_apb_state_setup``      3, 2 3, 2 3, 2 3, 1    3, 2
``c_b2b_reads``            5, 3 5, 3 5, 4 5, 3    5, 3
``c_b2b_writes``           5, 3 5, 4 5, 4 5, 3    5, 3
``c_hsize_over_word``      2, 1 2, 2 2, 1 2, 1    2, 1
``c_htrans_busy``          2, 1 2, 2 2, 2 2, 1    2, 2
``c_htrans_idle``          2, 1 2, 1 2, 1 2, 1    2, 1
``c_k1_read``              4, 2 4, 3 4, 3 4, 2    4, 3
``c_k1_read_waited``       6, 3 6, 4 6, 4 6, 4    6, 4
``c_k1_write``             5, 3 5, 4 5, 4 5, 3    5, 3
``c_misaligned_half``      2, 1 2, 2 2, 1 2, 1    2, 1
``c_misaligned_word``      2, 1 2, 2 2, 1 2, 1    2, 1
``c_okay_read``            4, 2 4, 3 4, 4 4, 3    4, 3
``c_okay_write``           5, 3 5, 4 5, 4 5, 3    5, 3
``c_pslverr_read``         4, 2 4, 3 4, 3 4, 2    4, 3
``c_pslverr_write``        5, 3 5, 4 5, 4 5, 3    5, 3
``c_read_waits_for_edge``  4, 2 4, 3 4, 3 4, 2    4, 2
``c_refused_after_okay``   4, 2 4, 3 4, 4 4, 3    4, 3
``c_reset_in_access``      4, 2 4, 3 4, 3 4, 2    4, 3
``c_setup_between_edges``  3, 2 3, 2 3, 2 3, 2    3, 2
``c_setup_from_bus``       2, 1 2, 2 2, 2 2, 1    2, 1
``c_unmapped``             2, 1 2, 2 2, 1 2, 1    2, 1
``c_write_setup``          4, 2 4, 3 4, 3 4, 2    4, 2
``g_slave[0].c_psel``      3, 2 3, 2 3, 2 3, 1    3, 2
``g_slave[1].c_psel``      -    3, 2 3, 2 3, 2    3, 2
``g_slave[2].c_psel``      -    -    3, 3 -       3, 2
``g_slave[3].c_psel``      -    -    3, 2 -       3, 2
========================== ==== ==== ==== ======= =======

Every cover that exists in a corner is reached (``-``: the slave does not exist at that NAPB).

Tasks:

=============== ====== ========
task            result time (s)
=============== ====== ========
``prv_n1``      PASS   15
``prv_n2``      PASS   12
``prv_n4``      PASS   19
``prv_n2_map1`` PASS   18
``prv_n4_map1`` PASS   20
``cov_n1``      PASS   3
``cov_n2``      PASS   5
``cov_n4``      PASS   5
``cov_n2_map1`` PASS   4
``cov_n4_map1`` PASS   4
=============== ====== ========


Not run
-------

- k-induction. A transfer can wait for an APB edge for as long as ``pclken`` stays low, in
  registers the checker does not name; an induction trace of any depth can start in such a wait
  with a held transfer that differs from the checker's, so it does not close (tried at depth 8:
  UNKNOWN). abc pdr proves every assertion instead.
- NAPB 16 in the formal bench; it is run in the C++ tests.
- The unused APB state code is unreachable after reset; its recovery to IDLE is not covered
  (``a_apb_state`` proves it is never entered).

The C++ tests
-------------

``tb/apb_bridge`` builds the bridge with the bound checker at NAPB 1, 4 and 16 with the default
map and at NAPB 4 with map1 (``make tb-apb-bridge``); ``tests/cases/apb_bridge.list`` runs 67 tests
from random initial state. Every cycle the pins are compared with a cycle model of the page; each
transfer's response and read data with a model of the slaves' register contents, each APB access
with its transfer; the slaves' memories with the content model at the end. Scenarios: every HSIZE
at every byte offset in every region, the ends of each region and the addresses just outside the
map, 3,000 random transfers (unmapped, misaligned, HSIZE over a word, PSLVERR words, up to three
wait states, IDLE and BUSY between transfers), the same with resets in operation, each with
``pclken`` every 1, 2 or 4 cycles or random; and the Cycles table measured at K = 1, 2 and 4 and
every offset of the address phase against the APB edges (103 lines of "measured X, formula Y"
per NAPB). All 67 pass.

Deliberate test bugs
--------------------

These are deliberate test bugs, each applied to a copy of the RTL in the build folder, never to
the design, to show that the checks can fail:

=========================== ===================================== ===================================
bug                         formal (prv_n4, prv_n4_map1 for the   C++ tests
                            last)
=========================== ===================================== ===================================
write starts in its address ``a_no_early_setup``,                 cycle model mismatch (sizes, random,
phase                       ``a_setup_only_when_due`` fail        cycles)
PSTRB set on a held read    ``a_pstrb_read_zero``,                caught at K = 2 (random, cycles);
                            ``a_setup_on_time`` fail              not at K = 1, where reads never wait
PSLVERR dropped from HRESP  ``a_error_first_cycle`` fails         caught (random, cycles)
halfword at an odd address  ``a_ahb_state``, ``a_resp_err1`` fail caught (sizes, random)
accepted
overlap: no lowest-index    ``a_psel_onehot0``,                   caught with map1 only (two PSELs);
pick                        ``a_setup_on_time`` fail              the default map has no overlap
=========================== ===================================== ===================================
