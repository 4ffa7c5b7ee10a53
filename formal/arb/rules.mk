# formal/arb: the arbiter pair's bench. formal/arb/run.py writes one sby run per proof and cover
# set, runs them and prints the table; an undecided proof, a timeout or a missing log fails.
FORMAL_ARB_DIR := $(BUILD)/formal-arb
# Two sby runs at a time: the bench shares the machine with the other builds.
FORMAL_JOBS ?= 2
FORMAL_ARB_JOBS ?= $(FORMAL_JOBS)

.PHONY: formal-arb
FORMAL_TARGETS += formal-arb

formal-arb:
	rm -rf $(FORMAL_ARB_DIR)/runs
	python3 formal/arb/run.py $(FORMAL_ARB_DIR)/runs --jobs $(FORMAL_ARB_JOBS)

# Latency runs kept out of formal-arb: the proofs abc pdr does not decide within its limit, with
# or without the pair checker's lemmas, k-induction of the bound, which does not close, and the
# cover of the bound at the defaults. The target fails while any of them stays undecided.
.PHONY: formal-arb-extra
formal-arb-extra:
	rm -rf $(FORMAL_ARB_DIR)/extra
	python3 formal/arb/run.py $(FORMAL_ARB_DIR)/extra --jobs $(FORMAL_ARB_JOBS) --extra

# CI's subset: the !stuck proofs with both engines, cover(stuck) and the state, branch and activity
# covers at every corner, and the request-to-grant proofs at NREQ 1 to 3 and at the defaults.
FORMAL_ARB_CI_RUNS := prove_ cover_ latency_pdr_n1_ latency_pdr_n2_ latency_pdr_n3_ \
  latency_pdr_n4_d2_b16
FORMAL_CI_TARGETS += formal-arb-ci
.PHONY: formal-arb-ci
formal-arb-ci:
	rm -rf $(FORMAL_ARB_DIR)/ci
	python3 formal/arb/run.py $(FORMAL_ARB_DIR)/ci --jobs $(FORMAL_ARB_JOBS) $(FORMAL_ARB_CI_RUNS)
