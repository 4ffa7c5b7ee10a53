Latency
=======

Figures are for a zero-wait slave, in cycles of ``clk``, with ``cg_en`` high until the grant (or
until ``busy`` falls) and already high before: from at least T + D cycles before the request for
L_RG, and T + 2D + 2 cycles before the abort for L_AI, so that the enables of the previous owner's
round are evenly spaced. If ``cg_en`` was low just before, the first round can be up to D longer:
at the defaults 72 instead of 70 for a request and 19 instead of 17 for an abort were found. Let
D = GATE_DIV, B = BURST_MAX, N = NREQ, and

- T = B + 1: the longest tenure (B beats, and the last data phase), see :doc:`channel`;
- P = D * max(3, ceil((B + 2) / D)): the longest arbitration round. After a grant in cycle g the
  next sample is at g+D, the next GRANT at g+2D, and the next grant pulse in the first enabled
  cycle at or after both g+3D and g+T+1 (the owner's release).

Request-to-grant
----------------

Measured from the cycle a requester is in REQ to the cycle of the grant pulse it takes.

L_RG = (N - 1) * P + F, where the first round F is

=================================================== ===============
NREQ, GATE_DIV                                      F
=================================================== ===============
N >= 4; N = 3 with D >= 2                           max(3D, P - D)
N <= 2; N = 3 with D = 1                            3D
=================================================== ===============

Derivation. Round-robin lets at most N-1 other requesters be sampled before requester i once it is
pending, and consecutive grants are at most P apart. The first grant after the request is at most
max(3D, P - D) away: if the arbiter samples another requester in the very cycle of i's request, its
grant waits at most for the previous owner, granted D cycles before that sample (P - D); if the
arbiter was idle with nothing pending, the first sample is at most D cycles on and its grant 2D
later (3D). The P - D case needs that previous owner to be a third channel (neither i nor the one
sampled), which must then request again in time for its own turn: impossible at N <= 2, and at
N = 3 with D = 1 its second request comes one cycle too late, so there F = 3D. At N = 1 a request
that just misses an enabled cycle waits D for the sample, D for GRANT and D for the grant pulse.

Scenario that reaches it (N >= 4): channel i-1 takes a grant in cycle t-D and starts a tenure of
B beats; channel i+1 is sampled in cycle t, in which channel i requests; channels i+1, i+2, ... i-1
each have a B-beat tenure, and channel i-1 asks again after its first one. With F = 3D the bound
is reached by all channels requesting in one enabled cycle, i last in round-robin order (at NREQ 16,
GATE_DIV 8 the last waits 3D + 15P). Directed unit tests reach the bound at NREQ 1, 2, 3, 4 and 16
(``make test``, tests ``arb_latency_*``); ``arb_latency_exhaustive_*`` search every state of the
reference model reachable from reset with ``cg_en`` high and find both bounds exact at NREQ 1 to 3
for GATE_DIV {1,2,3,4,8} x BURST_MAX {1,2,3,4,8,16}, and at NREQ 4 on a subset.

Values: defaults (N 4, D 2, B 16): P = 18, **L_RG = 70**. N 16, D 8, B 16: P = 24, L_RG = 384.
N 1, D 2: L_RG = 6. N 2, D 2, B 16: L_RG = 24.

Abort-to-idle
-------------

Measured from a cycle with ``abort`` high and ``busy`` high to the first cycle with ``busy`` low.

================================================ =============================
phase of the abort                               cycles
================================================ =============================
requester IDLE (between tenures), REQ, or WAIT   1
before the sample
requester OWN, zero-wait beats                   2 (1 in the last data phase)
requester WAIT after the sample (N = 1)          2D + 1
requester WAIT after the sample (N >= 2)         P - D + 1
================================================ =============================

Worst case: **L_AI = 2D + 1 at N = 1, and P - D + 1 for N >= 2**. After the sample at enabled
cycle s, the abort can come first in s+1; the grant comes at most P - D after the sample (the
previous owner's release, as above), the handed-back tenure takes one cycle and ``busy`` falls in
the next: s + (P - D) + 2 - (s + 1). The scenario: another channel takes a grant at s-D with a
B-beat tenure, this channel is sampled at s and aborts at s+1.

Values: defaults: **L_AI = 17**. N 16, D 8: 17. N 1, D 2: 5.

Wait states
-----------

With at most W wait states in any one tenure, T becomes B + 1 + W and P becomes
D * max(3, ceil((B + 2 + W) / D)) in both formulas; an abort mid-burst adds the wait states of the
data phases it lets complete. The ERROR response's first cycle counts as a wait state.

Where the bounds are checked
----------------------------

- In the bound checkers, a cycle counter per requester asserts L_RG on every grant taken while
  ``cg_en`` stayed high, given tenures of at most T cycles, and L_AI on every abort of a busy
  channel under a zero-wait slave.
- ``make test`` measures both at the defaults with directed tests that reach them, and prints the
  measured value beside the formula.
