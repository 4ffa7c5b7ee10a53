# Generator of tests/fixtures/hs2_fixed.v from tests/fixtures/hs2.v: the documents' fix (Formal for
# Post-Silicon Debug, section "A Hypothesis, Then a Proof") and the module's new name, nothing else.
1,2c\
// The documents' handshake module with their fix, kept as a test fixture (taken from elsewhere):\
// hs2 of Formal for Post-Silicon Debug, section "Check Yourself", with the abort exit of R_WAIT\
// from section "A Hypothesis, Then a Proof"; renamed hs2_fixed so that both forms read in one run.\
// Generated from hs2.v by formal/repro/hs2_fix.sed; make formal-repro checks that it matches.
s/^module hs2(/module hs2_fixed(/
s/^\(        R_WAIT: if (gnt) req_fsm <= R_ACT;\)$/\1 else if (abort \&\& arb_fsm == A_IDLE) req_fsm <= R_IDLE;/
