# zugzwang-dma: lint, test, elab, formal and layout targets.
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# Yosys's abc hangs with a long TMPDIR.
export TMPDIR := /tmp

VERILATOR ?= verilator
# Test builds: assertions on, random initial state, no host-specific code generation.
VL_TB_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Irtl -CFLAGS "-O1 -std=c++17"

.PHONY: all lint test elab formal pnr clean test-bins
all: lint test elab

# Each area adds its build rules, its binaries to TEST_BINS and its formal targets to FORMAL_TARGETS.
TEST_BINS :=
FORMAL_TARGETS :=
include lint/rules.mk
include tb/arb/rules.mk
include tb/hang/rules.mk
include tb/top/rules.mk
include tb/planted/rules.mk
include tb/apb_bridge/rules.mk
include tb/cg_ctl/rules.mk
include formal/arb/rules.mk
include formal/eqy/rules.mk
include formal/repro/rules.mk
include formal/hang_mon/rules.mk
include formal/chan/rules.mk
include formal/top/rules.mk
include formal/apb_bridge/rules.mk
include formal/cg_ctl/rules.mk
include flow/rules.mk
include tb/gls/rules.mk
include tb/mutants/rules.mk
# Coverage reads the test rules above.
include tb/coverage/rules.mk

test-bins: $(TEST_BINS)

test:
	$(MAKE) -j$(JOBS) test-bins
	BUILD=$(BUILD) tb/run-tests $(BUILD)/test tests/cases/*.list

# Every formal bench in turn, each table kept; then all tables in one, and a line per bench.
formal:
	@mkdir -p $(BUILD)/formal; status=0; rm -f $(BUILD)/formal/summary.txt; \
	for target in $(FORMAL_TARGETS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target >$(BUILD)/formal/$$target.log 2>&1; then \
	    result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$target $$result $$(( $$(date +%s) - start ))s" >>$(BUILD)/formal/summary.txt; \
	done; \
	for target in $(FORMAL_TARGETS); do echo "== $$target"; cat $(BUILD)/formal/$$target.log; done; \
	echo "== summary: bench, result, time"; cat $(BUILD)/formal/summary.txt; exit $$status

clean:
	rm -rf $(BUILD)
