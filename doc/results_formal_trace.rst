Trace buffer: formal and test results
=====================================

Results as run on the trace buffer's bench and tests, with Yosys 0.69 (``read_slang``), SBY 0.68,
Yices 2.7.0 and Verilator 5.052. Every figure names the target that measured it.

The checker
-----------

``sva/zdma_trace_chk.sv`` is bound to ``zdma_trace``. It is written from the specification page
(Ports, Registers, Register details with "APB timing", States). It keeps its own copy of the
configuration (CTRL's enables, MASK, MATCH, EDGE, PRE, POST, WINDOW) from accepted APB writes (0
at reset) and counts the RAM writes of each capture. Of the design's internals it reads only the
``state`` port and, by name in the bind, the RAM wrapper's write port (``u_ram.wr_en``,
``u_ram.wr_data``, an entry ``{mark, delta, sample}``).

Every APB rule is stated at APB edges, the cycles with ``pclken`` high. A *SETUP edge* is a SETUP
cycle with ``pclken`` high, an *ACCESS edge* an ACCESS cycle with ``pclken`` high, and a transfer
completes at the ACCESS edge with PREADY high: that cycle is where a write takes effect and where
PSLVERR and PRDATA are the answer. A helper register marks the first ACCESS phase (the ACCESS
cycles up to and including the first ACCESS edge). The capture rules are checked in every
``clk`` cycle.

=============================== ==============================================================
assertions                      claim
=============================== ==============================================================
``a_readout_wait``,             a readout read has one APB wait state: PREADY low through its
``a_readout_one_wait``,         first ACCESS phase, held cycles and first ACCESS edge included,
``a_pready_low_readout``        high after that edge; PREADY is low nowhere else (SETUP, idle,
                                any other ACCESS)
``a_prdata_held``               PRDATA of a read is stable through ACCESS: every held cycle and
                                both phases of a readout read
``a_pready_hold``,              between APB edges the slave's registers hold: after a cycle with
``a_prdata_hold``               ``pclken`` low (and no reset) PREADY and PRDATA keep their value
``a_pslverr_in_access``,        PSLVERR only in ACCESS; at the ACCESS edge never on a read; a
``a_read_no_error``,            read outside the map returns 0
``a_unmapped_read_zero``
``a_write_refused``             PSLVERR at a write's ACCESS edge exactly when the page refuses
                                it: read-only or outside the map, a strobe other than 4'b1111, a
                                PRE/POST pair that does not fit, WINDOW past the last page,
                                configuration while ARMED or TRIGGERED at the ACCESS edge (CTRL's
                                disarm excepted; WINDOW, the readout page, is taken in every
                                state)
``a_read_ctrl``,                the configuration reads back as taken at ACCESS edges, 0 after
``a_read_trigger_cfg``,         reset: CTRL's enables (written by a CTRL write taken in IDLE or
``a_read_range_cfg``            DONE, kept by a disarm during a capture), ``arm`` and ``disarm``
                                read 0; MASK, MATCH and EDGE with the bits above WIDTH 0; PRE,
                                POST and WINDOW
``a_read_stable``               in DONE, STATUS, TRIG_POS and the readout window read the same
                                at every read whose SETUP edge was in DONE
``a_idle_next``,                the state table's transitions only; ARMED entered exactly in the
``a_armed_next``,               cycle after the ACCESS edge of an accepted arm, IDLE from another
``a_triggered_next``,           state exactly after that of an accepted disarm, so an arm or a
``a_done_next``,                disarm acts once per transfer and never between edges;
``a_arm_enters``,               TRIGGERED exactly after the marked write
``a_disarm_leaves``,
``a_trigger_enters``
``a_reset_idle``,               a reset in any cycle, ``pclken`` high or low, leaves IDLE with
``a_reset_pready``              PREADY high
``a_no_write_idle_done``        no RAM write in IDLE or DONE
``a_write_sample``,             an entry holds the cycle's probe and the cycles since the
``a_write_delta``               previous entry (0 for the first, saturating)
``a_store_armed``,              store-on-change: ARMED stores in its first cycle and on every
``a_store_triggered``,          change, TRIGGERED on every change until POST entries follow;
``a_store_only_change``         nothing else is stored but the trigger entry
``a_mark_armed``,               the mark: in ARMED only, not in its first cycle, once a capture
``a_one_mark``
``a_post_at_most``,             at most POST entries after the trigger entry, exactly POST at
``a_post_exact_done``           DONE
``a_trig_index``,               in DONE: TRIG_POS's index is the entries kept before the trigger
``a_status_done``,              (at most PRE), STATUS shows DONE and that + 1 + POST entries,
``a_readout_mark``              the readout marks the trigger entry and no other
=============================== ==============================================================

A configuration write's effect inside its own transfer shows at the ports only through the state
and PSLVERR: no read can fall between its SETUP and ACCESS edges, and configuration is refused
while a capture, which would use it, runs. So "one effect per transfer" is checked by
``a_arm_enters``, ``a_disarm_leaves``, ``a_write_refused`` and the read-back assertions, not by
looking at the design's configuration registers. PSLVERR is not asserted stable between edges:
the page fixes only its value at the ACCESS edge, and the busy check may change within a held
ACCESS when a capture ends (``c_cfg_taken_after_busy_setup``).

=================================== ==========================================================
covers                              reached when
=================================== ==========================================================
``c_idle``, ``c_armed``,            every state
``c_triggered``, ``c_done``
``c_idle_to_armed``,                every transition of the state table
``c_trigger_taken``,
``c_armed_disarm``,
``c_triggered_done``,
``c_triggered_disarm``,
``c_done_rearm``, ``c_done_disarm``
``c_store_on_change``,              a store on change in ARMED and in TRIGGERED
``c_store_post``
``c_ring_wrapped``                  the ring overwrote its oldest entry before the trigger
``c_window_full``                   DONE with DEPTH entries kept
``c_readout``, ``c_readout_mark``   a readout read in DONE, a read of the marked entry
``c_delta_saturated``               a saturated delta
``c_write_refused``,                a refused write; a disarm taken while busy
``c_disarm_while_busy``
``c_held_arm``                      an arm taken with ``pclken`` low in its SETUP and in its
                                    ACCESS
``c_held_readout``                  an ENTRY read with ``pclken`` low in SETUP and in both
                                    ACCESS phases
``c_done_in_held_access``           a capture triggers in a held ACCESS cycle and reaches DONE
                                    before that ACCESS ends
``c_cfg_taken_after_busy_setup``    configuration set up during a capture and taken at its
                                    ACCESS edge, the capture having ended in between
``c_reset_between_edges``           a reset in a held ACCESS cycle (``pclken`` low) during a
                                    capture
=================================== ==========================================================

The bench
---------

``formal/trace`` (``make formal-trace``) instantiates the core alone. The probe, ``ext_trig`` and
``pclken`` are free: ``pclken`` is not constrained at all, and the proofs need no bound on how
long it stays low (every assertion is a safety property). The APB master keeps the APB4 master
rules at APB edges, each an assumption named for its rule: ``m_idle_in_reset`` (idle in reset and
the cycle after), ``m_hold_between_edges`` (after a cycle with ``pclken`` low every APB signal
holds), ``m_penable_with_psel``, ``m_setup_then_access`` (a SETUP edge is followed by ACCESS, an
ACCESS edge with PREADY low stays in ACCESS), ``m_access_after_setup`` (ACCESS only after a SETUP
edge, a waited ACCESS edge or a held ACCESS cycle), ``m_stable_in_access`` (address, direction,
data, strobe, protection held from SETUP through ACCESS) and ``m_read_strobe_low``;
``s_paddr[1:0]`` is free, as the page ignores it. Reset is assumed in step 0 only, so a reset in
operation, in any cycle and at any ``pclken``, is inside the proof. Corners: WIDTH 2, DELTA_W 4,
DEPTH 4 (``d4``) and 8 (``d8``). ``prv`` tasks prove every assertion with abc pdr; ``cov`` tasks
reach every cover with smtbmc and Yices to depth 40, assertions removed. The runner is the
channel bench's ``run_sby.py``: an undecided proof, an unreached cover or a time-out (900 s a
task) fails.

Results
-------

``make formal-trace`` with ``FORMAL_JOBS=2`` (two tasks at a time): PASS, about 6 minutes for
the target. Times are the runner's, from the task's start.

====================== ============ ============================================== ======
task                   engine       result                                         time
====================== ============ ============================================== ======
prv_d4                 abc pdr      36 of 36 assertions PROVEN                     98 s
prv_d8                 abc pdr      34 assertions PROVEN (all but the next two)    90 s
prv_d8_read_stable     abc pdr      ``a_read_stable`` PROVEN                       77 s
prv_d8_readout_mark    abc pdr      ``a_readout_mark`` PROVEN                      251 s
cov_d4                 smtbmc yices 25 of 25 covers REACHED                        8 s
cov_d8                 smtbmc yices 25 of 25 covers REACHED                        9 s
====================== ============ ============================================== ======

At DEPTH 8 every assertion is proven in one of the three prv_d8 tasks. In one task with the other
34, ``a_read_stable`` and ``a_readout_mark`` took 800 s of the runner's 900 s (and 699 s in a
second run of that task alone), and 708 s as a pair in a task of their own; each alone closes in
the times above, so each has its task. The slowest of the others: ``a_read_stable`` and
``a_readout_mark`` at d4 (98 s), ``a_status_done`` (37 s at d4, 89 s at d8) and ``a_trig_index``
(28 s, 49 s); every other assertion closes in 40 s or less. The deepest covers:
``c_delta_saturated`` at step 21 and ``c_window_full`` at step 16 (d8); the held-phase covers are
reached at steps 6 to 8.

The bench tells apart a core that decodes SETUP and ACCESS in every ``clk`` cycle. On a copy of the
core that ignores ``pclken`` (an unused port), the same checker and bench, run by the runner called
directly (no make target) with abc pdr told to keep going after a failure so that every assertion
gets a verdict, fail both prv tasks with the same 16 assertions: ``a_pready_low_readout``,
``a_readout_wait``, ``a_pready_hold``, ``a_prdata_hold``, ``a_arm_enters``, ``a_disarm_leaves``,
``a_trigger_enters``, ``a_read_ctrl``, ``a_one_mark``, ``a_write_delta``, ``a_store_triggered``,
``a_post_at_most``, ``a_post_exact_done``, ``a_trig_index``, ``a_status_done`` and
``a_readout_mark``; the other 20 are proven. In the shortest counterexample of ``a_arm_enters`` a
CTRL arm's ACCESS is held for one cycle: the copy arms in its first ACCESS cycle and answers the
write at its ACCESS edge with PSLVERR; the capture assertions then fail because the checker's
capture starts at that edge. Both cov tasks fail on ``c_held_readout``, unreached: the copy has no
wait state at an ENTRY read's first ACCESS edge when that phase is held.

The checker also runs in the C++ tests: after ``make tb-trace``, the commands of
``tests/cases/trace.list`` and ``tests/cases/trace_bridge.list``, run two at a time outside
``tb/run-tests``, passed, 119 and 5, with no assertion failing. The unit test built by hand on the
copy above fails ``trace_match_k2_w8d16`` and ``trace_rearm_k4_w8d16`` on ``a_arm_enters`` and
passes ``trace_match_w8d16`` (``pclken`` tied high).

Tests
-----

``tb/trace`` (``make tb-trace``, list ``tests/cases/trace.list``) runs the core with the bound
checker against the reference model ``tb/trace/trace_model.h`` written from the page: the state is
compared every cycle, every APB response with the model's, and after DONE the whole window is read
out over APB and compared entry by entry with STATUS and TRIG_POS. Builds: WIDTH 32, DEPTH 64,
DELTA_W 16 (the defaults) and WIDTH 8, DEPTH 16, DELTA_W 4. Scenarios: match, edge, ext, AND and
OR of two and three sources, no source enabled, PRE/POST at both ends of their range with an early
and a late trigger, a delta of 2^DELTA_W - 1 (no saturation), 2^DELTA_W and more (saturation),
re-arm from DONE, disarm in ARMED, TRIGGERED and DONE, refused writes, reset in ARMED, TRIGGERED,
DONE and during a readout read, and random captures; every run from random initial state
(``+verilator+rand+reset+2``) with a fixed seed, under a cycle watchdog. The APB master raises
``pclken`` once every K cycles, or at random, and holds every phase between edges; each of the
scenarios above runs at K = 1, and match, rearm, disarm, refused writes, window, reset and random
also at K = 2, 3, 4, 8 and at random. Three more scenarios: ``held`` (K = 4 and 8: a capture that
triggers and reaches DONE while a transfer's phases are held, and a write set up while the capture
runs and taken at its ACCESS edge once it has ended), ``reset_edge`` (resets between APB edges and
at edges, in every phase of a write and an ENTRY read, in ARMED and TRIGGERED) and ``once``
(every write taken exactly once, by read-back).

``trace_bridge_*`` (list ``tests/cases/trace_bridge.list``) runs the core behind
``zdma_apb_bridge``, both at their defaults, both checkers bound, at ``pclken`` once every 1, 2, 4
and 8 cycles and at random: configuration, one arm, a capture that triggers and finishes while the
next transfer's phases are held, the readout, then refused writes and 300 random transfers, every
AHB response and entry against the reference model.

``trace_sys_planted`` runs the trace buffer on ``zdma_top`` through the test wrapper
``tb/trace/zdma_trace_sys.v``, which takes the probe from ``zdma_top``'s ``frozen_state`` pins
(the live state one cycle late until a hang): the four requester states, the arbiter state, the
pending bits and the step enable, with ``hang`` as ``ext_trig``. The requester is the planted copy
of tb/planted (a deliberate test bug: WAIT ignores abort). After DONE the readout is compared with
the model and must show the abort: requester 0 in WAIT with its request pending and the step enable
low, then WAIT with nothing pending and the arbiter IDLE, held to the trigger entry, HANG_CYC - 1
cycles later.

The test builds, then ``tb/run-tests`` on ``tests/cases/trace.list`` and
``tests/cases/trace_bridge.list``: 124 passed, 0 failed (119 and 5). On a copy of the core that
ignores ``pclken`` (an unused port, the decode of every ``clk`` cycle), 88 of the 90 new unit
tests fail (the two that pass run at K = 1), and the bridge test fails at every pattern but K = 1.
``trace_saturate_w32d64`` is the longest run, 986,456 cycles; the planted-bug system test takes
778.

In the system test the abort lands in cycle 53; the readout shows requester 0 in WAIT with pending
bit 0 set and the step enable low, then WAIT with nothing pending and the arbiter IDLE for 63
cycles, to the trigger entry (index 108, hang from cycle 118).

Not run
-------

- DEPTH above 256 (the WINDOW pages) is neither in the formal corners nor in the C++ builds: the
  checker's readout index and the model's use WINDOW, but no run has had a second page.
- The formal corners are WIDTH 2 and DELTA_W 4 only; the C++ tests cover WIDTH 8 and 32 and
  DELTA_W 4 and 16.
- No k-induction: abc pdr closes both corners.
- The system test runs the planted requester only; the product requester's run is
  tb/planted's ``hang_top_fixed``, which has no trace buffer.
