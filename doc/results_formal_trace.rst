Trace buffer: formal and test results
=====================================

Results as run on the trace buffer's bench and tests, with Yosys 0.69 (``read_slang``), SBY 0.68,
Yices 2.7.0 and Verilator 5.052. Every figure names the target that measured it.

The checker
-----------

``sva/zdma_trace_chk.sv`` is bound to ``zdma_trace``. It is written from the specification page
(Registers, Register details, States). It keeps its own copy of PRE, POST and WINDOW from
accepted APB writes (0 at reset) and counts the RAM writes of each capture. Of the design's
internals it reads only the ``state`` port and, by name in the bind, the RAM wrapper's write port
(``u_ram.wr_en``, ``u_ram.wr_data``, an entry ``{mark, delta, sample}``).

=============================== ==============================================================
assertions                      claim
=============================== ==============================================================
``a_readout_wait``,             a readout read has exactly one wait state (PREADY low in its
``a_readout_one_wait``,         first ACCESS cycle, high in the next), PREADY is low nowhere
``a_pready_low_readout``,       else, PRDATA is stable over both ACCESS cycles. PREADY and
``a_prdata_held``               PSLVERR are looked at in ACCESS only
``a_pslverr_in_access``,        PSLVERR only in ACCESS, never on a read; a read outside the map
``a_read_no_error``,            returns 0
``a_unmapped_read_zero``
``a_write_refused``             PSLVERR on a write exactly when the page refuses it: read-only
                                or outside the map, a strobe other than 4'b1111, a PRE/POST
                                pair that does not fit, WINDOW past the last page,
                                configuration while ARMED or TRIGGERED (CTRL's disarm
                                excepted; WINDOW, the readout page, is taken in every state)
``a_read_stable``               in DONE, STATUS, TRIG_POS and the readout window read the same
                                at every read
``a_idle_next``,                the state table's transitions only; ARMED entered exactly on an
``a_armed_next``,               accepted arm, IDLE from another state exactly on an accepted
``a_triggered_next``,           disarm, TRIGGERED exactly after the marked write; IDLE after a
``a_done_next``,                reset
``a_arm_enters``,
``a_disarm_leaves``,
``a_trigger_enters``,
``a_reset_idle``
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

Covers: every state; every transition of the table (IDLE to ARMED, ARMED to TRIGGERED and to IDLE,
TRIGGERED to DONE and to IDLE, DONE to ARMED and to IDLE); a store on change in ARMED and in
TRIGGERED; the ring overwriting its oldest entry; a window filled (DONE with DEPTH entries kept);
a readout read and a read of the marked entry; a saturated delta; a refused write; a disarm
taken while busy.

The bench
---------

``formal/trace`` (``make formal-trace``) instantiates the core alone. The probe and ``ext_trig``
are free. The APB master keeps the APB4 master rules, each an assumption named for its rule:
``m_idle_in_reset``, ``m_penable_with_psel``, ``m_setup_then_access``, ``m_access_after_setup``,
``m_stable_in_access`` (address, direction, data, strobe, protection held from SETUP through
ACCESS) and ``m_read_strobe_low``; ``s_paddr[1:0]`` is free, as the page ignores it. Reset is
assumed in step 0 only, so a reset in operation is inside the proof. Corners: WIDTH 2, DELTA_W 4,
DEPTH 4 (``d4``) and 8 (``d8``). ``prv`` tasks prove every assertion with abc pdr; ``cov`` tasks
reach every cover with smtbmc and Yices to depth 40, assertions removed. The runner is the
channel bench's ``run_sby.py``: an undecided proof, an unreached cover or a time-out (900 s a
task) fails.

Results
-------

``make formal-trace`` (two tasks at a time): PASS. Times are the runner's, from the task's start.

======== ============ ============================================== ======
task     engine       result                                         time
======== ============ ============================================== ======
prv_d4   abc pdr      30 of 30 assertions PROVEN                     26 s
prv_d8   abc pdr      30 of 30 assertions PROVEN                     331 s
cov_d4   smtbmc yices 20 of 20 covers REACHED                        5 s
cov_d8   smtbmc yices 20 of 20 covers REACHED                        5 s
======== ============ ============================================== ======

The slowest proofs are ``a_readout_mark`` (25 s at d4, 331 s at d8), ``a_read_stable`` (25 s,
249 s), ``a_status_done`` (9 s, 50 s) and ``a_trig_index`` (7 s, 16 s); every other assertion
closes in 5 s or less. The deepest covers: ``c_delta_saturated`` at step 21 and
``c_window_full`` at step 17 (d8).

An earlier run of the same bench, before the page gained WINDOW at 0x020, failed
``a_write_refused`` in both prv tasks on a write to 0x020 that the design took (an address then
outside the map); the page now has WINDOW and the bench passes.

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
(``+verilator+rand+reset+2``) with a fixed seed, under a cycle watchdog.

``trace_sys_planted`` runs the trace buffer on ``zdma_top`` through the test wrapper
``tb/trace/zdma_trace_sys.v``, which takes the probe from ``zdma_top``'s ``frozen_state`` pins
(the live state one cycle late until a hang): the four requester states, the arbiter state, the
pending bits and the step enable, with ``hang`` as ``ext_trig``. The requester is the planted copy
of tb/planted (a deliberate test bug: WAIT ignores abort). After DONE the readout is compared with
the model and must show the abort: requester 0 in WAIT with its request pending and the step enable
low, then WAIT with nothing pending and the arbiter IDLE, held to the trigger entry, HANG_CYC - 1
cycles later.

``make tb-trace``, then ``tb/run-tests`` on ``tests/cases/trace.list``: 29 passed, 0 failed (12 scenarios and two more random seeds at each of the two builds, and the system test).
``trace_saturate_w32d64`` is the longest run, 986,456 cycles; the system test takes 778.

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
