Companion core: clock-gating controller (zdma_cg_ctl)
=====================================================

The arbiter's ``cg_en`` models a clock enable that, on a chip, comes from a clock-gating
controller. zdma_cg_ctl is that controller: it gates the clock of a downstream domain through an
integrated clock gate, steps the domain down after a quiet spell, and wakes it on request without
losing a request.

The core is usable alone: file list ``rtl/zdma_cg_ctl.f``, tests in ``tb/cg_ctl/``, formal bench
in ``formal/cg_ctl/``, flow settings in ``flow/zdma_cg_ctl/``. One clock ``clk`` in, synchronous
active-low reset ``rst_n``; the gated clock ``gclk`` leaves through the clock-gate wrapper
``zdma_clock_gate``, the only place where a clock is gated.

::

            activity (NACT)    wake (NWAKE)    force_on  idle_off  test_en
                 |                  |              |         |        |
             +---v------------------v--------------v---------v----+   |
   clk ----->| zdma_cg_ctl                                        |   |
             |  idle counter -> mode FSM (RUN, DIV, OFF)          |   |
             |  DIV phase counter, wake hold                      |   |
             |  gate_en_reg ---+                                  |   |
             |                 OR --> gate_en --------------+     |   |
             |  !rst_n --------+                            |     |   |
             +----------------------------------------------|-----+   |
                                                            v         v
                                               +-------------------------+
                                     clk ----->| zdma_clock_gate (ICG)   |---> gclk
                                               +-------------------------+
   outputs: gclk, gate_en, mode, running, cg_en, wake_pending

Parameters
----------

======== ======= ========== ===========================================================
name     default range      meaning
======== ======= ========== ===========================================================
NACT     1       1 to 16    activity inputs
NWAKE    4       1 to 16    wake request inputs
DIV      2       1 to 8     one gated pulse every DIV cycles in DIV mode (2 is the
                            every-other-cycle gating of the arbiter's documents)
IDLE_CYC 16      1 to 65535 quiet cycles in RUN before the step down
======== ======= ========== ===========================================================

Ports
-----

============ === ===== ==================================================================
port         dir width meaning
============ === ===== ==================================================================
clk          in  1
rst_n        in  1     synchronous reset, active low: both edges launched by a register on
                       ``clk`` (a reset that asserts asynchronously is registered first), no
                       timing exception on it, since it reaches the gate's enable
activity     in  NACT  the domain is busy (any bit high restarts the idle count)
wake         in  NWAKE wake requests from the ungated side, levels or pulses
force_on     in  1     software force-on: RUN, no step down
idle_off     in  1     step down to OFF (1) or to DIV (0)
test_en      in  1     scan: the gated clock runs every cycle, whatever the mode
gclk         out 1     gated clock of the domain
gate_en      out 1     the enable the gate latches (high: a pulse this cycle): the enable
                       register, or ``rst_n`` low
mode         out 2     RUN 0, DIV 1, OFF 2
running      out 1     mode is RUN
cg_en        out 1     mode is DIV: drives ``zdma_arb``'s ``cg_en``
wake_pending out NWAKE requests held until the domain has seen them
============ === ===== ==================================================================

The clock gate
--------------

``zdma_clock_gate`` has ``clk``, ``enable``, ``test_enable`` and ``gclk``. Its simulation model
is a latch that is transparent while ``clk`` is low, holding ``enable || test_enable``, and an
AND of ``clk`` with the latch, the integrated clock gate of every standard-cell library. For
synthesis the wrapper instantiates the sky130hd scan clock-gate cell
(``sky130_fd_sc_hd__sdlclkp``); the choice is made inside the wrapper only, by the macro
``ZDMA_SKY130_ICG`` that the flow settings define. ``gate_en`` is the enable register on ``clk``
ORed with the reset (``gate_en_reg || !rst_n``). Both terms change just after a rising edge, while
the latch is closed (``rst_n`` is synchronous: a register on ``clk`` launches it), so ``gclk``
never glitches and each pulse is a full high phase of ``clk``.

Modes and pulses
----------------

A *pulse* is a cycle with ``gate_en`` high: the latch passes it while ``clk`` is low, and the
rising edge of ``clk`` that ends the cycle appears on ``gclk``, so the domain's registers sample the
values of that cycle. A DIV *period* is DIV cycles: a phase counter runs 0 to DIV-1 in DIV mode
and ``gate_en`` is high in phase 0.

====== ============================== ===================================================
mode   ``gate_en`` (outside reset)    leaves
====== ============================== ===================================================
RUN    1 every cycle                  to DIV or OFF (``idle_off``) after IDLE_CYC cycles
                                      with no activity, no wake pending and no force_on
DIV    1 in phase 0 of each period    to RUN on a wake, force_on or activity, at the end
                                      of the period (phase DIV-1); to OFF never directly
OFF    0                              to RUN on a wake, force_on or activity, in the next
                                      cycle
====== ============================== ===================================================

``gate_en`` is high in every cycle with ``rst_n`` low, whatever the mode: such a cycle is a pulse,
so the rising edge that samples the reset appears on ``gclk`` and the domain's own synchronous
reset takes effect for a reset of any length, a one-cycle reset in DIV or OFF among them. The
enable register alone would not do: reset sets it at that very edge, one cycle late for it. Reset
then puts the controller in RUN with ``gate_en`` high, nothing pending, the phase and the idle
count at 0, so the domain has IDLE_CYC cycles before the first step down. The idle count counts
quiet cycles in RUN in a row (no activity, no ``force_on``, no wake, no pending wake); after the
IDLE_CYC-th the next cycle is in DIV or OFF, as ``idle_off`` says in that cycle. ``activity`` and
``force_on`` are levels: in DIV they are read in the last cycle of a period, in OFF in every
cycle; a short pulse on them in DIV is not held, which is what ``wake`` is for. The first DIV
cycle is phase 0, so it is a pulse. The mode's unused code goes to RUN: a fault never leaves a
domain gated.

Mode changes take effect only at a pulse boundary: from DIV only after the last cycle of a
period, so no period is shortened and no pulse doubled outside reset. A reset ends the period at
once, and its cycles are pulses, so a reset in DIV can put two pulses in consecutive cycles. With ``test_en`` high, ``gclk`` runs every
cycle; the mode machine goes on as without it. At DIV 1 the DIV mode is RUN with a different
``cg_en``.

Wake-on-request
---------------

``wake_pending[i]`` is set in the cycle after ``wake[i]`` is high, and cleared in the cycle after
the first pulse in which it is set, unless ``wake[i]`` is high again in that pulse: the domain has
seen it on a gated edge. The mode machine reads ``wake`` itself as well as ``wake_pending``, so a
wake acts from the cycle it arrives. Only ``gate_en`` pulses clear a pending request; a pulse
forced by ``test_en`` does not.

``cg_en`` is high in DIV only. In OFF it is low, which ``zdma_arb`` reads as "step every cycle":
the arbiter of the first release runs on ``clk``, not on ``gclk``, so OFF stops only what runs on
the gated clock. The phase is 0 outside DIV and the idle count 0 outside RUN.

With the arbiter's GATE_DIV equal to DIV, ``cg_en`` rises in the first DIV cycle (phase 0) and
falls after the last cycle of a period, so outside reset the arbiter's ``step_en`` is high
exactly in the ``gate_en`` cycles while the domain is in DIV (in a reset cycle the arbiter is in
reset too). While any bit is pending the mode is RUN or on its way to it, and RUN does not step
down, so no request is lost while the domain is gated.

Wake latency, from a cycle w with ``wake`` high to the first cycle in RUN (a pulse every cycle):

=================== ==============================================
mode in cycle w     cycles to RUN
=================== ==============================================
RUN                 0
OFF                 1
DIV, phase p        DIV - p (DIV from phase 0, 1 from phase DIV-1)
=================== ==============================================

So **L_WAKE = max(1, DIV)**, reached from DIV with the wake in phase 0.

Timing
------

The flow settings define ``ZDMA_SKY130_ICG``; ``gclk`` is a generated clock at the gate cell's
output, with the period and edges of ``clk``. Every data port has the project's input or output
delay, ``rst_n`` too: its path through the OR to the gate cell's enable is timed as the cell's
setup and hold against ``clk``, like the enable register's. ``gclk``, like ``clk``, has none: an
output delay on a clock would time the clock as data against itself, a hold check that fails by
construction. The domain behind ``gclk`` is timed at
its own registers on the generated clock. ``make elab`` elaborates the core with the gate's
simulation model, where it must find exactly one latch (the gate's), and the model on its own.

Verification
------------

- Formal bench (``make formal-cg-ctl``): outside reset ``gate_en`` changes only at a pulse
  boundary; the gate model holds it through the high phase (no glitch, no short pulse); the wake
  latency bound; no lost request (a pending request sees a pulse before it is cleared); legal mode
  transitions; ``test_en`` wins; ``gate_en`` high in every reset cycle and every rising edge that
  samples ``rst_n`` low passed to ``gclk``, and a register of the domain on ``gclk`` at its reset
  value after every such edge; covers of every state and branch and of gate off, wake, DIV
  pulses.
- C++ tests (``tb/cg_ctl/``) with the behavioural gate: every mode and transition, a wake in each
  phase of the DIV period, a wake during the idle countdown, ``test_en``, reset in operation,
  random initial state; the pulses of ``gclk`` counted and checked against a reference model; a
  register of the domain, clocked by ``gclk`` on the shared synchronous reset, back at its reset
  value after a one-cycle reset in OFF and in a DIV cycle without a pulse.
- System test: the controller joined to ``zdma_top`` in a test wrapper in ``tb/``: its ``cg_en``
  drives the arbiter, the channels' requests are its wake requests, and the copies, aborts and
  latency bounds of the first release hold with the gating switched by the controller.
