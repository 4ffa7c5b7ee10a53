Clock-gating controller: formal and test results
================================================

Results as run on the bench and tests of zdma_cg_ctl, with Yosys 0.69 (``read_slang``), SBY 0.68,
Yices 2.7.0 and Verilator 5.052. Every figure names the target that measured it.

The checker
-----------

``sva/zdma_cg_ctl_chk.sv`` is bound to ``zdma_cg_ctl``. Helper registers follow, from
:doc:`cg_ctl`, the DIV phase, the quiet-cycle count, the cycle a wake makes RUN due, and the
previous cycle's mode, inputs and pins; the design's phase and idle counters are read by
hierarchical reference (``g_phase.phase_reg``, ``g_idle.idle_cnt_reg``), its registers through
the bind. Every property is a clocked ``assert property`` of one expression, or an immediate
assertion.

============================== ================================================================
assertion                      claim
============================== ================================================================
``a_mode_code``                the unused mode code never occurs
``a_pins_are_registers``       ``mode``, ``gate_en``, ``wake_pending`` are the registers
``a_running``, ``a_cg_en``     ``running`` is mode RUN, ``cg_en`` is mode DIV
``a_reset_state``              after a reset: RUN, ``gate_en`` high, nothing pending
``a_phase_reset``              after a reset: phase 0 (DIV > 1)
``a_gate_en_run/div/off``      ``gate_en`` every cycle in RUN, in phase 0 only in DIV, never in
                               OFF: one pulse per period, none doubled
``a_phase_count``              the design's phase is the page's in DIV
``a_run_holds``                RUN stays RUN unless the IDLE_CYC-th quiet cycle has passed
``a_run_steps_down``           after it, DIV or OFF as ``idle_off`` said in that cycle
``a_run_no_step_down_pending`` RUN does not step down while a wake is pending
``a_div_holds``                DIV is left only after the last cycle of a period with a reason
                               to run: no period shortened
``a_div_wakes``                and then to RUN
``a_off_holds``                OFF stays OFF without a reason to run
``a_off_wakes``                and leaves to RUN in the cycle after one
``a_legal_transition``         only RUN->DIV, RUN->OFF, DIV->RUN, OFF->RUN
``a_pending_rule``             ``wake_pending`` = previous ``wake`` or (previous pending and no
                               ``gate_en`` pulse)
``a_no_lost_request``          a pending bit is cleared only after a ``gate_en`` pulse
``a_test_en_no_clear``         a pulse forced by ``test_en`` clears nothing
``a_pending_not_off``          nothing pending in OFF
``a_wake_latency``             a wake in cycle w: RUN exactly at the table's cycle (OFF 1, DIV
                               phase p: DIV - p), so within L_WAKE = max(1, DIV)
``a_wake_due_state``           while a wake is due: DIV with it pending and the deadline at the
                               period end, or the first RUN cycle (makes k-induction close)
``a_gclk_low_phase``           ``gclk`` low at the end of every low phase of ``clk``
``a_gclk_high_phase``          at the end of every high phase, ``gclk`` is the ``gate_en`` or
                               ``test_en`` the latch held at the rising edge
``a_test_en_wins``             ``test_en`` at a rising edge: ``gclk`` pulses
``a_gclk_held_high``           (multiclock proofs only) in every step of a high phase ``gclk`` is
                               that value, whatever ``gate_en`` or ``test_en`` do: no glitch, no
                               short pulse
``a_gclk_low_while_clk_low``   (multiclock proofs only) ``gclk`` low in every step with ``clk``
                               low
============================== ================================================================

Covers: each mode, each transition, OFF held, each reason to leave DIV and OFF on its own (and a
pending bit alone at DIV > 1), a DIV period followed by another, a later DIV pulse, a level in DIV
that is not held, gate off (and in DIV), DIV pulses, a wake outside RUN, a pending bit cleared, a
pending bit kept by a new wake in its pulse, a wake in each DIV phase, the longest wake latency,
``test_en`` forcing a pulse (with a wake pending at DIV > 1), a reset in operation, the idle
count's increment and each reason that breaks or holds it (IDLE_CYC > 1), and on ``gclk`` a
pulse from ``gate_en``, a pulse from ``test_en`` alone, a gated cycle, and ``test_en`` moving in a
high phase.

The bench and the choice for the latch
--------------------------------------

``formal/cg_ctl``: bench top ``zdma_cg_ctl_fv`` with every input free; the one assumption,
``m_reset_first``, is reset before the first rising edge of ``clk`` (step 0 of a single-clock
run). ``rst_n`` is free afterwards, so a reset in operation is inside the proofs.

The gate's latch needs both edges of ``clk``, which a single-clock model (one step per cycle) does
not have: there ``clk`` is a free data bit and the latch's transparency means nothing. So:

- Single-clock tasks prove the controller's properties with the gate replaced by its cycle-level
  abstraction (``formal/cg_ctl/zdma_clock_gate_cycle.v``: ``gclk`` high in a step means a pulse in
  that cycle) and ``ZDMA_CG_GATE_ABSTRACT`` defined, which leaves the ``gclk`` properties out.
- Multiclock tasks (``multiclock on``, Yosys's ``clk2fflogic``; ``clk`` free in every step, so a
  cycle has any number of steps in each phase) read the real latch model of
  ``rtl/zdma_clock_gate.v``: the controller with its gate and every property of the checker,
  ``FORMAL`` defined for the step-by-step ``gclk`` assertions; and the gate alone
  (``zdma_clock_gate_fv``, no assumption), with ``enable`` free to move at any step, not only
  after a rising edge as ``gate_en`` does.

Multiclock is not used for the whole corner set: the single-clock proofs cover the corners DIV 1, 2, 3, 8 x
IDLE_CYC 1, 3, 16, and a multiclock proof of the same properties carries half-cycle steps for no
gain in what the controller's registers can do.

``make formal-cg-ctl``
----------------------

Run with ``JOBS=2``; ``formal/cg_ctl/report.py`` lists every property of every run in
``$(BUILD)/formal/cg_ctl/report.txt`` and fails on a missing log, an unproven assertion, an
unreached cover or a checker label that no run proved or reached. Time: wall-clock seconds of the
whole sby run, as sby rounds it (0: under a second). All 35 runs passed; the whole
target took 72 s.

================== ============================ ================================= ========== ========
task               model                        engine                            result     time (s)
================== ============================ ================================= ========== ========
prove_d1_i1_pdr    DIV 1, IDLE_CYC 1, sc        abc pdr                           20 proven  0
prove_d1_i3_pdr    DIV 1, IDLE_CYC 3, sc        abc pdr                           21 proven  2
prove_d1_i16_pdr   DIV 1, IDLE_CYC 16, sc       abc pdr                           21 proven  2
prove_d2_i1_pdr    DIV 2, IDLE_CYC 1, sc        abc pdr                           22 proven  1
prove_d2_i3_pdr    DIV 2, IDLE_CYC 3, sc        abc pdr                           23 proven  1
prove_d2_i16_pdr   DIV 2, IDLE_CYC 16, sc       abc pdr                           23 proven  0
prove_d3_i1_pdr    DIV 3, IDLE_CYC 1, sc        abc pdr                           22 proven  1
prove_d3_i3_pdr    DIV 3, IDLE_CYC 3, sc        abc pdr                           23 proven  1
prove_d3_i16_pdr   DIV 3, IDLE_CYC 16, sc       abc pdr                           23 proven  2
prove_d8_i1_pdr    DIV 8, IDLE_CYC 1, sc        abc pdr                           22 proven  1
prove_d8_i3_pdr    DIV 8, IDLE_CYC 3, sc        abc pdr                           23 proven  2
prove_d8_i16_pdr   DIV 8, IDLE_CYC 16, sc       abc pdr                           23 proven  3
prove_d1_i3_kind   DIV 1, IDLE_CYC 3, sc        smtbmc yices k-induction depth 9  21 proven  1
prove_d2_i3_kind   DIV 2, IDLE_CYC 3, sc        smtbmc yices k-induction depth 11 23 proven  1
prove_d3_i3_kind   DIV 3, IDLE_CYC 3, sc        smtbmc yices k-induction depth 13 23 proven  2
prove_d8_i3_kind   DIV 8, IDLE_CYC 3, sc        smtbmc yices k-induction depth 23 23 proven  2
prove_d2_i16_kind  DIV 2, IDLE_CYC 16, sc       smtbmc yices k-induction depth 24 23 proven  2
cover_d1_i1        DIV 1, IDLE_CYC 1, sc        smtbmc yices, depth 16            25 reached 2
cover_d1_i3        DIV 1, IDLE_CYC 3, sc        smtbmc yices, depth 18            30 reached 3
cover_d1_i16       DIV 1, IDLE_CYC 16, sc       smtbmc yices, depth 31            30 reached 4
cover_d2_i1        DIV 2, IDLE_CYC 1, sc        smtbmc yices, depth 19            31 reached 3
cover_d2_i3        DIV 2, IDLE_CYC 3, sc        smtbmc yices, depth 21            36 reached 3
cover_d2_i16       DIV 2, IDLE_CYC 16, sc       smtbmc yices, depth 34            36 reached 6
cover_d3_i1        DIV 3, IDLE_CYC 1, sc        smtbmc yices, depth 22            32 reached 3
cover_d3_i3        DIV 3, IDLE_CYC 3, sc        smtbmc yices, depth 24            37 reached 4
cover_d3_i16       DIV 3, IDLE_CYC 16, sc       smtbmc yices, depth 37            37 reached 5
cover_d8_i1        DIV 8, IDLE_CYC 1, sc        smtbmc yices, depth 37            37 reached 3
cover_d8_i3        DIV 8, IDLE_CYC 3, sc        smtbmc yices, depth 39            42 reached 7
cover_d8_i16       DIV 8, IDLE_CYC 16, sc       smtbmc yices, depth 52            42 reached 8
prove_mc_d1_i1_pdr DIV 1, IDLE_CYC 1, mc, latch abc pdr                           25 proven  0
prove_mc_d2_i3_pdr DIV 2, IDLE_CYC 3, mc, latch abc pdr                           28 proven  2
prove_mc_d8_i3_pdr DIV 8, IDLE_CYC 3, mc, latch abc pdr                           28 proven  2
cover_mc_d2_i3     DIV 2, IDLE_CYC 3, mc, latch smtbmc yices, depth 40            40 reached 5
prove_gate_pdr     gate alone, mc               abc pdr                           3 proven   0
cover_gate         gate alone, mc               smtbmc yices, depth 12            5 reached  0
================== ============================ ================================= ========== ========

(sc: single-clock with the gate's cycle-level abstraction; mc: multiclock. NACT 1 and NWAKE 4,
the defaults, in every task. The k-induction depth is IDLE_CYC + 2 * DIV + 4.)

``a_pins_are_registers`` and ``a_running`` appear in no run: the pins are the registers and
``running`` their decode, so Yosys reduces both to constant true when it reads the design and
removes them (an assertion reduced to constant false stays and fails); the report checks that
they are absent from every run's netlist and says so. Both run in every simulation.

As a check that the properties can fail, three faults were planted in copies of the RTL outside the
repository and run on single tasks: DIV left at any phase (``a_div_holds`` fails at
DIV 3), the wake hold dropped (``a_pending_rule``, ``a_no_lost_request``, ``a_wake_due_state``
fail), and the gate's latch bypassed (``a_held_through_high`` fails in the gate task). A fourth,
the idle count held instead of wrapped at the step down, passes: it differs from the design only
in a DIV cycle, where the page fixes no count.

Not run
-------

- The unused mode code's branch (code 3 goes to RUN) is unreachable from reset, so no cover
  reaches it; the unit test ``cg_fault_code_*`` injects the code and checks it.
- k-induction at IDLE_CYC 1 and 16 for DIV 1, 3 and 8 and at DIV 2, IDLE_CYC 1: not in the bench
  (pdr proves every corner); the five k-induction corners above all closed.
- NACT and NWAKE other than the defaults are not in the formal bench; the unit tests build NACT
  1 to 16 and NWAKE 1 to 16.
- The sky130hd gate cell (``ZDMA_SKY130_ICG``) is not in any proof or test: only the wrapper's
  simulation model is.

Tests (``tests/cases/cg_ctl.list``)
-----------------------------------

``make -f Makefile -f tb/cg_ctl/rules.mk BUILD=... <binaries>`` and ``tb/run-tests`` with the
list: 84 tests, 84 passed.

- Unit tests (``tb/cg_ctl/tb_cg_ctl.cpp``), builds DIV/IDLE_CYC/NACT/NWAKE 1/16/1/4, 2/16/1/4,
  3/3/2/3, 8/1/16/16 and 8/16/3/1, each with ``modes``, ``wake_phase``, ``wake_idle``,
  ``force_on``, ``idle_off``, ``activity``, ``test_en``, ``reset_op``, ``fault_code`` and three
  seeds of ``random`` (200,000 cycles): the reference model ``tb/cg_ctl/cg_model.h`` compared in
  every cycle (mode, ``gate_en``, ``running``, ``cg_en``, ``wake_pending``, the phase in DIV, the
  idle count in RUN), ``gclk`` sampled low, high, high again after ``test_en`` moves in the high
  phase, and low after the falling edge, its pulses counted against the model; random initial
  state (``--x-initial unique``, ``+verilator+rand+reset+2``, fixed seeds), the bound checker on.
  ``wake_phase`` measures RUN DIV - p cycles after a wake in phase p (8 down to 1 at DIV 8).
- System test (``tb/cg_ctl/zdma_top_cg_sys.v``, ``tb/cg_ctl/tb_cg_sys.cpp``): the controller's
  ``cg_en`` drives zdma_top's (GATE_DIV = DIV), its wake requests are the channels' request
  pulses, read by hierarchical reference to ``u_zdma_top.chan_req``, its activity the channels'
  ``busy`` pins (builds ``sys_d2_busy``, ``sys_d8_busy``) or nothing (``sys_d2_wake``,
  ``sys_d3_wake``, so the controller steps down during transfers). ``copies``, ``aborts`` and
  ``mixed`` (aborts, resets in operation, ``force_on``, ``idle_off`` and ``test_en`` switched),
  two seeds each, with the top's checker (``tb/top/top_checker.h``) checking every copy and
  ending and L_RG and L_AI of :doc:`latency` on every grant and abort, the controller against its
  model, the arbiter's step enable equal to ``gate_en`` in every DIV cycle, and every bound
  checker of ``sva/`` that binds in zdma_top and the controller's.
