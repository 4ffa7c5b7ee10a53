# tb/ahb_timeout: unit tests of the timeout block against its reference model, with the bound
# checker, at TIMEOUT_CYC 4, 16 and the default 256 and HDATA_W 32 and 64; and the system test,
# the block between zdma_top and the AHB slave model.
TB_TMO_DIR := $(BUILD)/tb/ahb_timeout
TB_TMO_DEPS := rtl/zdma_ahb_timeout.v rtl/zdma_defs.vh sva/zdma_ahb_timeout_chk.sv \
  tb/ahb_timeout/tb_timeout.cpp tb/ahb_timeout/timeout_model.h tb/ahb_timeout/hang_slave.h \
  tb/top/ahb_slave.h tb/ahb_timeout/rules.mk

# $(1) build name, $(2) HDATA_W, $(3) TIMEOUT_CYC
define TB_TMO_CONFIG
$(TB_TMO_DIR)/$(1)/Vzdma_ahb_timeout: $(TB_TMO_DEPS)
	@mkdir -p $(TB_TMO_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_ahb_timeout -GHDATA_W=$(2) -GTIMEOUT_CYC=$(3) \
	  -CFLAGS "-DTB_HDATA_W=$(2) -DTB_TIMEOUT_CYC=$(3)" --Mdir $(TB_TMO_DIR)/$(1) \
	  -o Vzdma_ahb_timeout -f rtl/zdma_ahb_timeout.f sva/zdma_ahb_timeout_chk.sv \
	  tb/ahb_timeout/tb_timeout.cpp >$(TB_TMO_DIR)/$(1).log 2>&1 || \
	  (tail -n 40 $(TB_TMO_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_TMO_DIR)/$(1)/Vzdma_ahb_timeout
TB_TMO_BINS += $(TB_TMO_DIR)/$(1)/Vzdma_ahb_timeout
endef

TB_TMO_BINS :=
$(eval $(call TB_TMO_CONFIG,t4_w32,32,4))
$(eval $(call TB_TMO_CONFIG,t16_w32,32,16))
$(eval $(call TB_TMO_CONFIG,t256_w32,32,256))
$(eval $(call TB_TMO_CONFIG,t4_w64,64,4))
$(eval $(call TB_TMO_CONFIG,t256_w64,64,256))

# The system test at NREQ 4 and the top's defaults, TIMEOUT_CYC 16 and 256.
TB_TMO_SYS_DEPS := tb/ahb_timeout/zdma_top_timeout_sys.v tb/ahb_timeout/tb_timeout_sys.cpp \
  tb/top/ahb_slave.h tb/top/ref_model.h rtl/zdma_top.f rtl/zdma_defs.vh rtl/zdma_ahb_timeout.v \
  sva/zdma_ahb_timeout_chk.sv $(TB_TOP_SVA) $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_top.f) \
  tb/ahb_timeout/rules.mk

# $(1) build name, $(2) HDATA_W, $(3) TIMEOUT_CYC
define TB_TMO_SYS_CONFIG
$(TB_TMO_DIR)/$(1)/Vzdma_top_timeout_sys: $(TB_TMO_SYS_DEPS)
	@mkdir -p $(TB_TMO_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_top_timeout_sys -GHDATA_W=$(2) \
	  -GTIMEOUT_CYC=$(3) -CFLAGS "-DTB_HDATA_W=$(2) -DTB_TIMEOUT_CYC=$(3)" \
	  --Mdir $(TB_TMO_DIR)/$(1) -o Vzdma_top_timeout_sys -f rtl/zdma_top.f rtl/zdma_ahb_timeout.v \
	  $(TB_TOP_SVA) sva/zdma_ahb_timeout_chk.sv tb/ahb_timeout/zdma_top_timeout_sys.v \
	  tb/ahb_timeout/tb_timeout_sys.cpp >$(TB_TMO_DIR)/$(1).log 2>&1 || \
	  (tail -n 40 $(TB_TMO_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_TMO_DIR)/$(1)/Vzdma_top_timeout_sys
TB_TMO_BINS += $(TB_TMO_DIR)/$(1)/Vzdma_top_timeout_sys
endef

$(eval $(call TB_TMO_SYS_CONFIG,sys_t16_w32,32,16))
$(eval $(call TB_TMO_SYS_CONFIG,sys_t256_w32,32,256))
$(eval $(call TB_TMO_SYS_CONFIG,sys_t16_w64,64,16))
