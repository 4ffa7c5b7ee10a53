# gls: gate-level tests of zdma_top at its default parameters. The stock flow's synthesis step
# gives the sky130hd netlist that layout starts from; Icarus checks that every control output is
# known after reset from X, and Verilator runs the default-configuration tests of tb/top on it.
GLS_DIR := $(BUILD)/gls
GLS_FLOW_DIR := $(GLS_DIR)/flow
GLS_NETLIST := $(GLS_DIR)/zdma_top.v
GLS_CELLS_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
GLS_CELLS = $(GLS_CELLS_DIR)/primitives.v $(GLS_CELLS_DIR)/sky130_fd_sc_hd.v
GLS_RTL := rtl/zdma_top.f rtl/zdma_defs.vh \
  $(filter-out +incdir+%,$(shell cat rtl/zdma_top.f 2>/dev/null))
GLS_TOP_SRC := tb/top/tb_top.cpp tb/top/top_env.h tb/top/top_checker.h tb/top/ref_model.h \
  tb/top/ahb_slave.h tb/coverage_dump.h
GLS_CORES ?= 2
# Not $(MAKE), so that make -n prints the flow command instead of running it.
GLS_FLOW_MAKE ?= make
# The netlist is synthesized at zdma_top's defaults: the benches take them from the RTL, and the
# width of frozen_state from the netlist.
gls_default = $(shell sed -n 's/^ *parameter $(1) *= *\([0-9]*\).*/\1/p' rtl/zdma_top.v)
gls_frozen_w = $$(( $$(sed -n 's/^ *output \[\([0-9]*\):0\] frozen_state;/\1/p' $(GLS_NETLIST)) + 1 ))

# Cell models: functional views, unit delay on the flops in Icarus (no delay in Verilator).
GLS_IVL_FLAGS = -g2005 -DFUNCTIONAL -DUNIT_DELAY=\#1 -Irtl
# Verilator: the tb/top build without the bound checkers (they bind to RTL internals), random
# initial state, warnings fatal. The kit's files carry `timescale and the netlist does not, so the
# netlist gets the kit's. tb/gls/waivers.vlt holds the lint waivers, each with its reason: the tie
# cell's unused output (PINMISSING) and the port abort (SYMRSVDWORD), nothing in the cell models.
# Verilator evaluates the kit's flop tables with blocking updates (a flop fed by a flop takes the
# new value on the same edge): tb/gls/zdma_gls_udp_dff_p.v stands in for the one the netlist's
# flops use, and BLKSEQ, made a warning and so fatal, stops the build if the netlist ever uses a
# cell built on another of the kit's flop tables.
GLS_VL_FLAGS = --cc --exe --build -j $(GLS_CORES) --x-initial unique --x-assign unique \
  -Wwarn-BLKSEQ -DFUNCTIONAL -DUNIT_DELAY= --timescale 1ns/1ps -CFLAGS "-O1 -std=c++17"

.PHONY: gls gls-tools
gls-tools:
	@test -n "$$FLOW_HOME" && test -f "$$FLOW_HOME/Makefile" || \
	  { echo "gls: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@test -n "$$PDK_ROOT" && test -f "$(GLS_CELLS_DIR)/sky130_fd_sc_hd.v" || \
	  { echo "gls: PDK_ROOT does not hold the sky130_fd_sc_hd cell models"; exit 1; }
	@for tool in iverilog vvp $(VERILATOR) sed; do \
	  command -v $$tool >/dev/null || { echo "gls: $$tool not on PATH"; exit 1; }; \
	done

# The flow's synthesis step, started afresh; its netlist is the input of floorplanning.
$(GLS_NETLIST): $(GLS_RTL) flow/common.mk flow/zdma_top/config.mk flow/zdma_top/constraint.sdc \
  | gls-tools
	rm -rf $(GLS_FLOW_DIR) $@
	mkdir -p $(GLS_FLOW_DIR)
	start=$$(date +%s); \
	$(GLS_FLOW_MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/flow/zdma_top/config.mk WORK_HOME=$(abspath $(GLS_FLOW_DIR)) \
	  NUM_CORES=$(GLS_CORES) synth >$(GLS_FLOW_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(GLS_FLOW_DIR)/flow.log; \
	    echo "gls: synthesis failed, see $(GLS_FLOW_DIR)/flow.log"; exit 1; }; \
	echo $$(( $$(date +%s) - start )) >$(GLS_DIR)/synth.seconds
	cp $(GLS_FLOW_DIR)/results/sky130hd/zdma_top/base/1_2_yosys.v $@

# Icarus reset bench; a port width mismatch (padding) is an error.
$(GLS_DIR)/reset.vvp: $(GLS_NETLIST) tb/gls/zdma_gls_reset_tb.v rtl/zdma_defs.vh | gls-tools
	iverilog $(GLS_IVL_FLAGS) -s zdma_gls_reset_tb -o $@ \
	  -Pzdma_gls_reset_tb.NREQ=$(call gls_default,NREQ) \
	  -Pzdma_gls_reset_tb.HDATA_W=$(call gls_default,HDATA_W) \
	  -Pzdma_gls_reset_tb.COUNT_W=$(call gls_default,COUNT_W) \
	  -Pzdma_gls_reset_tb.FROZEN_W=$(gls_frozen_w) \
	  tb/gls/zdma_gls_reset_tb.v $(GLS_NETLIST) $(GLS_CELLS) >$(GLS_DIR)/reset-build.log 2>&1 || \
	  { cat $(GLS_DIR)/reset-build.log; rm -f $@; exit 1; }
	@if grep -qi warning $(GLS_DIR)/reset-build.log; then \
	  cat $(GLS_DIR)/reset-build.log; rm -f $@; exit 1; fi

$(GLS_DIR)/vl/Vzdma_top: $(GLS_NETLIST) $(GLS_TOP_SRC) tb/gls/zdma_gls_udp_dff_p.v \
  tb/gls/waivers.vlt | gls-tools
	rm -rf $(GLS_DIR)/vl
	$(VERILATOR) $(GLS_VL_FLAGS) --top-module zdma_top \
	  -CFLAGS "-DZDMA_TB_NREQ=$(call gls_default,NREQ) -DZDMA_TB_GATE_DIV=$(call gls_default,GATE_DIV)" \
	  -CFLAGS "-DZDMA_TB_HDATA_W=$(call gls_default,HDATA_W) -DZDMA_TB_BURST_MAX=$(call gls_default,BURST_MAX)" \
	  -CFLAGS "-DZDMA_TB_COUNT_W=$(call gls_default,COUNT_W) -DZDMA_TB_GATE_LEVEL=1" \
	  -Mdir $(GLS_DIR)/vl -o Vzdma_top tb/gls/waivers.vlt $(GLS_NETLIST) \
	  tb/gls/zdma_gls_udp_dff_p.v $(GLS_CELLS) tb/top/tb_top.cpp \
	  >$(GLS_DIR)/vl.log 2>&1 || (tail -n 40 $(GLS_DIR)/vl.log; exit 1)

# The reset bench, then every default-configuration test of tb/top's list run on the netlist,
# renamed gls_top_*. tb/run-tests runs as many tests at once as nproc says, which OMP_NUM_THREADS
# bounds.
$(GLS_DIR)/gls.list: tests/cases/top.list tb/gls/rules.mk
	@mkdir -p $(GLS_DIR)
	echo 'gls_reset_x vvp -n $$BUILD/gls/reset.vvp' >$@
	grep '^top_[^ ]* $$BUILD/tb-top/def/Vzdma_top ' tests/cases/top.list | \
	  sed -e 's#$$BUILD/tb-top/def/#$$BUILD/gls/vl/#' -e 's/^top_/gls_top_/' \
	    -e 's/+name=top_/+name=gls_top_/' >>$@
	@test $$(wc -l <$@) -gt 1 || { echo "gls: no default-configuration test in tests/cases/top.list"; \
	  exit 1; }

gls: $(GLS_DIR)/reset.vvp $(GLS_DIR)/vl/Vzdma_top $(GLS_DIR)/gls.list | gls-tools
	@echo "gls: netlist of $$(sed -n 's/^ *\([0-9]*\) *[0-9.E+]* *cells$$/\1/p' \
	  $(GLS_FLOW_DIR)/reports/sky130hd/zdma_top/base/synth_stat.txt) cells," \
	  "synthesized in $$(cat $(GLS_DIR)/synth.seconds) s"
	OMP_NUM_THREADS=$(GLS_CORES) BUILD=$(BUILD) tb/run-tests $(GLS_DIR)/test $(GLS_DIR)/gls.list
