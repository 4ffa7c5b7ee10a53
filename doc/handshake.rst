The request handshake and the arbiter
=====================================

This is the hard part of the product. The ground truth is the fixed handshake module of
*Formal for Post-Silicon Debug*, section "A Hypothesis, Then a Proof"; the project generalizes it
to NREQ requesters and real bursts. The failure it guards against: a requester waits for a grant
while the arbiter has nothing pending, because an abort cleared the pending bit in a cycle when the
arbiter's step enable was low, and the requester never left WAIT.

Step enable
-----------

A phase counter ``phase`` (0 to GATE_DIV-1) is reset to 0. ``step_en = (phase == 0)``.

================ ===================================================
``cg_en``        next ``phase``
================ ===================================================
0                0 (every cycle is enabled)
1                ``phase + 1``, wrapping from GATE_DIV-1 to 0
================ ===================================================

So ``step_en`` is high in the first cycle after reset and in the first cycle after ``cg_en`` was
low, then once every GATE_DIV cycles. At GATE_DIV 1 it is always high. At GATE_DIV 2 it is the
documents' ``clk_en``: ``clk_en <= cg_en ? !clk_en : 1``. Enabled cycles are never more than
GATE_DIV cycles apart.

Requester (zdma_req_hs)
-----------------------

One per channel; it changes state every cycle.

===== =============================================== ======
state condition, first match wins                     next
===== =============================================== ======
IDLE  ``need``                                        REQ
IDLE  otherwise                                       IDLE
REQ   ``abort``                                       IDLE
REQ   otherwise                                       WAIT
WAIT  ``gnt``                                         OWN
WAIT  ``abort && !taken``                             IDLE
WAIT  otherwise                                       WAIT
OWN   ``burst_end``                                   IDLE
OWN   otherwise                                       OWN
===== =============================================== ======

- ``req = (state == REQ)``: REQ lasts one cycle and is the request pulse.
- ``cancel = abort && !taken``, in every state. A cancel clears the requester's pending bit; the
  requester leaves WAIT on it in the same cycle. This is the documents' fix: the abort is honoured
  whatever the phase of the step enable.
- A grant wins over an abort in the same cycle. A grant outside WAIT is ignored.
- An abort in WAIT while ``taken`` is high does not move the requester; the channel remembers it,
  and when the grant comes the requester enters OWN and the channel ends the tenure at once with no
  beat (``burst_end`` in the first OWN cycle).
- ``grant_take = (state == WAIT) && gnt``: the channel loads its first address phase on it, so the
  first OWN cycle already drives NONSEQ.

Arbiter (zdma_arb)
------------------

Pending bits change every cycle (the ungated side):

======================= ================
condition, first wins   ``pending[i]`` next
======================= ================
``cancel[i]``           0
``req[i]``              1
``gnt[i]``              0
otherwise               unchanged
======================= ================

State, winner and pointer change only in cycles with ``step_en`` high (the gated side):

====== ======================================= ====== ===========================================
state  condition (``step_en`` high)            next   action
====== ======================================= ====== ===========================================
IDLE   any ``pending`` bit                     SAMPLE ``winner`` = first pending at or after
                                                      ``pointer``, cyclically;
                                                      ``pointer`` = ``(winner + 1) mod NREQ``
IDLE   none pending                            IDLE
SAMPLE always                                  GRANT
GRANT  no requester owns the bus (``own`` = 0) IDLE   ``gnt[winner]`` pulses in this cycle
GRANT  some requester owns                     GRANT  (the grant waits for the release)
====== ======================================= ====== ===========================================

With ``step_en`` low nothing on the gated side changes. Reset values: state IDLE, winner 0,
pointer 0, no pending bit, phase 0. Combinationally:

- ``gnt[i] = step_en && state == GRANT && winner == i && own == 0``
- ``taken[i] = state != IDLE && winner == i``

The pointer therefore moves at the sample, past the winner. Arbitration overlaps the current
owner's tenure: IDLE, SAMPLE and GRANT proceed while another requester owns the bus; only the grant
pulse waits. A grant that reaches a requester not in WAIT is dropped: nobody owns the bus, the
arbiter returns to IDLE. This happens when an abort lands in the very cycle of the sample; it costs
one arbitration round, never a hang.

Ownership: a requester owns the bus from the cycle after it takes a grant until its burst ends. At
most one requester owns the bus at any time: a grant pulses only when nobody owns, and only to one
requester.

``stuck`` (defined in the bound checker): some requester i is in WAIT, ``pending[i]`` is 0 and
``taken[i]`` is 0. It must be unreachable from reset, whatever the inputs, in every gated phase.

Invariants that hold in the fixed design, used as strengthening assertions (each is asserted and
proven, never assumed):

- I1: a requester in WAIT has ``pending[i]`` or ``taken[i]``, which is ``!stuck``.
- I2: a requester in OWN has ``pending[i]`` = 0.
- I3: at most one ``own`` bit.
- I4: ``winner < NREQ`` and ``pointer < NREQ``; ``phase < GATE_DIV``.
- I5: a pending bit never belongs to a requester in OWN; outside WAIT it is one left by an abort
  in REQ while taken (the requester is then in IDLE or, after a new request, in REQ).

Cycle diagrams
--------------

One requester, ``cg_en`` high. ``^`` marks the enabled cycles; ``.`` is 0.

A grant at GATE_DIV 1 (request-to-grant 3 cycles = 3 x GATE_DIV)::

  cycle      0    1    2    3    4    5
  step_en    ^    ^    ^    ^    ^    ^
  hs_state   IDLE REQ  WAIT WAIT WAIT OWN
  pending    .    .    1    1    1    .
  arb_state  IDLE IDLE IDLE SAMP GRNT IDLE
  taken      .    .    .    1    1    .
  gnt        .    .    .    .    1    .

A grant at GATE_DIV 2, request in an enabled cycle (6 cycles = 3 x GATE_DIV)::

  cycle      2    3    4    5    6    7    8    9
  step_en    ^    .    ^    .    ^    .    ^    .
  hs_state   REQ  WAIT WAIT WAIT WAIT WAIT WAIT OWN
  pending    .    1    1    1    1    1    1    .
  arb_state  IDLE IDLE IDLE SAMP SAMP GRNT GRNT IDLE
  gnt        .    .    .    .    .    .    1    .

An abort before the sample, in an enable-low cycle (GATE_DIV 2). The documents' module stays in
WAIT here and is stuck from cycle 4; the fixed requester cancels and leaves::

  cycle      2    3    4    5
  step_en    ^    .    ^    .
  hs_state   REQ  WAIT IDLE IDLE
  abort      .    1    .    .
  cancel     .    1    .    .
  pending    .    1    .    .
  arb_state  IDLE IDLE IDLE IDLE

An abort in the sample cycle: the grant is dropped and costs one round::

  cycle      1    2    3    4    5    6    7
  step_en    .    ^    .    ^    .    ^    .
  hs_state   REQ  WAIT IDLE IDLE IDLE IDLE IDLE
  abort      .    1    .    .    .    .    .
  pending    .    1    .    .    .    .    .
  arb_state  IDLE IDLE SAMP SAMP GRNT GRNT IDLE
  taken      .    .    1    1    1    1    .
  gnt        .    .    .    .    .    1    .     (dropped: nobody in WAIT)

An abort after the sample: the abort is remembered, the grant is taken and handed back::

  cycle      1    2    3    4    5    6    7    8
  step_en    .    ^    .    ^    .    ^    .    ^
  hs_state   REQ  WAIT WAIT WAIT WAIT WAIT OWN  IDLE
  abort      .    .    1    .    .    .    .    .
  arb_state  IDLE IDLE SAMP SAMP GRNT GRNT IDLE IDLE
  taken      .    .    1    1    1    1    .    .
  gnt        .    .    .    .    .    1    .    .
  burst_end  .    .    .    .    .    .    1    .     (no beat)

Arbitration overlapped with another tenure (GATE_DIV 2, BURST_MAX 16): channel 0 took a grant in
cycle 0 and owns cycles 1 to 17; channel 1 is sampled in cycle 2, waits in GRANT, and takes the
grant in cycle 18, the first enabled cycle with nobody owning::

  cycle      0    1    2    3    4    5  ... 17   18   19
  step_en    ^    .    ^    .    ^    .      .    ^    .
  own[0]     .    1    1    1    1    1      1    .    .
  hs1        WAIT WAIT WAIT WAIT WAIT WAIT   WAIT WAIT OWN
  arb_state  GRNT IDLE IDLE SAMP SAMP GRNT   GRNT GRNT IDLE
  gnt        g0   .    .    .    .    .      .    g1   .

Reduction to the documents' module
----------------------------------

At NREQ 1 and GATE_DIV 2, with the channel side tied as in the documents' module (``need = start
&& dma_en``, ``abort`` = the abort input, ``burst_end = 1`` so that OWN lasts one cycle like
R_ACT), the pair zdma_req_hs + zdma_arb is cycle-equivalent to the fixed module of *Formal for
Post-Silicon Debug*, section "A Hypothesis, Then a Proof", on ``gnt`` and ``stuck``. The mapping:
REQ, WAIT, OWN are R_REQ, R_WAIT, R_ACT; ``taken`` at NREQ 1 is ``arb_fsm != A_IDLE``; ``cancel``
is the documents' ``abort && arb_fsm == A_IDLE``; ``step_en`` is ``clk_en``; the own check in
GRANT never fires because OWN lasts one cycle and GRANT is at least two enabled cycles away.
``make formal-eqy`` decides the equivalence with eqy.
