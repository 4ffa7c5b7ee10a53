# tb/hang: unit test of the hang monitor against its C++ model, with the bound checker, at the
# default HANG_CYC 64 (NREQ 4, the top's 50-bit state) and at HANG_CYC 3 (NREQ 16, a 158-bit state):
# STATE_W is the top's 9*NREQ+14.
HANG_TB_DIR := $(BUILD)/tb/hang
HANG_TB_SRCS := rtl/zdma_hang_mon.v sva/zdma_hang_mon_chk.sv tb/hang/hang_tb.cpp
HANG_TB_DEPS := $(HANG_TB_SRCS) rtl/zdma_defs.vh tb/hang/hang_model.h tb/hang/port_bits.h

# $(call hang_tb_build,dir,NREQ,STATE_W,HANG_CYC)
define hang_tb_build
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_hang_mon -GNREQ=$(2) -GSTATE_W=$(3) -GHANG_CYC=$(4) \
	  -CFLAGS "-DTB_NREQ=$(2) -DTB_STATE_W=$(3) -DTB_HANG_CYC=$(4)" --Mdir $(1) -o Vzdma_hang_mon \
	  $(HANG_TB_SRCS) >$(1).log 2>&1 || { cat $(1).log; exit 1; }
endef

$(HANG_TB_DIR)/h64/Vzdma_hang_mon: $(HANG_TB_DEPS)
	mkdir -p $(HANG_TB_DIR)
	$(call hang_tb_build,$(HANG_TB_DIR)/h64,4,50,64)

$(HANG_TB_DIR)/h3/Vzdma_hang_mon: $(HANG_TB_DEPS)
	mkdir -p $(HANG_TB_DIR)
	$(call hang_tb_build,$(HANG_TB_DIR)/h3,16,158,3)

TEST_BINS += $(HANG_TB_DIR)/h64/Vzdma_hang_mon $(HANG_TB_DIR)/h3/Vzdma_hang_mon

