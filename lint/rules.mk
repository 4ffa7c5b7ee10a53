# lint: Verilator -Wall and slang on each core and on zdma_top at parameter corners, again with
# the bound checkers, and Verible's format check. elab: Yosys reads the design through slang and
# fails on a latch, a combinational loop, an undriven or a multiply driven net.
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
LINT_WAIVERS := lint/waivers.vlt
LINT_DIR := $(BUILD)/lint
ELAB_DIR := $(BUILD)/elab

# The design blocks are linted and elaborated; the test wrapper of the arbiter with its
# requesters is linted only, as it carries the pair checker.
LINT_BLOCKS := zdma_arb zdma_chan zdma_hang_mon zdma_top zdma_ahb_timeout zdma_cg_ctl zdma_apb_bridge zdma_trace \
  zdma_sg
LINT_WRAPPERS := zdma_arb_pair

# Sources: a block's file list, then any files it needs beyond the list.
LINT_FLIST_zdma_arb := rtl/zdma_arb.f
LINT_FLIST_zdma_chan := rtl/zdma_chan.f
LINT_FLIST_zdma_hang_mon := rtl/zdma_hang_mon.f
LINT_FLIST_zdma_top := rtl/zdma_top.f
LINT_FLIST_zdma_ahb_timeout := rtl/zdma_ahb_timeout.f
LINT_FLIST_zdma_cg_ctl := rtl/zdma_cg_ctl.f
LINT_FLIST_zdma_apb_bridge := rtl/zdma_apb_bridge.f
LINT_FLIST_zdma_trace := rtl/zdma_trace.f
LINT_FLIST_zdma_sg := rtl/zdma_sg.f
LINT_FLIST_zdma_arb_pair := rtl/zdma_arb.f
LINT_EXTRA_zdma_arb_pair := rtl/zdma_req_hs.v tb/zdma_arb_pair.v

# Corners: the parameter names of a block, then one word per corner with the values joined by
# dashes. They pair each extreme of a range with extremes and defaults of the others.
LINT_PARAMS_zdma_arb := NREQ GATE_DIV
LINT_CORNERS_zdma_arb := 1-1 1-8 4-2 16-1 16-8
LINT_PARAMS_zdma_chan := HDATA_W BURST_MAX COUNT_W
LINT_CORNERS_zdma_chan := 32-1-16 32-16-1 64-1-1 64-16-16
# STATE_W is 9*NREQ+14, the width zdma_top gives the monitor.
LINT_PARAMS_zdma_hang_mon := NREQ STATE_W HANG_CYC
LINT_CORNERS_zdma_hang_mon := 1-23-1 4-50-64 16-158-1 16-158-64
LINT_PARAMS_zdma_top := NREQ GATE_DIV HDATA_W BURST_MAX HANG_CYC COUNT_W
LINT_CORNERS_zdma_top := 1-1-64-1-1-16 1-8-32-16-64-1 4-2-32-16-64-16 16-8-64-16-64-16 \
  16-1-32-1-1-8
LINT_PARAMS_zdma_ahb_timeout := HDATA_W TIMEOUT_CYC
LINT_CORNERS_zdma_ahb_timeout := 32-2 32-256 32-65535 64-2 64-65535
LINT_PARAMS_zdma_cg_ctl := NACT NWAKE DIV IDLE_CYC
LINT_CORNERS_zdma_cg_ctl := 1-1-1-1 1-4-2-16 16-16-8-65535 16-1-8-1 1-16-1-65535 1-4-3-2
# The default address map is a function of NAPB, so the corners set NAPB alone.
LINT_PARAMS_zdma_apb_bridge := NAPB
LINT_CORNERS_zdma_apb_bridge := 1 4 16
LINT_PARAMS_zdma_trace := WIDTH DEPTH DELTA_W
LINT_CORNERS_zdma_trace := 1-4-4 32-64-16 32-1024-16 8-16-8
LINT_PARAMS_zdma_sg := HDATA_W COMPLETED_W
LINT_CORNERS_zdma_sg := 32-16 32-1 64-32 64-1
LINT_PARAMS_zdma_arb_pair := $(LINT_PARAMS_zdma_arb)
LINT_CORNERS_zdma_arb_pair := $(LINT_CORNERS_zdma_arb)

# Bound checkers, listed by name as they land, with the runs that bind them. The pair checker
# is bound by the arbiter's formal bench, whose bind file comes with it.
LINT_CHECKERS_zdma_arb := sva/zdma_arb_chk.sv
# The channel checker needs GATE_DIV and NREQ of the arbiter behind it, which only the top has:
# zdma_top_chk binds it.
LINT_CHECKERS_zdma_chan := sva/zdma_req_hs_chk.sv
LINT_CHECKERS_zdma_hang_mon := sva/zdma_hang_mon_chk.sv
LINT_CHECKERS_zdma_ahb_timeout := sva/zdma_ahb_timeout_chk.sv
LINT_CHECKERS_zdma_apb_bridge := sva/zdma_apb_bridge_chk.sv
LINT_CHECKERS_zdma_cg_ctl := sva/zdma_cg_ctl_chk.sv
LINT_CHECKERS_zdma_trace := sva/zdma_trace_chk.sv
LINT_CHECKERS_zdma_sg := sva/zdma_sg_chk.sv sva/zdma_req_hs_chk.sv
LINT_CHECKERS_zdma_top := $(LINT_CHECKERS_zdma_arb) $(LINT_CHECKERS_zdma_chan) \
  $(LINT_CHECKERS_zdma_hang_mon) sva/zdma_chan_chk.sv sva/zdma_top_chk.sv sva/zdma_pair_chk.sv \
  sva/zdma_top_pair_bind.sv sva/zdma_plan_cov_hs.sv sva/zdma_plan_cov_arb.sv \
  sva/zdma_plan_cov_ctl.sv sva/zdma_plan_cov_mst.sv sva/zdma_plan_cov_top.sv \
  sva/zdma_plan_cov_hang.sv
LINT_CHECKERS_zdma_arb_pair := sva/zdma_arb_chk.sv sva/zdma_req_hs_chk.sv sva/zdma_pair_chk.sv \
  formal/arb/zdma_arb_pair_bind.sv

LINT_FORMAT_FILES = $(sort $(wildcard rtl/*.v rtl/*.vh sva/*.sv tb/*.v))

# RTL is read as Verilog-2005; only the checkers are SystemVerilog.
LINT_VL_FLAGS := --lint-only -Wall --quiet --default-language 1364-2005 +1800-2017ext+sv
LINT_SLANG_RTL_FLAGS := --std 1364-2005 -Weverything -Werror --error-limit 0 -q
LINT_SLANG_CHK_FLAGS := --map-keyword-version '1364-2005+$(CURDIR)/rtl/*.v' -Weverything \
  -Werror --error-limit 0 -q

lint_sources = $(filter-out +incdir+%,$(shell cat $(LINT_FLIST_$(1)) 2>/dev/null)) \
  $(LINT_EXTRA_$(1))
lint_overrides = $(join $(addsuffix =,$(LINT_PARAMS_$(1))),$(subst -, ,$(2)))
lint_inputs = -f $(LINT_FLIST_$(1)) $(LINT_EXTRA_$(1))

.PHONY: lint elab lint-tools lint-format $(addprefix lint-files-,$(LINT_BLOCKS) $(LINT_WRAPPERS))

lint-tools:
	@for tool in $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(YOSYS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# A file list that names a file not yet written fails here, before any tool runs.
$(addprefix lint-files-,$(LINT_BLOCKS) $(LINT_WRAPPERS)): lint-files-%:
	@test -f "$(LINT_FLIST_$*)" || { echo "missing file list for $*: $(LINT_FLIST_$*)"; exit 1; }
	@for src in $(call lint_sources,$*) $(LINT_CHECKERS_$*); do \
	  test -f $$src || { echo "missing file for $*: $$src"; exit 1; }; \
	done

lint-format: lint-tools
	@test -n "$(LINT_FORMAT_FILES)" || { echo "no files to format-check"; exit 1; }
	@status=0; for src in $(LINT_FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$src || status=1; \
	done; exit $$status

# $(1) block, $(2) corner: Verilator and slang on the RTL alone, then with the checkers bound.
define lint_corner
LINT_RUNS += lint-$(1)-$(2)
.PHONY: lint-$(1)-$(2)
lint-$(1)-$(2): lint-tools lint-files-$(1)
	$(VERILATOR) $(LINT_VL_FLAGS) --Mdir $(LINT_DIR)/vl-$(1)-$(2) $(LINT_WAIVERS) \
	  $(call lint_inputs,$(1)) --top-module $(1) $(addprefix -G,$(call lint_overrides,$(1),$(2)))
	$(SLANG) $(LINT_SLANG_RTL_FLAGS) $(call lint_inputs,$(1)) --top $(1) \
	  $(addprefix -G ,$(call lint_overrides,$(1),$(2)))
	$(if $(strip $(LINT_CHECKERS_$(1))),$(VERILATOR) $(LINT_VL_FLAGS) \
	  --Mdir $(LINT_DIR)/vl-chk-$(1)-$(2) $(LINT_WAIVERS) $(call lint_inputs,$(1)) \
	  $(LINT_CHECKERS_$(1)) --top-module $(1) $(addprefix -G,$(call lint_overrides,$(1),$(2))))
	$(if $(strip $(LINT_CHECKERS_$(1))),$(SLANG) $(LINT_SLANG_CHK_FLAGS) \
	  $(call lint_inputs,$(1)) $(LINT_CHECKERS_$(1)) --top $(1) \
	  $(addprefix -G ,$(call lint_overrides,$(1),$(2))))
endef

# The clock-gating controller holds the one intended latch of the project, in the simulation
# model of its clock gate (synthesis puts the library's clock-gate cell there): its elaboration
# must find exactly that one, and the gate's model is also elaborated alone below.
LINT_ELAB_LATCHES_zdma_cg_ctl := 1

# Latches are looked for after proc, before flatten; check -assert then fails on a logic loop,
# an undriven or a multiply driven net of the flattened design.
define elab_corner
ELAB_RUNS += elab-$(1)-$(2)
.PHONY: elab-$(1)-$(2)
elab-$(1)-$(2): lint-tools lint-files-$(1)
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/$(1)-$(2).log -p 'read_slang $(call lint_inputs,$(1)) --top $(1) \
	  $(addprefix -G ,$(call lint_overrides,$(1),$(2))); hierarchy -check -top $(1); proc; \
	  select -assert-count $(or $(LINT_ELAB_LATCHES_$(1)),0) t:$$$$dlatch; \
	  select -assert-none t:$$$$adlatch t:$$$$dlatchsr t:$$$$sr; flatten; check -assert'
endef

$(foreach block,$(LINT_BLOCKS) $(LINT_WRAPPERS),$(foreach corner,$(LINT_CORNERS_$(block)),\
  $(eval $(call lint_corner,$(block),$(corner)))))
$(foreach block,$(LINT_BLOCKS),$(foreach corner,$(LINT_CORNERS_$(block)),\
  $(eval $(call elab_corner,$(block),$(corner)))))

# The clock gate's simulation model alone: exactly the one intended latch and nothing else.
ELAB_GATE_SCRIPT := read_slang rtl/zdma_clock_gate.v --top zdma_clock_gate; \
  hierarchy -check -top zdma_clock_gate; proc; select -assert-count 1 t:$$dlatch; \
  select -assert-none t:$$adlatch t:$$dlatchsr t:$$sr; check -assert
ELAB_RUNS += elab-zdma_clock_gate
.PHONY: elab-zdma_clock_gate
elab-zdma_clock_gate: lint-tools
	@test -f rtl/zdma_clock_gate.v || { echo "missing file: rtl/zdma_clock_gate.v"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/zdma_clock_gate.log -p '$(ELAB_GATE_SCRIPT)'

lint: lint-format $(LINT_RUNS)
	@echo "lint passed: $(words $(LINT_RUNS)) corner runs and the format check"

elab: $(ELAB_RUNS)
	@echo "elab passed: $(words $(ELAB_RUNS)) corner runs"
