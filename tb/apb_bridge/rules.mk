# tb/apb_bridge: unit tests of the AHB-Lite to APB4 bridge against its reference models, with the
# bound checker, at NAPB 1, 4 and 16 with the default map, and at NAPB 4 with the formal bench's
# map1 (overlapping regions, a region off the word grid, one past 2^32 and one ending at it).
TB_APB_DIR := $(BUILD)/tb/apb_bridge
TB_APB_DEPS := rtl/zdma_apb_bridge.v rtl/zdma_apb_bridge.f rtl/zdma_defs.vh \
  sva/zdma_apb_bridge_chk.sv tb/apb_bridge/tb_apb_bridge.cpp tb/apb_bridge/bridge_model.h \
  tb/apb_bridge/apb_slave.h tb/coverage_dump.h tb/apb_bridge/rules.mk

TB_APB_MAP1 := -GAPB_BASE="128'h80000000_ffffff00_40001000_40000002" \
  -GAPB_SIZE="128'h80000000_00001000_00002000_00001ffe" -CFLAGS -DTB_MAP1

# $(1) build name, $(2) NAPB, $(3) map options
define TB_APB_CONFIG
$(TB_APB_DIR)/$(1)/Vzdma_apb_bridge: $(TB_APB_DEPS)
	@mkdir -p $(TB_APB_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_apb_bridge -GNAPB=$(2) -CFLAGS "-DTB_NAPB=$(2)" $(3) \
	  --Mdir $(TB_APB_DIR)/$(1) -o Vzdma_apb_bridge -f rtl/zdma_apb_bridge.f \
	  sva/zdma_apb_bridge_chk.sv tb/apb_bridge/tb_apb_bridge.cpp >$(TB_APB_DIR)/$(1).log 2>&1 || \
	  (tail -n 40 $(TB_APB_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_APB_DIR)/$(1)/Vzdma_apb_bridge
TB_APB_BINS += $(TB_APB_DIR)/$(1)/Vzdma_apb_bridge
endef

TB_APB_BINS :=
$(eval $(call TB_APB_CONFIG,n1,1))
$(eval $(call TB_APB_CONFIG,n4,4))
$(eval $(call TB_APB_CONFIG,n16,16))
$(eval $(call TB_APB_CONFIG,n4_map1,4,$(TB_APB_MAP1)))

.PHONY: tb-apb-bridge
tb-apb-bridge: $(TB_APB_BINS)
