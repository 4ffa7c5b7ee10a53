# make coverage: Verilator line and branch coverage of rtl/ from the test lists, assertions on as
# in make test, with the plan's cover points (sva/zdma_plan_cov_*.sv) compiled in. The test binaries
# are rebuilt with coverage under $(BUILD)/coverage; each harness writes its counts at exit.
# Read after the tb rules (it uses TEST_BINS and their checker lists); the guard lets the
# recursive make name this file whether or not the Makefile includes it.
ifndef ZDMA_COV_RULES
ZDMA_COV_RULES := 1
COV_DIR := $(BUILD)/coverage
COV_VLT := tb/coverage/exclude.vlt
COV_SVA := sva/zdma_plan_cov_hs.sv sva/zdma_plan_cov_arb.sv sva/zdma_plan_cov_ctl.sv \
  sva/zdma_plan_cov_mst.sv sva/zdma_plan_cov_top.sv sva/zdma_plan_cov_hang.sv
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)
# The first release's test lists; the companion blocks' lists are not part of these figures.
COV_LISTS := $(addprefix tests/cases/,arb.list hang.list planted.list top.list) \
  $(wildcard tests/cases/coverage.list)
# The RTL of the first release, per file; other files in rtl/ are not in these figures.
COV_RTL := $(addprefix rtl/,zdma_arb.v zdma_req_hs.v zdma_chan.v zdma_chan_ctl.v zdma_ahb_master.v \
  zdma_buf.v zdma_ahb_mux.v zdma_hang_mon.v zdma_top.v)
COV_MIN := 90
# The binaries those lists run (named $BUILD/... there), in the coverage build folder.
COV_BINS := $(sort $(shell sed -n 's|.*\$$BUILD/\([^ ]*\).*|$(COV_DIR)/\1|p' $(COV_LISTS)))
COV_VL_BINS := $(filter-out %/latency_search,$(COV_BINS))

# In the coverage build every Verilator binary also depends on the exclusions.
ifeq ($(ZDMA_COV_BUILD),1)
$(filter-out %/latency_search,$(TEST_BINS)): $(COV_VLT)
endif

.PHONY: coverage coverage-bins
coverage-bins:
	$(MAKE) -f Makefile -f tb/coverage/rules.mk -j$(JOBS) BUILD=$(COV_DIR) JOBS=$(JOBS) \
	  ZDMA_COV_BUILD=1 VL_TB_FLAGS='$(VL_TB_FLAGS) $(COV_FLAGS)' \
	  TB_TOP_SVA='$(TB_TOP_SVA) $(COV_SVA)' TB_ARB_SVA='$(TB_ARB_SVA) $(COV_SVA)' \
	  HANG_TB_SRCS='$(HANG_TB_SRCS) $(COV_SVA)' $(COV_BINS)
	@# Each Verilator binary was made by a coverage build of its own.
	@for bin in $(COV_VL_BINS); do \
	  grep -qx 'VM_COVERAGE = 1' $$(dirname $$bin)/*_classes.mk && [ $$bin -nt $(COV_VLT) ] || \
	  { echo "$$bin is not a coverage build"; exit 1; }; done

# The tests' own pass/fail counts first; then the merge, the annotated sources and the figures.
coverage: coverage-bins
	rm -rf $(COV_DIR)/dat $(COV_DIR)/annotate
	mkdir -p $(COV_DIR)/dat
	OMP_NUM_THREADS=$(JOBS) ZDMA_COVERAGE_DIR=$(COV_DIR)/dat BUILD=$(COV_DIR) \
	  tb/run-tests $(COV_DIR)/test $(COV_LISTS)
	@expected=$$(cat $(COV_LISTS) | grep -v '^[[:space:]]*\(#\|$$\)' | grep -vc latency_search); \
	found=$$(ls $(COV_DIR)/dat | grep -c '\.dat$$'); \
	[ "$$found" = "$$expected" ] || { echo "$$found coverage files for $$expected tests"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/dat/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-points $(COV_DIR)/merged.dat
	python3 tb/coverage/cov_summary.py --min $(COV_MIN) --vlt $(COV_VLT) --plan $(COV_SVA) \
	  --merged $(COV_DIR)/merged.dat $(COV_RTL) | tee $(COV_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}
endif
