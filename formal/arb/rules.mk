# formal/arb: the arbiter pair's bench. formal/arb/run.py writes one sby run per proof and cover
# set, runs them and prints the table; an undecided proof, a timeout or a missing log fails.
FORMAL_ARB_DIR := $(BUILD)/formal-arb
# Two sby runs at a time: the bench shares the machine with the other builds.
FORMAL_ARB_JOBS ?= 2

.PHONY: formal-arb
FORMAL_TARGETS += formal-arb

formal-arb:
	rm -rf $(FORMAL_ARB_DIR)/runs
	python3 formal/arb/run.py $(FORMAL_ARB_DIR)/runs --jobs $(FORMAL_ARB_JOBS)

# Latency proofs kept out of formal-arb: abc pdr does not converge within its limit at these
# corners, and k-induction of the bound does not close. The target fails while any of them stays
# undecided.
.PHONY: formal-arb-extra
formal-arb-extra:
	rm -rf $(FORMAL_ARB_DIR)/extra
	python3 formal/arb/run.py $(FORMAL_ARB_DIR)/extra --jobs $(FORMAL_ARB_JOBS) --extra
