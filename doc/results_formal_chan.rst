Formal results: channel and subsystem
=====================================

Results of ``make formal-chan`` and ``make formal-top`` as run. Both targets print one row per
property (property, corner, engine, result, time) and a row per SymbiYosys task, and end with
``PASS formal-chan`` or ``PASS formal-top`` only when every task ended PASS and every property in
it was proven or reached; a time-out (900 s a task), UNKNOWN, ERROR or a missing status fails.
Both run ``FORMAL_JOBS`` (default 2) tasks at a time.

Benches
-------

``formal-chan``: one zdma_chan behind the real zdma_arb at NREQ 1, as the channel is used alone.
The channel pins, ``cg_en`` and the AHB slave (HRDATA, HREADY, HRESP) are free inputs. Checkers:
the channel checker (context GATE_DIV of the corner, NREQ 1, ``lat_en`` = ``cg_en``) and the
requester/arbiter pair checker on the channel's handshake and the arbiter's vectors.

``formal-top``: zdma_top with every pin, ``cg_en`` and ``hang_clear`` free and the same slave
environment on the master port. Checkers: the top checker (bound to zdma_top, with the channel
checker on every channel in the top's context) and the pair checker bound onto the top's internal
vectors.

Assumptions, each named for its rule, and nothing else:

================================ ============================================================
assumption                       rule
================================ ============================================================
``f1_reset_step0``               reset in step 0; ``rst_n`` is free afterwards, so a reset in
                                 operation is part of every proof
``s1_idle_okay``                 AHB-Lite: with no data phase in progress (no transfer, or IDLE)
                                 the slave answers zero-wait OKAY
``s2_error_second``,             AHB-Lite: ERROR is a two-cycle response, HREADY low then high;
``s2_error_first_before``        OKAY otherwise, with any HREADY
================================ ============================================================

No zero-wait assumption is used. The latency assertions qualify themselves: an abort is measured
only when HREADY and ``cg_en`` were high for BURST_MAX + 4 cycles before it and stay high until
``busy`` falls. That is the context of the latency specification (zero-wait slave, ``cg_en`` high):
a tenure with wait states that began earlier has at most BURST_MAX beats left, each completing in
one ready cycle, so it has ended before the abort and before the next grant is due. Proving the
qualified bound with a free slave covers every zero-wait run and more.

Properties
----------

Channel checker: reset state; the error table (``done`` xor ``error``, status class, validation
ending posted the cycle after the start with the status of the first failing check, otherwise
``busy`` the cycle after the start; ``busy`` rises only after an accepted start; the ending of a
running transfer with status BUS_ERROR over ABORTED over OK; levels hold until the next accepted
start; ``start_ignored`` set, cleared and held); not busy means no request, no ownership, no bus
traffic and idle control and master; the handshake outputs; no request with an abort high or
remembered; AHB-Lite master rules (no BUSY, IDLE unless owning, ownership covers the data phase,
address and control held while HREADY is low, HWDATA held through wait states, IDLE in the second
ERROR cycle and the error ending the cycle after it, NONSEQ first then SEQ with the address up by
WB and the same HBURST and HWRITE, beats at most and exactly as HBURST says unless an abort or an
ERROR cut the burst, INCR only for counts with no fixed-length type, no SEQ beat at a 1 KB
boundary, word alignment, HSIZE the word, HPROT ZDMA_HPROT_DATA); aborts (no new address phase once
an abort is remembered, the ending the cycle after an abort before the sample, the grant handed
back in one OWN cycle and done ABORTED two cycles after the grant); abort-to-idle within L_AI;
a tenure of at most BURST_MAX + 1 ready cycles (the arbiter bench's tenure bound T at zero wait).

Top checker: at most one owner; no stuck requester; the hang condition never holds; ``hang`` never
rises; the multiplexer routes the owner's HADDR, HTRANS, HBURST, HSIZE, HWRITE, HWDATA, drives
zeros (HTRANS IDLE) with no owner, ``m_hmaster`` the owner's index (0 with none) and HPROT
ZDMA_HPROT_DATA.

Pair checker (written with the arbiter's bench): no stuck requester, one owner and one grant, the
pair invariants, and L_RG given tenures of at most T cycles.

Covers, all reached: every state of the transfer control and of the AHB master and their
transitions; each burst type (INCR4/8/16 where BURST_MAX allows); read and write bursts; a burst
cut by the 1 KB boundary; a write wait state; ERROR on the first beat and on a later beat and the
next address phase shown in the first ERROR cycle; every ending and status; a start ignored; an
abort in every requester phase; an abort on the last beat of INCR16; a grant handed back; the
longest tenure; abort-to-idle reaching L_AI exactly (the bound is tight); an abort taken in a
cycle with the step enable low (bench cover, GATE_DIV above 1); grant given, abort taken and
burst done. At the top: every channel owns the bus, the bus passes between channels, all
channels busy and all requesting at once (NREQ 16, GATE_DIV 8), an abort with the step enable low,
a wait state and an ERROR response.

Results as run
--------------

``make formal-chan``: corners HDATA_W 32 and 64 (``w32``, ``w64``) by GATE_DIV 1, 2, 8 (``d1``,
``d2``, ``d8``), BURST_MAX 16, COUNT_W 16; extra corner BURST_MAX 4 (``b4``).

Run on a shared 8-core machine with ``FORMAL_JOBS`` 2: 2 min 58 s wall for the whole target.
Times are per task, wall clock.

============= ============ ===================== ====== ======
task          engine       properties            result time
============= ============ ===================== ====== ======
prv_w32_d1    abc pdr      47 proven             PASS   14 s
prv_w32_d2    abc pdr      47 proven             PASS   18 s
prv_w32_d8    abc pdr      47 proven             PASS   22 s
prv_w64_d1    abc pdr      47 proven             PASS   16 s
prv_w64_d2    abc pdr      47 proven             PASS   16 s
prv_w64_d8    abc pdr      47 proven             PASS   22 s
prv_w32_d2_b4 abc pdr      47 proven             PASS   9 s
kin_w32_d1    smtbmc yices 6 proven, k-induction PASS   3 s
kin_w32_d2    smtbmc yices 6 proven, k-induction PASS   3 s
kin_w32_d8    smtbmc yices 6 proven, k-induction PASS   3 s
kin_w64_d1    smtbmc yices 6 proven, k-induction PASS   3 s
kin_w64_d2    smtbmc yices 6 proven, k-induction PASS   3 s
kin_w64_d8    smtbmc yices 6 proven, k-induction PASS   3 s
cov_w32_d1    smtbmc yices 59 reached            PASS   25 s
cov_w32_d2    smtbmc yices 60 reached            PASS   25 s
cov_w32_d8    smtbmc yices 60 reached            PASS   40 s
cov_w64_d1    smtbmc yices 59 reached            PASS   36 s
cov_w64_d2    smtbmc yices 60 reached            PASS   28 s
cov_w64_d8    smtbmc yices 60 reached            PASS   32 s
cov_w32_d2_b4 smtbmc yices 57 reached            PASS   19 s
============= ============ ===================== ====== ======

A prove task holds 40 channel-checker assertions and 7 of the pair checker (``a_no_stuck``, one
owner, one grant, the invariants and L_RG). Three channel assertions (``a_hsize_word``,
``a_own_state``, ``a_req_state``) are reduced to constant true by Yosys before the proof, so they
hold by construction and get no row. The k-induction tasks prove ``a_no_stuck`` and the pair
invariants (k-induction of depth 12, which succeeds at every corner); the channel's bus
assertions are not k-inductive, since a slave may stall for any number of cycles. At GATE_DIV 1
the step-enable-low cover is left out (unreachable); at BURST_MAX 4 the INCR8 and INCR16 covers
do not exist. ``c_abort_to_idle_tight`` is reached at every corner: L_AI is tight.

``make formal-top``: NREQ 2 (``n2``) with every checker, at HDATA_W 32 and 64 by GATE_DIV 1, 2, 8;
NREQ 4 without the latency bounds at one corner (HDATA_W 32, GATE_DIV 2); NREQ 16 with the top
and pair checkers, latency bounds out, at every corner. BURST_MAX 16, COUNT_W 16.

Run with ``FORMAL_JOBS`` 2: 15 min 20 s wall for the whole target on the shared machine (the two
GATE_DIV 8 tasks at NREQ 2 took 281 s and 304 s in an earlier run on a less loaded machine).

============== ============ ============ ====== ======
task           engine       properties   result time
============== ============ ============ ====== ======
prv_n2_w32_d1  abc pdr      95 proven    PASS   75 s
prv_n2_w32_d2  abc pdr      95 proven    PASS   89 s
prv_n2_w32_d8  abc pdr      95 proven    PASS   438 s
prv_n2_w64_d1  abc pdr      95 proven    PASS   71 s
prv_n2_w64_d2  abc pdr      95 proven    PASS   114 s
prv_n2_w64_d8  abc pdr      95 proven    PASS   446 s
prv_n4_w32_d2  abc pdr      167 proven   PASS   202 s
prv_n16_w32_d1 abc pdr      15 proven    PASS   41 s
prv_n16_w32_d2 abc pdr      15 proven    PASS   39 s
prv_n16_w32_d8 abc pdr      15 proven    PASS   35 s
prv_n16_w64_d1 abc pdr      15 proven    PASS   44 s
prv_n16_w64_d2 abc pdr      15 proven    PASS   42 s
prv_n16_w64_d8 abc pdr      15 proven    PASS   42 s
cov_n2_w32_d2  smtbmc yices 124 reached  PASS   86 s
cov_n16_w32_d8 smtbmc yices 8 reached    PASS   27 s
============== ============ ============ ====== ======

At every corner: at most one owner, no stuck requester, the hang condition never holds, ``hang``
never rises, the multiplexer routes the owner. The top checker's ``a_own_onehot`` is merged by
Yosys with the pair checker's identical assertion, and ``a_mux_hprot`` reduces to constant true
(HPROT is a constant in the multiplexer); both hold by construction and get no row. NREQ 16 is
the largest NREQ and converges at every corner with the top and pair checkers; at NREQ 8 with
the channel checkers the master rules had not converged after about 4 minutes (run stopped).

Reductions and what is not proven
---------------------------------

- Chunk plan (``a_plan_first_beat``, ``a_plan_beats``, ``a_run_ok_all_copied``): the checker keeps
  its own copy of the next source and destination and of the words left and checks each burst's
  first address, HBURST and beat count against N = min(left, BURST_MAX, words to the next 1 KB of
  each address), and that an OK ending has copied every word. These relate the checker's copy to
  the channel's internal registers. abc pdr had not converged on them when stopped: after 12
  minutes at COUNT_W 16, and after 4 to 6 minutes at COUNT_W 4, also with every other assertion
  turned into an assumption (sound, as those are proven separately) and with ``scorr`` before
  ``pdr``. They are left out of the formal runs
  (``chformal -remove`` in the bench scripts) and checked in simulation wherever the channel
  checker runs (the top checker runs it on every channel). Not formally proven.
- Latency bounds at NREQ 4 and 16: L_RG (pair checker) and L_AI (channel checker) had not
  converged at NREQ 4 when the run was stopped after about 15 minutes; they are left out there
  (``ZDMA_CHK_NO_LATENCY``). L_AI is proven at NREQ 1 (channel bench, every corner) and NREQ 2
  (top bench, every corner); L_RG at NREQ 1 and 2 here and on the arbiter's own bench at its
  corners.
- Channel checkers at NREQ 16 are left out (``ZDMA_TOP_CHK_NO_CHAN``): the NREQ 16 runs prove the
  top checker and the pair invariants. The channel checker is proven at NREQ 1 and 2 at every
  corner and at NREQ 4 at HDATA_W 32, GATE_DIV 2 (also at HDATA_W 64, GATE_DIV 8 in 199 s in a
  trial run; left out of the target to keep it near 15 minutes).
- No reduction of widths: 32-bit addresses, COUNT_W 16 and the full buffer in every run.
  BURST_MAX 4 is an extra corner, not a replacement.
- "Every accepted start ends" is proven in its safety form (at most one ending, its form, and an
  abort forcing the ending within L_AI); that a transfer without abort ends is not a bounded
  property (the slave may stall) and is not claimed.
- Cover runs remove the assertions (proven by the prove runs) and leave out covers that cannot be
  reached by construction: the step-enable-low covers at GATE_DIV 1, the pair checker's ``stuck``
  cover (unreached, proven by the assertion) and its arbiter-FSM covers (the arbiter bench's); at
  NREQ 16 the per-channel covers (too deep), which are reached at NREQ 2.

Checks of the benches
---------------------

Run by hand on copies of the tree, not part of the targets: each of these made ``prv_w32_d2`` of
the channel bench fail, with the assertion named.

============================================================ ========================
change (in a copy)                                           failing assertion
============================================================ ========================
destination room to the 1 KB boundary one word too large      ``a_no_kb_cross``
a 16-beat chunk issued as INCR8                              ``a_beats_max``
SEQ beats issued as NONSEQ                                   ``a_nonseq_first``
checker bound L_AI - 1 instead of L_AI                       ``a_abort_to_idle``
============================================================ ========================

The channel bench and the top bench at NREQ 4 were also run in Verilator with random slave
traffic (wait states, ERROR, aborts, resets, ``cg_en`` toggling): no assertion of the checkers
fired. Two checker changes in a copy (the next source address advanced by one word too many, the
tenure bound one cycle short) fired there within the first transfers.

Observations on the specification
---------------------------------

- L_AI needs ``cg_en`` high, as the latency specification says. With ``cg_en`` toggling, the
  first sample after a grant can come one cycle after it, and at NREQ 2, GATE_DIV 2 an abort after
  the sample took 18 cycles to idle against L_AI = 17 (abc pdr counterexample with ``lat_en`` tied
  high in a copy of the top checker: the other channel is granted with ``cg_en`` low, this one is
  sampled the next cycle and waits out a 17-cycle tenure). The latency specification's derivation
  with a sample one cycle after the grant gives up to BURST_MAX + GATE_DIV + 1.
- An abort mid-burst ends an INCR4/8/16 burst early with IDLE. The specification asks for it; an
  AHB-Lite slave that relies on fixed-length bursts completing would see a short burst. The checker
  allows a short fixed-length burst only after an abort or an ERROR.
- An abort in the very cycle of the grant is not placed by the error table (before the grant, or
  mid-burst). The checker accepts either: the grant handed back, or beat 0 issued and the burst
  ended after it.
