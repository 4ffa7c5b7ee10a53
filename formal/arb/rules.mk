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
