The hang monitor
================

The condition
-------------

``cond = (waiting != 0) && arb_idle && (pending == 0)``: some requester is in WAIT, the arbiter
is IDLE and no pending bit is set. This is the lab symptom ("waiting for grant", "nothing
pending"). Since an IDLE arbiter has no ``taken`` bit, ``cond`` implies ``stuck`` for the waiting
requester; in the fixed design it is unreachable, and the monitor is a guard for silicon and for
other requesters it is used with.

Registers and behaviour
-----------------------

All three are reset to 0 by ``rst_n``.

=============== =====================================================================
register        next value
=============== =====================================================================
``count``       0 if ``hang_clear``, ``hang``, ``!cond`` or ``count == HANG_CYC-1``;
                else ``count + 1``
``hang``        ``hang ? !hang_clear : (!hang_clear && cond && count == HANG_CYC-1)``
``frozen``      ``frozen`` while ``hang && !hang_clear``; else ``state_in``
=============== =====================================================================

So if ``cond`` holds in cycles c to c+HANG_CYC-1, ``hang`` is high from cycle c+HANG_CYC and
``frozen_state`` holds the state of cycle c+HANG_CYC-1, the cycle that completed the count. Before
a hang ``frozen_state`` follows the live state one cycle late (it is a register). ``hang_clear`` in
cycle k drops ``hang`` in k+1; the pins follow again and the count restarts, so a condition that
still holds raises ``hang`` again HANG_CYC cycles later (from k+1+HANG_CYC). A ``hang_clear``
while ``hang`` is low restarts the count. A reset in operation clears all three.

::

  cycle        c-1  c    c+1  ...  c+H-1  c+H   c+H+1 ... k    k+1
  cond         .    1    1         1      1     1         1    1
  count        0    0    1         H-1    0     0         0    0
  hang         .    .    .         .      1     1         1    .
  hang_clear   .    .    .         .      .     .         1    .
  frozen_state s    s    s         s      S     S         S    s(k)

(``S`` is the state of cycle c+H-1, ``s`` the live state of the cycle before.)

Frozen pins in zdma_top
-----------------------

``frozen_state`` has 9*NREQ+14 bits, least significant first. With i the channel and
X = 8*NREQ:

============================= ==========================================
bits                          content
============================= ==========================================
``[8i+1 : 8i]``               requester state of channel i
``[8i+4 : 8i+2]``             control state of channel i
``[8i+7 : 8i+5]``             AHB master state of channel i
``[X+1 : X]``                 arbiter state
``[X+5 : X+2]``               winner
``[X+9 : X+6]``               pointer
``[X+9+NREQ : X+10]``         pending bits
``[X+12+NREQ : X+10+NREQ]``   divider phase of the arbiter's step enable
``[X+13+NREQ]``               step enable of that cycle (``phase == 0``)
============================= ==========================================

The phase and the step enable are in the vector because the hang this product exists to debug
depends on them: a frozen snapshot tells an abort in an enable-low cycle from one in an enabled
cycle.

The monitor itself is generic: NREQ waiting and pending bits, one idle bit and a state vector of
STATE_W bits, so it is usable alone with any requester and arbiter.
