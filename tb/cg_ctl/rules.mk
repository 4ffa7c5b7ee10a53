# tb/cg_ctl: unit tests of the clock-gating controller against its reference model, with the
# bound checker, at DIV 1, 2, 3 and 8; and the system test, the controller driving zdma_top's
# cg_en in a test wrapper, with every bound checker of sva/ that binds there.
TB_CG_DIR := $(BUILD)/tb/cg_ctl
TB_CG_DEPS := rtl/zdma_cg_ctl.f rtl/zdma_cg_ctl.v rtl/zdma_clock_gate.v sva/zdma_cg_ctl_chk.sv \
  tb/cg_ctl/zdma_cg_ctl_domain.v tb/cg_ctl/tb_cg_ctl.cpp tb/cg_ctl/cg_model.h tb/cg_ctl/rules.mk

# $(1) build name, $(2) DIV, $(3) IDLE_CYC, $(4) NACT, $(5) NWAKE. The top is the test wrapper
# with a register of the gated domain. Public registers: the test compares the phase and idle
# counters and injects the unused mode code.
define TB_CG_CONFIG
$(TB_CG_DIR)/$(1)/Vzdma_cg_ctl_domain: $(TB_CG_DEPS)
	@mkdir -p $(TB_CG_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --public-flat-rw --top-module zdma_cg_ctl_domain -GDIV=$(2) \
	  -GIDLE_CYC=$(3) -GNACT=$(4) -GNWAKE=$(5) \
	  -CFLAGS "-DTB_DIV=$(2) -DTB_IDLE_CYC=$(3) -DTB_NACT=$(4) -DTB_NWAKE=$(5)" \
	  --Mdir $(TB_CG_DIR)/$(1) -o Vzdma_cg_ctl_domain -f rtl/zdma_cg_ctl.f sva/zdma_cg_ctl_chk.sv \
	  tb/cg_ctl/zdma_cg_ctl_domain.v tb/cg_ctl/tb_cg_ctl.cpp >$(TB_CG_DIR)/$(1).log 2>&1 || \
	  (tail -n 40 $(TB_CG_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_CG_DIR)/$(1)/Vzdma_cg_ctl_domain
TB_CG_BINS += $(TB_CG_DIR)/$(1)/Vzdma_cg_ctl_domain
endef

TB_CG_BINS :=
$(eval $(call TB_CG_CONFIG,d1_i16,1,16,1,4))
$(eval $(call TB_CG_CONFIG,d2_i16,2,16,1,4))
$(eval $(call TB_CG_CONFIG,d3_i3,3,3,2,3))
$(eval $(call TB_CG_CONFIG,d8_i1,8,1,16,16))
$(eval $(call TB_CG_CONFIG,d8_i16,8,16,3,1))

# The system test: NREQ 4 and the top's defaults but GATE_DIV, which equals the controller's DIV.
TB_CG_SYS_DEPS := tb/cg_ctl/zdma_top_cg_sys.v tb/cg_ctl/tb_cg_sys.cpp tb/cg_ctl/cg_model.h \
  tb/top/ahb_slave.h tb/top/ref_model.h tb/top/top_checker.h rtl/zdma_top.f rtl/zdma_defs.vh \
  $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_top.f) rtl/zdma_cg_ctl.v rtl/zdma_clock_gate.v \
  sva/zdma_cg_ctl_chk.sv $(TB_TOP_SVA) tb/cg_ctl/rules.mk

# $(1) build name, $(2) DIV, $(3) IDLE_CYC, $(4) ACT_BUSY
define TB_CG_SYS_CONFIG
$(TB_CG_DIR)/$(1)/Vzdma_top_cg_sys: $(TB_CG_SYS_DEPS)
	@mkdir -p $(TB_CG_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_top_cg_sys -GGATE_DIV=$(2) -GIDLE_CYC=$(3) \
	  -GACT_BUSY=$(4) -CFLAGS "-DTB_DIV=$(2) -DTB_IDLE_CYC=$(3) -DTB_ACT_BUSY=$(4)" \
	  --Mdir $(TB_CG_DIR)/$(1) -o Vzdma_top_cg_sys -f rtl/zdma_top.f rtl/zdma_cg_ctl.v \
	  rtl/zdma_clock_gate.v $(TB_TOP_SVA) sva/zdma_cg_ctl_chk.sv tb/cg_ctl/zdma_top_cg_sys.v \
	  tb/cg_ctl/tb_cg_sys.cpp >$(TB_CG_DIR)/$(1).log 2>&1 || (tail -n 40 $(TB_CG_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_CG_DIR)/$(1)/Vzdma_top_cg_sys
TB_CG_BINS += $(TB_CG_DIR)/$(1)/Vzdma_top_cg_sys
endef

$(eval $(call TB_CG_SYS_CONFIG,sys_d2_busy,2,4,1))
$(eval $(call TB_CG_SYS_CONFIG,sys_d2_wake,2,4,0))
$(eval $(call TB_CG_SYS_CONFIG,sys_d3_wake,3,1,0))
$(eval $(call TB_CG_SYS_CONFIG,sys_d8_busy,8,2,1))
