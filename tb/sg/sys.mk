# tb/sg: the system test of the scatter-gather fetcher: zdma_sg and its channel beside two plain
# channels on one zdma_arb (NREQ 4) and one zdma_ahb_mux, in a test wrapper, with the bound
# checkers, one Verilator build per configuration of HDATA_W, GATE_DIV and COMPLETED_W.
TB_SG_SYS_DIR := $(BUILD)/tb/sg_sys
# The unit tests' sources and checkers (tb/sg/rules.mk, read first): the same RTL, and the same
# checkers, the pair and channel checkers instantiated by this wrapper too.
TB_SG_SYS_RTL := $(TB_SG_RTL)
TB_SG_SYS_SVA := $(TB_SG_SVA)
TB_SG_SYS_DEPS := rtl/zdma_sg.f rtl/zdma_chan.f rtl/zdma_arb.f rtl/zdma_defs.vh \
  rtl/zdma_sg_defs.vh $(TB_SG_SYS_RTL) $(TB_SG_SYS_SVA) tb/sg/zdma_sg_sys.v tb/sg/tb_sg_sys.cpp \
  tb/sg/sys_model.h tb/top/ahb_slave.h tb/top/ref_model.h tb/sg/sys.mk

# $(1) build name, $(2) HDATA_W, $(3) GATE_DIV, $(4) COMPLETED_W
define TB_SG_SYS_CONFIG
$(TB_SG_SYS_DIR)/$(1)/Vzdma_sg_sys: $(TB_SG_SYS_DEPS)
	@mkdir -p $(TB_SG_SYS_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_sg_sys -GHDATA_W=$(2) -GGATE_DIV=$(3) \
	  -GCOMPLETED_W=$(4) -CFLAGS "-DTB_HDATA_W=$(2) -DTB_GATE_DIV=$(3) -DTB_COMPLETED_W=$(4)" \
	  --Mdir $(TB_SG_SYS_DIR)/$(1) -o Vzdma_sg_sys $(TB_SG_SYS_RTL) $(TB_SG_SYS_SVA) \
	  tb/sg/zdma_sg_sys.v tb/sg/tb_sg_sys.cpp \
	  >$(TB_SG_SYS_DIR)/$(1).log 2>&1 || (tail -n 40 $(TB_SG_SYS_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_SG_SYS_DIR)/$(1)/Vzdma_sg_sys
TB_SG_SYS_BINS += $(TB_SG_SYS_DIR)/$(1)/Vzdma_sg_sys
endef

TB_SG_SYS_BINS :=
$(eval $(call TB_SG_SYS_CONFIG,w32_g1,32,1,16))
$(eval $(call TB_SG_SYS_CONFIG,w32_g2,32,2,16))
$(eval $(call TB_SG_SYS_CONFIG,w64_g2,64,2,16))
$(eval $(call TB_SG_SYS_CONFIG,w64_g8,64,8,16))
$(eval $(call TB_SG_SYS_CONFIG,w32_g8_c2,32,8,2))

.PHONY: test-sg-system
test-sg-system:
	$(MAKE) -j2 $(TB_SG_SYS_BINS)
	BUILD=$(BUILD) tb/run-tests $(BUILD)/test-sg-system tests/cases/sg_sys.list
