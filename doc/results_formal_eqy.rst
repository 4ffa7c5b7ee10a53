Results: the documents' table and the equivalence check
=======================================================

Results as run by ``make formal-repro`` and ``make formal-eqy`` on 2026-12-18, with Yosys 0.69,
SBY 0.68, EQY 3bee46b and Yices 2.7.0. Times are wall-clock per run and vary by a few hundred
milliseconds from run to run; both targets together took 15 s.

The fixtures are the documents' module hs2 (*Formal for Post-Silicon Debug*, section "Check
Yourself") in ``tests/fixtures/hs2.v`` and its fixed form (section "A Hypothesis, Then a Proof") in
``tests/fixtures/hs2_fixed.v``.

make formal-repro
-----------------

The documents' table (section "Which Observation Mattered") reproduced with this project's bench
``formal/repro/hs2_repro_bench.sv``: reset in step 0, the row's assumptions as combinational
assumes, mode cover at depth 40 (steps 0 to 39) unless named. Each cover run also covers ``gnt``,
which must be reached, so an unreached ``stuck`` is not the work of an over-constrained
environment. Row 1 runs the fixture's own lab-note block instead of the bench, as a check that the
bench matches it. Row 10 is the bench's control: the same assert must fail on the unfixed module.
Rows 2 to 9 are the documents' rows.

=== ========= ========================= ================ ============= ============= ========
row module    assumptions               engine           expected      result        time
=== ========= ========================= ================ ============= ============= ========
1   hs2       the fixture's own block   smtbmc yices     reached, 6    reached, 6    713 ms
2   hs2       dma_en, cg_en             smtbmc yices     reached, 6    reached, 6    690 ms
3   hs2       none                      smtbmc yices     reached, 5    reached, 5    692 ms
4   hs2       !cg_en                    smtbmc yices     unreached     unreached     992 ms
5   hs2       dma_en, cg_en, !abort     smtbmc yices     unreached     unreached     1036 ms
6   hs2_fixed dma_en, cg_en             smtbmc yices     unreached     unreached     891 ms
7   hs2_fixed dma_en, cg_en             abc pdr          Prove PASS    Prove PASS    656 ms
8   hs2_fixed dma_en, cg_en             smtbmc yices k=4 Prove PASS    Prove PASS    803 ms
9   hs2_fixed none                      abc pdr          Prove PASS    Prove PASS    678 ms
10  hs2       dma_en, cg_en             abc pdr          Prove FAIL    Prove FAIL    1079 ms
=== ========= ========================= ================ ============= ============= ========

"reached, N" is the step sby reported for cover(stuck). Every row agrees with the documents'
figure. Row 5 is the documents' trap: assuming the abort away makes the symptom look impossible.

make formal-eqy
---------------

eqy compares ``formal/eqy/zdma_hs2_equiv.v`` (zdma_req_hs and zdma_arb at NREQ 1, GATE_DIV 2, tied
as :doc:`handshake` section "Reduction to the documents' module" says) with the documents' fixed
module on ``gnt`` and ``stuck``. Only the ports are matched, since the state encodings differ; each
output is one partition, a sequential miter proven by abc pdr. The project's registers start from
arbitrary values and the harness ``formal/eqy/hs2_eqy_top.v`` compares from the cycle after the
first reset on, so every input sequence is covered, reset in the first cycle and reset in operation
among them. Row 2 is the control: the same setup against the documents' unfixed module must find a
difference.

=== ========== ========= ======== ============ ================= ========
row gold       partition engine   expected     result            time
=== ========== ========= ======== ============ ================= ========
1   hs2_fixed  gnt       abc pdr  equivalent   equivalent (PASS) 2793 ms
1   hs2_fixed  stuck     abc pdr  equivalent   equivalent (PASS)
2   hs2        gnt       abc pdr  different    different, step 8 3621 ms
2   hs2        stuck     abc pdr  different    different, step 4
=== ========== ========= ======== ============ ================= ========

The time is that of one eqy run, both partitions. The pair is cycle-equivalent to the documents'
fixed module from reset, as the specification's reduction rule claims.
