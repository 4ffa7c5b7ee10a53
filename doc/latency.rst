Latency
=======

The bounds hold for every pattern of ``cg_en``: a clock-gating controller may switch it in any
cycle, and nothing is assumed about its history. The one premise is the tenure length: every
tenure lasts at most T cycles. Figures are in cycles of ``clk``. Let N = NREQ, D = GATE_DIV,
B = BURST_MAX, W the wait states in one tenure (0 at a zero-wait slave), and

- T = B + 1 + W: the longest tenure (B beats, the last data phase, the wait states), see
  :doc:`channel`.

What ``cg_en`` can do
---------------------

The arbiter steps in enabled cycles. With ``cg_en`` high they are exactly D apart; ``cg_en`` low
in cycle c makes c+1 enabled. So in any pattern consecutive enabled cycles are 1 to D apart, and a
controller can place them anywhere within that rule. The worst case uses both ends: enabled in
every cycle up to a chosen one, then D apart.

Request-to-grant
----------------

Measured from the cycle a requester is in REQ to the cycle of the grant pulse it takes.

========================= ======================================= =============================
quantity                  formula                                 why
========================= ======================================= =============================
P, longest round          max(3D, T + D)                          after a grant in g: sample,
                                                                  GRANT and pulse (3D), or an
                                                                  enabled cycle in g+T, while
                                                                  the owner still holds the
                                                                  bus, and the next in g+T+D
F, first round            max(3D, T + D - 1) for N >= 4, and for  another requester sampled in
                          N = 3 with D >= 2                       g+1, the cycle of the request
F, first round            3D for N <= 2, and for N = 3 with D = 1 an idle arbiter: sample,
                                                                  GRANT, pulse
**L_RG**                  **(N - 1) * P + F**
========================= ======================================= =============================

Derivation. Once requester i is pending, round robin lets each other requester be granted at most
once before i, and the one sampled before i was pending counts among them: at most N-1 grants
come before i's. After a grant in cycle g the arbiter is IDLE; its next sample can be as early as
g+1 (``cg_en`` low in g), and a grant needs two more enabled cycles and the owner's release, which
comes in g+T+1. If an enabled cycle falls in g+T, the owner still holds the bus, and the next
enabled cycle can be D later: the next grant is at most max(3D, T + D) after g. The first round:
if another requester is sampled in g+1 in the very cycle of i's request, its grant comes at most
T + D - 1 after the request; if the arbiter is idle with nothing pending, the sample is at most D
after the request and the grant 2D after that. The T + D - 1 case needs the owner granted in g to
be a third channel, which must then ask again in time for its own turn before i: impossible at
N <= 2, and at N = 3 with D = 1 its next request is pending one cycle after its turn.

Scenario that reaches it (N >= 4, and N = 3 with D >= 2): channel N-1 takes a grant in g with a
tenure of T cycles, channels 1 to N-2 are pending, channel 0 is in REQ in g+1, in which channel 1
is sampled. ``cg_en`` is low from each grant g' for T cycles (g' to g'+T-1) and high from g'+T
until the next grant, which then comes in g'+T+D. Channels 1, 2 ... N-2, N-1 again (it asks again
after its tenure) and 0 are granted, T + D apart. At the defaults (T = 17, D = 2):

::

  cycle      g     g+1   g+2   g+3   ..  g+16  g+17  g+18  g+19
  cg_en      .     .     .     .     ..  .     1     1     .
  step_en    ^     ^     ^     ^     ..  ^     ^     .     ^
  arb_state  GRNT  IDLE  SAMP  GRNT  ..  GRNT  GRNT  GRNT  GRNT
  own[3]     .     1     1     1     ..  1     1     .     .
  hs[0]      IDLE  REQ   WAIT  WAIT  ..  WAIT  WAIT  WAIT  WAIT
  gnt        g3    .     .     .     ..  .     .     .     g1

Channel 3's tenure ends in g+17 = g+T, with an enabled cycle in which GRANT must still wait; the
grant to channel 1 goes out in g+19 = g+T+D, 18 cycles after channel 0's request. The same round
repeats for channels 2, 3 and 0, which is granted in g+76: 3 * 19 + 18 = 75.

Where F = 3D, all requesters are in REQ in one enabled cycle r with ``cg_en`` high from r:
channel 0 is granted in r+3D, and each next one T + D later under the pattern above; channel N-1
waits 3D + (N-1)(T + D). At N = 1 this is the request in an enabled cycle, the sample D later,
GRANT D later and the grant D later:

::

  cycle      r-1   r     r+1   r+2   r+3   r+4   r+5   r+6
  cg_en      .     1     1     1     1     1     1     1
  step_en    ^     ^     .     ^     .     ^     .     ^
  hs[0]      IDLE  REQ   WAIT  WAIT  WAIT  WAIT  WAIT  WAIT
  pending    .     .     1     1     1     1     1     1
  arb_state  IDLE  IDLE  IDLE  IDLE  SAMP  SAMP  GRNT  GRNT
  gnt        .     .     .     .     .     .     .     g0

Abort-to-idle
-------------

Measured from a cycle with ``abort`` high and ``busy`` high to the first cycle with ``busy`` low.

=================================================== =============================
phase of the abort                                  cycles
=================================================== =============================
channel in CHECK (the cycle after the start)        1 (ending ABORTED)
requester IDLE (between tenures), REQ, or WAIT      1
before the sample
requester OWN, zero-wait beats                      2 (1 in the last data phase)
requester WAIT after the sample (N = 1)             2D + 1
requester WAIT after the sample (N >= 2)            max(2D + 1, T + D)
=================================================== =============================

The channel registers the start command and validates it one cycle later: a start accepted in t
gives ``busy`` and CHECK in t+1, the validation ends in t+2, and otherwise the requester is in
REQ in t+3. An abort in the CHECK cycle gives ABORTED one cycle later. An abort in the start cycle
itself comes with ``busy`` still low, so it lies outside L_AI; the channel registers it and posts
ABORTED two cycles after the start (:doc:`channel`).

Worst case: **L_AI = 2D + 1 at N = 1, and max(2D + 1, T + D) at N >= 2**. The abort comes first
in the cycle after the sample s; the grant comes at most 2D after s with no owner, and at most
T + D - 1 after s when another channel was granted in s-1 (the release and the enabled cycles as
for P); the handed-back tenure takes one OWN cycle, and ``busy`` falls in the next. The scenario
at N >= 2, at the defaults: channel 3 takes a grant in g, channel 0 (in REQ in g) is sampled in
g+1 and aborts in g+2, with ``cg_en`` as above:

::

  cycle      g     g+1   g+2   g+3   ..  g+17  g+18  g+19  g+20  g+21
  cg_en      .     .     .     .     ..  1     1     .     .     .
  step_en    ^     ^     ^     ^     ..  ^     .     ^     ^     ^
  arb_state  GRNT  IDLE  SAMP  GRNT  ..  GRNT  GRNT  GRNT  IDLE  IDLE
  own[3]     .     1     1     1     ..  1     .     .     .     .
  hs[0]      REQ   WAIT  WAIT  WAIT  ..  WAIT  WAIT  WAIT  OWN   IDLE
  abort[0]   .     .     1     .     ..  .     .     .     .     .
  gnt        g3    .     .     .     ..  .     .     g0    .     .
  busy[0]    1     1     1     1     ..  1     1     1     1     .

``busy`` falls in g+21: 19 cycles after the abort. At N = 1 the sample is in an enabled cycle s
with ``cg_en`` high from s, the abort in s+1, the grant in s+2D and ``busy`` low in s+2D+2.

Values
------

Zero-wait slave, B = 16 (T = 17). The right-hand columns are the steady-gating figures below.

=================== ==== ==== ======== ======== ================ ================
NREQ, GATE_DIV      P    F    L_RG     L_AI     L_RG, cg_en held L_AI, cg_en held
=================== ==== ==== ======== ======== ================ ================
4, 2 (defaults)     19   18   **75**   **19**   70               17
16, 8               25   24   399      25       384              17
1, 2                --   6    6        5        6                5
2, 2                19   6    25       19       24               17
2, 1                18   3    21       18       21               18
=================== ==== ==== ======== ======== ================ ================

The bound over every ``cg_en`` pattern is not the steady figure plus a term in D. A steady round
rounds the release up to the divider grid, D * ceil((T + 1) / D); a round under free gating is
T + D, which is 0 to D - 1 cycles longer depending on T mod D (1 at the defaults and at D = 8
with T = 17). The first round grows by up to 2D - 2, and L_AI by D - 1 to 2D - 2 where T + D is
its larger term (2 at the defaults, 8 at D = 8 with T = 17). At D = 1 ``cg_en`` has no effect and
both sets of formulas agree.

With ``cg_en`` held high
------------------------

With ``cg_en`` high since T + D cycles before the request (T + 2D + 2 before the abort) and until
the grant, every enabled cycle lies on one grid of D and the figures are tighter: P is
D * max(3, ceil((T + 1) / D)), F is max(3D, P - D) where the first round waits for a third
channel (3D elsewhere), L_RG = (N - 1) * P + F, and L_AI = 2D + 1 at N = 1 and P - D + 1 at
N >= 2. These are reached by the all-at-once round and by the overlap scenario with ``cg_en``
high throughout (tests ``arb_latency_*``); a rise of ``cg_en`` just before the request already
exceeds them (72 for 70 at the defaults, test ``arb_latency_cg_rise_n4_d2``), within L_RG.

Wait states
-----------

Wait states enter through T = B + 1 + W, in every formula above. Where T + D is the larger term,
each wait state in the longest tenure adds one cycle to each round and to a first round that
waits for a third channel, so N - 1 or N cycles to L_RG, and one to L_AI. An abort mid-burst adds
the wait states of the data phases it lets complete. The ERROR response's first cycle counts as a
wait state.

Where the bounds are checked
----------------------------

- In the bound checkers, a cycle counter per requester asserts L_RG on every grant, and L_AI on
  every abort of a busy channel, with no condition on ``cg_en``; the only premise is that every
  tenure in the wait lasts at most T cycles.
- ``make test``, exhaustive search (tests ``arb_latency_exhaustive_*``): every state of the
  reference model reachable from reset, with ``cg_en`` free in every cycle and the requesters
  free to ask, abort and end tenures of 2 to T cycles; the worst L_RG and L_AI must equal the
  formulas, never exceeded and reached, and a corner the search cannot decide fails. Covered: NREQ
  1 to 4 at GATE_DIV {1, 2, 3, 4, 8} x BURST_MAX {1, 2, 3, 4, 8, 16}, NREQ 5 at the defaults'
  GATE_DIV and BURST_MAX, and W {1, 3, 7} at NREQ 1 to 3, GATE_DIV {1, 2, 3, 8}, BURST_MAX
  {1, 4, 16}. With ``cg_en`` high from reset the same search finds the steady figures exact
  (tests ``arb_latency_exhaustive_steady_*``).
- ``make test``, unit tests of the arbiter with its requesters: ``arb_latency_any_cg_*`` drive
  the scenarios above with ``cg_en`` switching and reach L_RG and L_AI exactly at NREQ 1, 2, 3, 4
  and 16 (GATE_DIV 1, 2 and 8 where built), printing the measured value beside the formula; the
  lockstep bench holds every grant to L_RG and every abort to L_AI in every test, random and
  ``cg_en`` toggling ones included.
