# tb/top build rules: the top-level C++ tests, one Verilator build of zdma_top per configuration.
TB_TOP_BUILD := $(BUILD)/tb-top
TB_TOP_CPP := tb/top/tb_top.cpp
TB_TOP_HDRS := tb/top/top_env.h tb/top/top_checker.h tb/top/ref_model.h tb/top/ahb_slave.h
TB_TOP_RTL := rtl/zdma_top.f rtl/zdma_defs.vh \
  $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_top.f)
# Bound checkers that carry their own bind statement.
TB_TOP_SVA := sva/zdma_arb_chk.sv sva/zdma_req_hs_chk.sv sva/zdma_hang_mon_chk.sv \
  sva/zdma_chan_chk.sv sva/zdma_top_chk.sv sva/zdma_pair_chk.sv sva/zdma_top_pair_bind.sv

# $(1) build name, $(2) NREQ, $(3) GATE_DIV, $(4) HDATA_W, $(5) BURST_MAX
define TB_TOP_CONFIG
$(TB_TOP_BUILD)/$(1)/Vzdma_top: $(TB_TOP_CPP) $(TB_TOP_HDRS) $(TB_TOP_RTL) $(TB_TOP_SVA) \
  tb/top/rules.mk
	@mkdir -p $(TB_TOP_BUILD)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_top \
	  -GNREQ=$(2) -GGATE_DIV=$(3) -GHDATA_W=$(4) -GBURST_MAX=$(5) \
	  -CFLAGS "-DZDMA_TB_NREQ=$(2) -DZDMA_TB_GATE_DIV=$(3)" \
	  -CFLAGS "-DZDMA_TB_HDATA_W=$(4) -DZDMA_TB_BURST_MAX=$(5)" \
	  -Mdir $(TB_TOP_BUILD)/$(1) -o Vzdma_top -f rtl/zdma_top.f $(TB_TOP_SVA) $(TB_TOP_CPP) \
	  > $(TB_TOP_BUILD)/$(1).log 2>&1 || (tail -n 40 $(TB_TOP_BUILD)/$(1).log; exit 1)
TEST_BINS += $(TB_TOP_BUILD)/$(1)/Vzdma_top
TB_TOP_BINS += $(TB_TOP_BUILD)/$(1)/Vzdma_top
endef

TB_TOP_BINS :=
$(eval $(call TB_TOP_CONFIG,def,4,2,32,16))
$(eval $(call TB_TOP_CONFIG,n16g8,16,8,32,16))
$(eval $(call TB_TOP_CONFIG,w64,4,2,64,16))
$(eval $(call TB_TOP_CONFIG,n1,1,2,32,16))
$(eval $(call TB_TOP_CONFIG,g1,4,1,32,16))

.PHONY: test-top
test-top:
	$(MAKE) -j$(JOBS) $(TB_TOP_BINS)
	BUILD=$(BUILD) tb/run-tests $(BUILD)/test-top tests/cases/top.list
