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

.PHONY: all lint test elab formal formal-ci pnr clean test-bins
all: lint test elab

# Each area adds its build rules, its binaries to TEST_BINS and its formal targets to FORMAL_TARGETS.
TEST_BINS :=
FORMAL_TARGETS :=
FORMAL_CI_TARGETS :=
include lint/rules.mk
include tb/arb/rules.mk
include tb/hang/rules.mk
include tb/top/rules.mk
include tb/planted/rules.mk
# The trace buffer's system test reuses the planted copy of the rules above.
include tb/trace/rules.mk
include tb/ahb_timeout/rules.mk
include tb/apb_bridge/rules.mk
include tb/cg_ctl/rules.mk
include tb/sg/rules.mk
include tb/sg/sys.mk
include formal/arb/rules.mk
include formal/eqy/rules.mk
include formal/repro/rules.mk
include formal/hang_mon/rules.mk
include formal/chan/rules.mk
include formal/top/rules.mk
include formal/ahb_timeout/rules.mk
include formal/apb_bridge/rules.mk
include formal/cg_ctl/rules.mk
include formal/trace/rules.mk
include formal/sg/rules.mk
include flow/rules.mk
include tb/gls/rules.mk
include tb/mutants/rules.mk
# Coverage reads the test rules above.
include tb/coverage/rules.mk

test-bins: $(TEST_BINS)

test:
	$(MAKE) -j$(JOBS) test-bins
	BUILD=$(BUILD) tb/run-tests $(BUILD)/test tests/cases/*.list

# $(1) the formal targets, $(2) their folder: each target in turn with its table kept, then all
# tables in one and a line per target; any failure fails the whole.
define formal_loop
	@mkdir -p $(2); status=0; rm -f $(2)/summary.txt; \
	for target in $(1); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target >$(2)/$$target.log 2>&1; then \
	    result=PASS; else result=FAIL; status=1; fi; \
	  echo "$$target $$result $$(( $$(date +%s) - start ))s" >>$(2)/summary.txt; \
	done; \
	for target in $(1); do echo "== $$target"; cat $(2)/$$target.log; done; \
	echo "== summary: target, result, time"; cat $(2)/summary.txt; exit $$status
endef

# Every formal bench, whole.
formal:
	$(call formal_loop,$(FORMAL_TARGETS),$(BUILD)/formal)

# The subset CI runs: each bench's key control properties at the corners that fit CI's time.
formal-ci:
	$(call formal_loop,$(FORMAL_CI_TARGETS),$(BUILD)/formal-ci)

clean:
	rm -rf $(BUILD)
