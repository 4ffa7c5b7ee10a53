# tb/trace: unit tests of the trace buffer against its reference model, with the bound checker, at
# the default parameters and a small corner; and the system test on zdma_top with the planted
# requester (a deliberate test bug, copied by tb/planted/rules.mk).
TB_TRACE_DIR := $(BUILD)/tb/trace
TB_TRACE_DEPS := rtl/zdma_trace.v rtl/zdma_trace_ram.v rtl/zdma_trace.f sva/zdma_trace_chk.sv \
  tb/trace/tb_trace.cpp tb/trace/trace_model.h tb/trace/apb_master.h tb/coverage_dump.h \
  tb/trace/rules.mk

# $(1) build name, $(2) WIDTH, $(3) DEPTH, $(4) DELTA_W
define TB_TRACE_CONFIG
$(TB_TRACE_DIR)/$(1)/Vzdma_trace: $(TB_TRACE_DEPS)
	@mkdir -p $(TB_TRACE_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_trace -GWIDTH=$(2) -GDEPTH=$(3) -GDELTA_W=$(4) \
	  -CFLAGS "-DTB_WIDTH=$(2) -DTB_DEPTH=$(3) -DTB_DELTA_W=$(4)" --Mdir $(TB_TRACE_DIR)/$(1) \
	  -o Vzdma_trace -f rtl/zdma_trace.f sva/zdma_trace_chk.sv tb/trace/tb_trace.cpp \
	  >$(TB_TRACE_DIR)/$(1).log 2>&1 || (tail -n 40 $(TB_TRACE_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_TRACE_DIR)/$(1)/Vzdma_trace
TB_TRACE_BINS += $(TB_TRACE_DIR)/$(1)/Vzdma_trace
endef

TB_TRACE_BINS :=
$(eval $(call TB_TRACE_CONFIG,w32d64,32,64,16))
$(eval $(call TB_TRACE_CONFIG,w8d16,8,16,4))

# System test: the planted copy of the requester from tb/planted/rules.mk, in zdma_top, watched by
# the trace buffer through the test wrapper.
TB_TRACE_SYS_DEPS := tb/trace/zdma_trace_sys.v tb/trace/trace_sys_tb.cpp tb/trace/trace_model.h \
  tb/trace/apb_master.h rtl/zdma_trace.v rtl/zdma_trace_ram.v sva/zdma_trace_chk.sv \
  sva/zdma_hang_mon_chk.sv tb/coverage_dump.h tb/trace/rules.mk rtl/zdma_defs.vh \
  $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_top.f)
$(TB_TRACE_DIR)/sys_planted/Vzdma_trace_sys: $(TB_TRACE_SYS_DEPS) $(PLANTED_DIR)/zdma_req_hs.v \
  $(PLANTED_DIR)/zdma_top_planted.f
	@mkdir -p $(TB_TRACE_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_trace_sys --Mdir $(@D) -o Vzdma_trace_sys \
	  -f $(PLANTED_DIR)/zdma_top_planted.f rtl/zdma_trace_ram.v rtl/zdma_trace.v \
	  sva/zdma_hang_mon_chk.sv sva/zdma_trace_chk.sv tb/trace/zdma_trace_sys.v \
	  tb/trace/trace_sys_tb.cpp >$(@D).log 2>&1 || (tail -n 40 $(@D).log; exit 1)
TEST_BINS += $(TB_TRACE_DIR)/sys_planted/Vzdma_trace_sys
TB_TRACE_BINS += $(TB_TRACE_DIR)/sys_planted/Vzdma_trace_sys

.PHONY: tb-trace
tb-trace: $(TB_TRACE_BINS)

# System test with the bridge: zdma_apb_bridge at its defaults with the trace buffer at its
# defaults on its first APB slave and stubs on the others, both checkers bound, through the test
# wrapper.
TB_TRACE_BRIDGE_DEPS := tb/trace/zdma_trace_bridge_sys.v tb/trace/trace_bridge_tb.cpp \
  tb/trace/trace_model.h tb/apb_bridge/bridge_model.h rtl/zdma_apb_bridge.v rtl/zdma_apb_bridge.f \
  rtl/zdma_defs.vh rtl/zdma_trace.v rtl/zdma_trace_ram.v rtl/zdma_trace.f \
  sva/zdma_apb_bridge_chk.sv sva/zdma_trace_chk.sv tb/coverage_dump.h tb/trace/rules.mk
$(TB_TRACE_DIR)/bridge/Vzdma_trace_bridge_sys: $(TB_TRACE_BRIDGE_DEPS)
	@mkdir -p $(TB_TRACE_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_trace_bridge_sys --Mdir $(@D) \
	  -o Vzdma_trace_bridge_sys -f rtl/zdma_apb_bridge.f -f rtl/zdma_trace.f \
	  sva/zdma_apb_bridge_chk.sv sva/zdma_trace_chk.sv tb/trace/zdma_trace_bridge_sys.v \
	  tb/trace/trace_bridge_tb.cpp >$(@D).log 2>&1 || (tail -n 40 $(@D).log; exit 1)
TEST_BINS += $(TB_TRACE_DIR)/bridge/Vzdma_trace_bridge_sys
TB_TRACE_BINS += $(TB_TRACE_DIR)/bridge/Vzdma_trace_bridge_sys
