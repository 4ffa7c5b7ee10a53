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
``a_pins_are_registers``       ``mode`` and ``wake_pending`` are the registers, and so is
                               ``gate_en`` outside reset
``a_running``, ``a_cg_en``     ``running`` is mode RUN, ``cg_en`` is mode DIV
``a_reset_state``              after a reset: RUN, ``gate_en`` high, nothing pending
``a_gate_en_in_reset``         ``gate_en`` high in every cycle with ``rst_n`` low, whatever the
                               mode (the one assertion not disabled by the reset)
``a_phase_reset``              after a reset: phase 0 (DIV > 1)
``a_gate_en_run/div/off``      outside reset, ``gate_en`` every cycle in RUN, in phase 0 only in
                               DIV, never in OFF: one pulse per period, none doubled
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
``a_reset_edge_on_gclk``       a rising edge that samples ``rst_n`` low appears on ``gclk``
                               (``gclk`` high at the end of its high phase)
``a_gclk_held_high``           (multiclock proofs only) in every step of a high phase ``gclk`` is
                               that value, whatever ``gate_en`` or ``test_en`` do: no glitch, no
                               short pulse
``a_gclk_low_while_clk_low``   (multiclock proofs only) ``gclk`` low in every step with ``clk``
                               low
``a_reset_edge_held_high``     (multiclock proofs only) ``gclk`` high in every step of the high
                               phase after a rising edge that sampled ``rst_n`` low
============================== ================================================================

Covers: each mode, each transition, OFF held, each reason to leave DIV and OFF on its own (and a
pending bit alone at DIV > 1), a DIV period followed by another, a later DIV pulse, a level in DIV
that is not held, gate off (and in DIV), DIV pulses, a wake outside RUN, a pending bit cleared, a
pending bit kept by a new wake in its pulse, a wake in each DIV phase, the longest wake latency,
``test_en`` forcing a pulse (with a wake pending at DIV > 1), a reset in operation, the idle
count's increment and each reason that breaks or holds it (IDLE_CYC > 1), a one-cycle reset in
operation in OFF (``c_reset_one_cycle_off``) and in a DIV cycle without a pulse
(``c_reset_one_cycle_div_gap``, DIV > 1), and on ``gclk`` a pulse from ``gate_en``, a pulse from
``test_en`` alone, a gated cycle, ``test_en`` moving in a high phase, and the edge of a reset in
operation passed though neither the enable register nor ``test_en`` would have passed it
(``c_gclk_reset_pulse``).

The bench and the choice for the latch
--------------------------------------

``formal/cg_ctl``: bench top ``zdma_cg_ctl_fv`` with every input free; the one assumption,
``m_reset_first``, is reset before the first rising edge of ``clk`` (step 0 of a single-clock
run). ``rst_n`` is free afterwards, so a reset in operation, of any length and in any mode, is
inside the proofs.

The bench also holds a register of the gated domain on the shared synchronous reset, loaded from
a free input ``domain_data``: clocked by ``gclk`` behind the latch model in the multiclock tasks,
and by ``clk`` with ``gclk`` as its enable on the cycle-level abstraction. Its assertion,
``a_domain_reset_taken``, is the requirement itself: from every rising edge of ``clk`` that
sampled ``rst_n`` low up to the next edge, the register is at its reset value. Its cover,
``c_domain_reset_in_off``, reaches a reset in operation in OFF that clears the register.

The gate's latch needs both edges of ``clk``, which a single-clock model (one step per cycle) does
not have: there ``clk`` is a free data bit and the latch's transparency means nothing. So:

- Single-clock tasks prove the controller's properties with the gate replaced by its cycle-level
  abstraction (``formal/cg_ctl/zdma_clock_gate_cycle.v``: ``gclk`` high in a step means a pulse in
  that cycle) and ``ZDMA_CG_GATE_ABSTRACT`` defined, which leaves the ``gclk`` properties out.
- Multiclock tasks (``multiclock on``, Yosys's ``clk2fflogic``; ``clk`` free in every step, so a
  cycle has any number of steps in each phase) read the real latch model of
  ``rtl/zdma_clock_gate.v``: the controller with its gate and every property of the checker,
  ``FORMAL`` defined for the step-by-step ``gclk`` assertions; and the gate alone
  (``zdma_clock_gate_fv``, no assumption), with ``enable`` free to move at any step. ``rst_n``
  is free in every step too, so in these tasks ``gate_en`` also moves while ``clk`` is low, which
  the specification's reset, launched by a register on ``clk``, never does: the proofs hold on
  that wider set.

Multiclock is not used for the whole corner set: the single-clock proofs cover the corners DIV 1, 2, 3, 8 x
IDLE_CYC 1, 3, 16, and a multiclock proof of the same properties carries half-cycle steps for no
gain in what the controller's registers can do.

``make formal-cg-ctl``
----------------------

Run as ``make BUILD=<build> JOBS=4 formal-cg-ctl``; ``formal/cg_ctl/report.py`` lists every
property of every run in ``$(BUILD)/formal/cg_ctl/report.txt`` and fails on a missing log, an
unproven assertion, an unreached cover or a checker or bench label that no run proved or reached.
Time: the ``Elapsed clock time`` of each sby run as its log states it, in whole seconds (0: under
a second). All 35 runs passed, 84 of 84 labels proven or reached; the whole target took 52 s
(wall clock around the make command).

================== ============================ ================================= ========== ========
task               model                        engine                            result     time (s)
================== ============================ ================================= ========== ========
prove_d1_i1_pdr    DIV 1, IDLE_CYC 1, sc        abc pdr                           24 proven  1
prove_d1_i3_pdr    DIV 1, IDLE_CYC 3, sc        abc pdr                           24 proven  1
prove_d1_i16_pdr   DIV 1, IDLE_CYC 16, sc       abc pdr                           24 proven  2
prove_d2_i1_pdr    DIV 2, IDLE_CYC 1, sc        abc pdr                           25 proven  1
prove_d2_i3_pdr    DIV 2, IDLE_CYC 3, sc        abc pdr                           25 proven  1
prove_d2_i16_pdr   DIV 2, IDLE_CYC 16, sc       abc pdr                           25 proven  1
prove_d3_i1_pdr    DIV 3, IDLE_CYC 1, sc        abc pdr                           25 proven  1
prove_d3_i3_pdr    DIV 3, IDLE_CYC 3, sc        abc pdr                           25 proven  1
prove_d3_i16_pdr   DIV 3, IDLE_CYC 16, sc       abc pdr                           25 proven  1
prove_d8_i1_pdr    DIV 8, IDLE_CYC 1, sc        abc pdr                           25 proven  0
prove_d8_i3_pdr    DIV 8, IDLE_CYC 3, sc        abc pdr                           25 proven  1
prove_d8_i16_pdr   DIV 8, IDLE_CYC 16, sc       abc pdr                           25 proven  1
prove_d1_i3_kind   DIV 1, IDLE_CYC 3, sc        smtbmc yices k-induction depth 9  24 proven  1
prove_d2_i3_kind   DIV 2, IDLE_CYC 3, sc        smtbmc yices k-induction depth 11 25 proven  1
prove_d3_i3_kind   DIV 3, IDLE_CYC 3, sc        smtbmc yices k-induction depth 13 25 proven  1
prove_d8_i3_kind   DIV 8, IDLE_CYC 3, sc        smtbmc yices k-induction depth 23 25 proven  1
prove_d2_i16_kind  DIV 2, IDLE_CYC 16, sc       smtbmc yices k-induction depth 24 25 proven  1
cover_d1_i1        DIV 1, IDLE_CYC 1, sc        smtbmc yices, depth 16            27 reached 2
cover_d1_i3        DIV 1, IDLE_CYC 3, sc        smtbmc yices, depth 18            32 reached 3
cover_d1_i16       DIV 1, IDLE_CYC 16, sc       smtbmc yices, depth 31            32 reached 7
cover_d2_i1        DIV 2, IDLE_CYC 1, sc        smtbmc yices, depth 19            34 reached 2
cover_d2_i3        DIV 2, IDLE_CYC 3, sc        smtbmc yices, depth 21            39 reached 5
cover_d2_i16       DIV 2, IDLE_CYC 16, sc       smtbmc yices, depth 34            39 reached 10
cover_d3_i1        DIV 3, IDLE_CYC 1, sc        smtbmc yices, depth 22            35 reached 4
cover_d3_i3        DIV 3, IDLE_CYC 3, sc        smtbmc yices, depth 24            40 reached 6
cover_d3_i16       DIV 3, IDLE_CYC 16, sc       smtbmc yices, depth 37            40 reached 13
cover_d8_i1        DIV 8, IDLE_CYC 1, sc        smtbmc yices, depth 37            40 reached 7
cover_d8_i3        DIV 8, IDLE_CYC 3, sc        smtbmc yices, depth 39            45 reached 8
cover_d8_i16       DIV 8, IDLE_CYC 16, sc       smtbmc yices, depth 52            45 reached 13
prove_mc_d1_i1_pdr DIV 1, IDLE_CYC 1, mc, latch abc pdr                           31 proven  1
prove_mc_d2_i3_pdr DIV 2, IDLE_CYC 3, mc, latch abc pdr                           32 proven  3
prove_mc_d8_i3_pdr DIV 8, IDLE_CYC 3, mc, latch abc pdr                           32 proven  3
cover_mc_d2_i3     DIV 2, IDLE_CYC 3, mc, latch smtbmc yices, depth 40            44 reached 9
prove_gate_pdr     gate alone, mc               abc pdr                           3 proven   0
cover_gate         gate alone, mc               smtbmc yices, depth 12            5 reached  0
================== ============================ ================================= ========== ========

(sc: single-clock with the gate's cycle-level abstraction; mc: multiclock. NACT 1 and NWAKE 4,
the defaults, in every task. The k-induction depth is IDLE_CYC + 2 * DIV + 4.)

The reset properties in each run: ``a_gate_en_in_reset`` and ``a_domain_reset_taken`` are
proven in every controller task, ``a_reset_edge_on_gclk`` and ``a_reset_edge_held_high`` in the
three multiclock ones. ``c_reset_one_cycle_off`` and ``c_domain_reset_in_off`` are reached in
every controller cover run, ``c_reset_one_cycle_div_gap`` in every one at DIV > 1 (step 5 at
IDLE_CYC 1, 7 at IDLE_CYC 3, 20 at IDLE_CYC 16), ``c_gclk_reset_pulse`` in ``cover_mc_d2_i3`` at
step 10.

``a_running`` appears in no run: ``running`` is a decode of the mode register, so Yosys reduces
it to constant true when it reads the design and removes it (an assertion reduced to constant
false stays and fails); the report checks that it is absent from every run's netlist and says so.
It runs in every simulation. ``a_pins_are_registers`` was reduced the same way while ``gate_en``
was the register itself; with the reset term it is kept and proven in every controller task.

As a check that the properties can fail, three faults were planted in copies of the RTL outside the
repository and run on single tasks: DIV left at any phase (``a_div_holds`` fails at
DIV 3), the wake hold dropped (``a_pending_rule``, ``a_no_lost_request``, ``a_wake_due_state``
fail), and the gate's latch bypassed (``a_held_through_high`` fails in the gate task). A fourth,
the idle count held instead of wrapped at the step down, passes: it differs from the design only
in a DIV cycle, where the page fixes no count.

The controller without the reset term
-------------------------------------

The reset properties were run on a copy of the controller as it was before ``gate_en`` took the
reset term (the enable register alone on the pin and on the gate), outside the repository: a copy
of ``cg_ctl.sby`` whose file list names that copy, run by hand with sby (no make target), four at
a time; the checker and bench as they are now. The 20 prove tasks of the bench and the nine bmc
runs below took 107 s together (wall clock), each under 3 s but the three multiclock bmc runs
(29 to 92 s). Steps as sby reports them; a single-clock clocked assertion is reported one step
after the cycle it samples.

=================================== ======================== =======================================
runs                                result                   failing assertions (step)
=================================== ======================== =======================================
the 12 single-clock pdr tasks       FAIL, each               ``a_gate_en_in_reset``,
                                                             ``a_domain_reset_taken`` (1)
the 5 k-induction tasks             FAIL, each, basecase     ``a_gate_en_in_reset`` (1)
the 3 multiclock pdr tasks          FAIL, each               ``a_gate_en_in_reset``,
                                                             ``a_reset_edge_held_high``,
                                                             ``a_domain_reset_taken`` (1)
bmc, keep going, DIV 2 and 8,       FAIL                     ``a_gate_en_in_reset``,
IDLE_CYC 3, sc, depth 30                                     ``a_domain_reset_taken`` (1)
bmc, keep going, DIV 2, IDLE_CYC 3, FAIL                     the three above (1),
mc, depth 30                                                 ``a_reset_edge_on_gclk`` (2)
=================================== ======================== =======================================

Every failure is the first reset cycle after power-up: the enable register holds any value before
the edge that resets it, and in the failing traces it is 0, so that edge does not reach ``gclk``
and the domain's register keeps its power-up value. In the keep-going runs no other assertion of
the checker fails within the depth.

To reach a one-cycle reset in operation in OFF and in a DIV cycle without a pulse, the copy of
the bench was also run with one more assumption, the enable register high at power-up, so that
every failure left is a reset in operation, and once more with ``idle_off`` held low as well, so
that the domain steps down to DIV only (bmc, keep going, IDLE_CYC 3, depth 30 single-clock and 40
multiclock):

=============================== ============== ==========================================================
bench copy                      model          failing assertions (step)
=============================== ============== ==========================================================
enable high at power-up         DIV 2, DIV 8,  ``a_gate_en_in_reset``, ``a_domain_reset_taken`` (5): a
                                sc             reset in the first OFF cycle, the register set before it
enable high at power-up         DIV 2, mc      ``a_gate_en_in_reset``, ``a_reset_edge_held_high``,
                                               ``a_domain_reset_taken`` (9), ``a_reset_edge_on_gclk`` (10)
and ``idle_off`` low            DIV 2, DIV 8,  ``a_gate_en_in_reset``, ``a_domain_reset_taken`` (6): a
                                sc             reset in DIV phase 1, the register loaded at the phase 0
                                               pulse
and ``idle_off`` low            DIV 2, mc      ``a_gate_en_in_reset``, ``a_reset_edge_held_high``,
                                               ``a_domain_reset_taken`` (11), ``a_reset_edge_on_gclk`` (12)
=============================== ============== ==========================================================

On the controller with the reset term the 20 prove tasks pass in ``make formal-cg-ctl`` above; the nine
bmc runs, run by hand in the same way on the work tree's controller, found no failure within their
depths (101 s together).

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
- The runs on the controller without the reset term are by hand on copies, not a make target; the cover
  tasks were not run on it.

Tests (``tests/cases/cg_ctl.list``)
-----------------------------------

``make -f Makefile -f tb/cg_ctl/rules.mk BUILD=... <binaries>`` and ``tb/run-tests`` with the
list: 89 tests, 89 passed.

- Unit tests (``tb/cg_ctl/tb_cg_ctl.cpp``), builds DIV/IDLE_CYC/NACT/NWAKE 1/16/1/4, 2/16/1/4,
  3/3/2/3, 8/1/16/16 and 8/16/3/1, each with ``modes``, ``wake_phase``, ``wake_idle``,
  ``force_on``, ``idle_off``, ``activity``, ``test_en``, ``reset_op``, ``fault_code``,
  ``domain_reset`` and three seeds of ``random`` (200,000 cycles). The top of each build is the
  test wrapper ``tb/cg_ctl/zdma_cg_ctl_domain.v``: the controller and a counter of the gated
  domain, clocked by ``gclk`` on the shared synchronous reset, whose value is predicted from the
  model's pulses and compared after every edge in every test. ``domain_reset`` resets for one and
  for two cycles in RUN, in OFF and in every DIV phase and requires the counter at 0 after each
  reset edge and at 1 one cycle after the release; ``random`` requires at least one reset in a
  cycle with the enable register low. Before the reset term was added to ``gate_en``, the same
  list, built by hand against a copy of the controller without it, gave 37 passed and 52 failed,
  ``domain_reset`` failing in all five builds. The reference model ``tb/cg_ctl/cg_model.h`` is
  compared in every cycle (mode, ``gate_en``, ``running``, ``cg_en``, ``wake_pending``, the phase in DIV, the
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
  model, the arbiter's step enable equal to ``gate_en`` in every DIV cycle outside reset, and
  every bound checker of ``sva/`` that binds in zdma_top and the controller's.
