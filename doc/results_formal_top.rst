Formal results: subsystem
=========================

Results of ``make formal-top`` as run, on the bench in ``formal/top``, with Yosys 0.69
(``read_slang``), SBY 0.68, ABC as shipped with Yosys and Yices 2.7.0. The target runs its
SymbiYosys tasks ``FORMAL_JOBS`` at a time (default 2), prints one row per property (property,
corner, engine, result, time) and one per task, and ends with ``PASS formal-top`` only when every
task ended PASS and every property in it was proven or reached. A task is stopped at 900 s; a
time-out, UNKNOWN, ERROR or a missing status fails the target.

The bench
---------

``zdma_top_fv`` instantiates zdma_top with BURST_MAX 16, COUNT_W 16, HANG_CYC 64 and the NREQ,
GATE_DIV and HDATA_W of the corner. Every channel pin (source, destination, word count, start,
abort), ``cg_en``, ``hang_clear``, ``rst_n`` after step 0 and the slave's HRDATA, HREADY and HRESP
are free inputs. The slave environment (shared with the channel bench) constrains HREADY and
HRESP to the AHB-Lite slave rules and nothing else: wait states of any length and ERROR on any
data phase are part of every proof. No width is reduced: 32-bit addresses, 16-bit counts and the
full burst buffer of every channel.

Checkers, all bound to zdma_top by their own files:

- top checker (``sva/zdma_top_chk.sv``): at most one owner; no stuck requester; the hang
  condition (a requester waits, the arbiter is IDLE, nothing is pending) never holds; ``hang``
  never rises; the multiplexer routes the owner's HADDR, HTRANS, HBURST, HSIZE, HWRITE and HWDATA
  (zeros and HTRANS IDLE with no owner), ``m_hmaster`` is the owner's index and HPROT the data
  constant; the hang monitor's state input is the frozen-pin map of the live state and the frozen
  pins follow it while no hang is held; the divider phase stays below GATE_DIV and the step
  enable is phase 0.
- pair checker (``sva/zdma_pair_chk.sv``, bound by ``sva/zdma_top_pair_bind.sv``): no stuck
  requester, one owner and one grant, the request and own vectors against the requesters'
  states, the pair invariants (an owner is never pending and never sampled), and L_RG of
  :doc:`latency` per requester for every pattern of ``cg_en``, void for a wait in which a tenure
  exceeds T.
- channel checker (``sva/zdma_chan_chk.sv``), one per channel, run by the top checker in the
  context of this arbiter: the error table and status levels, the CHECK cycle, the AHB-Lite master
  rules, aborts, L_AI of :doc:`latency` and the tenure bound (see :doc:`results_formal_chan` for
  the list). The chunk-plan assertions (``a_plan_*``, ``a_run_ok_*``) are removed here as on the
  channel bench.

Assumptions, all of them (``formal/chan/zdma_ahb_slave_env.sv``):

========================= ==================================================================
assumption                rule
========================= ==================================================================
``f1_reset_step0``        reset in step 0; ``rst_n`` is free afterwards, so a reset in
                          operation is part of every proof
``s1_idle_okay``          AHB-Lite: with no data phase in progress (no transfer, or IDLE) the
                          slave answers zero-wait OKAY
``s2_error_second``,      AHB-Lite: ERROR is a two-cycle response, HREADY low then high; OKAY
``s2_error_first_before`` otherwise, with any HREADY
========================= ==================================================================

Tasks
-----

===================== ============= ================================================ =========
task                  NREQ          checkers                                         engine
===================== ============= ================================================ =========
``prv_n1_*``          1             top, pair with L_RG, channel with L_AI           abc pdr
``prv_n2_*``          2             top, pair with L_RG, channel with L_AI           abc pdr
``prv_n4_*``          4             top, pair, channel; L_RG and L_AI left out       abc pdr
``prv_n16_*``         16            top, pair; L_RG, L_AI and channel checkers out   abc pdr
``cov_*``             1, 2, 4, 16   every cover, assertions removed                  smtbmc
                                                                                     yices
===================== ============= ================================================ =========

Each ``prv`` task is one abc pdr run holding all of its task's assertions at once; none is
assumed. ``*`` stands for the six corners HDATA_W 32 and 64 (``w32``, ``w64``) by GATE_DIV 1, 2
and 8 (``d1``, ``d2``, ``d8``).

Results as run
--------------

``make BUILD=<build> FORMAL_JOBS=2 formal-top`` on a shared 8-core machine (load average 15 to 20
from other jobs): ``PASS formal-top``, 42 min 16 s wall for the 28 tasks. Times are per task,
wall clock, model building included. BURST_MAX 16, COUNT_W 16 throughout.

The 18 corners NREQ {1, 4, 16} x GATE_DIV {1, 2, 8} x HDATA_W {32, 64}, then NREQ 2 and the
cover tasks. Checkers: T top, P pair, C channel (one per channel), L the latency bounds L_RG and
L_AI.

============== ==== ======= ======== ======== ============ =========== ====== =====
task           NREQ HDATA_W GATE_DIV checkers engine       properties  result time
============== ==== ======= ======== ======== ============ =========== ====== =====
prv_n1_w32_d1  1    32      1        T P C L  abc pdr      59 proven   PASS   50 s
prv_n1_w32_d2  1    32      2        T P C L  abc pdr      61 proven   PASS   60 s
prv_n1_w32_d8  1    32      8        T P C L  abc pdr      59 proven   PASS   63 s
prv_n1_w64_d1  1    64      1        T P C L  abc pdr      59 proven   PASS   60 s
prv_n1_w64_d2  1    64      2        T P C L  abc pdr      61 proven   PASS   50 s
prv_n1_w64_d8  1    64      8        T P C L  abc pdr      59 proven   PASS   63 s
prv_n4_w32_d1  4    32      1        T P C    abc pdr      184 proven  PASS   416 s
prv_n4_w32_d2  4    32      2        T P C    abc pdr      186 proven  PASS   407 s
prv_n4_w32_d8  4    32      8        T P C    abc pdr      184 proven  PASS   422 s
prv_n4_w64_d1  4    64      1        T P C    abc pdr      184 proven  PASS   395 s
prv_n4_w64_d2  4    64      2        T P C    abc pdr      186 proven  PASS   470 s
prv_n4_w64_d8  4    64      8        T P C    abc pdr      184 proven  PASS   399 s
prv_n16_w32_d1 16   32      1        T P      abc pdr      16 proven   PASS   31 s
prv_n16_w32_d2 16   32      2        T P      abc pdr      18 proven   PASS   33 s
prv_n16_w32_d8 16   32      8        T P      abc pdr      16 proven   PASS   35 s
prv_n16_w64_d1 16   64      1        T P      abc pdr      16 proven   PASS   40 s
prv_n16_w64_d2 16   64      2        T P      abc pdr      18 proven   PASS   39 s
prv_n16_w64_d8 16   64      8        T P      abc pdr      16 proven   PASS   37 s
prv_n2_w32_d1  2    32      1        T P C L  abc pdr      104 proven  PASS   181 s
prv_n2_w32_d2  2    32      2        T P C L  abc pdr      106 proven  PASS   151 s
prv_n2_w32_d8  2    32      8        T P C L  abc pdr      104 proven  PASS   453 s
prv_n2_w64_d1  2    64      1        T P C L  abc pdr      104 proven  PASS   144 s
prv_n2_w64_d2  2    64      2        T P C L  abc pdr      106 proven  PASS   183 s
prv_n2_w64_d8  2    64      8        T P C L  abc pdr      104 proven  PASS   403 s
cov_n1_w32_d2  1    32      2        covers   smtbmc yices 72 reached  PASS   19 s
cov_n2_w32_d2  2    32      2        covers   smtbmc yices 138 reached PASS   81 s
cov_n4_w32_d2  4    32      2        covers   smtbmc yices 268 reached PASS   355 s
cov_n16_w32_d8 16   32      8        covers   smtbmc yices 8 reached   PASS   21 s
============== ==== ======= ======== ======== ============ =========== ====== =====

At every one of the 24 prove corners: at most one owner, no stuck requester (top and pair
checkers), the hang condition never holds, ``hang`` never rises, the multiplexer routes the owner
(HADDR, HTRANS, HBURST, HSIZE, HWRITE, HWDATA, ``m_hmaster``), and the frozen-pin map holds. A
property that Yosys reduces to constant true before the proof holds by construction and gets no
row: ``a_mux_hprot`` (HPROT is a constant), the pair checker's ``a_req_state`` and
``a_own_state``, one of the two identical ``a_own_onehot`` (merged), and at GATE_DIV 1 and 8
``a_phase_range`` and ``a_phase_step_en`` (the phase is constant 0, or its 3 bits cannot exceed
7); hence the two extra rows at GATE_DIV 2.

Covers
------

Mode cover, depth 60 (30 at NREQ 16), smtbmc with Yices, assertions removed (the prove tasks
prove them), so no assertion constrains the traces. Every cover of the task is reached; the
deepest at step 25 (NREQ 1), 29 (NREQ 2 and 4) and 11 (NREQ 16). The activity covers, by the
step they are reached in (the same at all four cover corners):

================================= =============================================== ====
cover                             what                                            step
================================= =============================================== ====
``c_all_busy``                    every channel busy at once                      3
``c_all_request``                 every channel requesting at once                5
``c_abort_taken`` (pair)          an abort taken                                  6
``c_grant_given`` (pair)          a grant given                                   8
``c_burst_done`` (pair)           a burst done (a tenure ends)                    10
``c_bus_error`` (top)             an ERROR response taken by the owner            11
================================= =============================================== ====

Besides these, at NREQ 1, 2 and 4 each channel's checker covers (every state and transition of the
transfer control and the AHB master, each burst type, the error and abort cases, the longest
tenure, L_AI reached exactly) and the top checker's per-channel covers (every channel owns the
bus; the bus passes between channels) are reached in every channel. Left out, each unreachable or
kept for another run: at NREQ 1 the hand-over cover (one channel: the bus never passes between
channels); at NREQ 16 the per-channel covers (one tenure per channel is deeper than the cover run
reaches; they are reached at NREQ 2 and 4); in every cover run the pair checker's ``stuck`` cover
(unreached, proven by the assertion) and its arbiter-FSM covers (the arbiter bench's).

Cone of influence at NREQ 16
----------------------------

``a_mux_hwdata`` pulls HWDATA, and with it the burst buffer of every channel, into the model. At
NREQ 16, HDATA_W 64, GATE_DIV 8 the proof model has 20052 flip-flops, of which 16 x 16 x 64 =
16384 are buffer bits; with ``a_mux_hwdata`` removed (a trial run, not part of the target) it has
2515 and the task takes 25 s instead of 37 s. As abc pdr decides the full set in under a minute,
``a_mux_hwdata`` stays in at every corner and is not split off.

What was not run, and why
-------------------------

- L_RG and L_AI at NREQ 4 and 16 (``ZDMA_CHK_NO_LATENCY``): undecided. A trial run at NREQ 4,
  HDATA_W 32, GATE_DIV 2 with every checker (not part of the target) reached the 900 s limit
  (TIMEOUT) with 184 of its 192 assertions proven; the 8 left were the 4 L_RG and the 4 L_AI
  assertions. L_RG and L_AI are proven here at NREQ 1 and 2 at every corner (and L_AI on the
  channel bench, L_RG on the arbiter bench at their corners). The tenure bound of the channel
  checker stays in at NREQ 4.
- Channel checkers at NREQ 16 (``ZDMA_TOP_CHK_NO_CHAN``): undecided. A trial run at NREQ 16,
  HDATA_W 32, GATE_DIV 2 with the channel checkers and without the latency bounds (not part of
  the target) reached the 900 s limit (TIMEOUT) with 508 of its 688 assertions proven. At
  NREQ 4 they take about 400 s a task for 4 channels (169 channel assertions). The channel
  checker is proven at NREQ 1, 2 and 4 at every corner.
- Chunk plan (``a_plan_*``, ``a_run_ok_*``): removed, as on the channel bench (see
  :doc:`results_formal_chan`); checked in simulation wherever the channel checker runs.
- k-induction: not used; abc pdr decided every task within the limit.
