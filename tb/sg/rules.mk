# tb/sg: unit tests of the scatter-gather fetcher with its channel on one arbiter at NREQ 2 and one
# master multiplexer, against the walk reference model, with the bound checkers, one Verilator build
# per configuration of HDATA_W, BURST_MAX, GATE_DIV and COMPLETED_W.
TB_SG_DIR := $(BUILD)/tb/sg
TB_SG_RTL := $(sort $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_chan.f rtl/zdma_arb.f \
  rtl/zdma_sg.f)) rtl/zdma_ahb_mux.v
# Checkers that carry their own bind statement, then the two the wrapper instantiates.
TB_SG_SVA := sva/zdma_sg_chk.sv sva/zdma_req_hs_chk.sv sva/zdma_arb_chk.sv sva/zdma_pair_chk.sv \
  sva/zdma_chan_chk.sv
TB_SG_DEPS := rtl/zdma_sg.f rtl/zdma_chan.f rtl/zdma_arb.f rtl/zdma_defs.vh rtl/zdma_sg_defs.vh \
  $(TB_SG_RTL) $(TB_SG_SVA) tb/sg/zdma_sg_tb.v tb/sg/tb_sg.cpp tb/sg/sg_model.h \
  tb/top/ahb_slave.h tb/top/ref_model.h tb/sg/rules.mk

# $(1) build name, $(2) HDATA_W, $(3) BURST_MAX, $(4) GATE_DIV, $(5) COMPLETED_W
define TB_SG_CONFIG
$(TB_SG_DIR)/$(1)/Vzdma_sg_tb: $(TB_SG_DEPS)
	@mkdir -p $(TB_SG_DIR)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_sg_tb -GHDATA_W=$(2) -GBURST_MAX=$(3) \
	  -GGATE_DIV=$(4) -GCOMPLETED_W=$(5) \
	  -CFLAGS "-DTB_HDATA_W=$(2) -DTB_BURST_MAX=$(3) -DTB_GATE_DIV=$(4) -DTB_COMPLETED_W=$(5)" \
	  --Mdir $(TB_SG_DIR)/$(1) -o Vzdma_sg_tb $(TB_SG_RTL) $(TB_SG_SVA) tb/sg/zdma_sg_tb.v \
	  tb/sg/tb_sg.cpp >$(TB_SG_DIR)/$(1).log 2>&1 || (tail -n 40 $(TB_SG_DIR)/$(1).log; exit 1)
TEST_BINS += $(TB_SG_DIR)/$(1)/Vzdma_sg_tb
TB_SG_BINS += $(TB_SG_DIR)/$(1)/Vzdma_sg_tb
endef

TB_SG_BINS :=
$(eval $(call TB_SG_CONFIG,w32_b16_g2,32,16,2,16))
$(eval $(call TB_SG_CONFIG,w64_b16_g2,64,16,2,16))
$(eval $(call TB_SG_CONFIG,w32_b4_g1_c2,32,4,1,2))
$(eval $(call TB_SG_CONFIG,w64_b4_g1_c1,64,4,1,1))
$(eval $(call TB_SG_CONFIG,w32_b1_g8,32,1,8,16))

.PHONY: test-sg
test-sg:
	$(MAKE) -j$(JOBS) $(TB_SG_BINS)
	BUILD=$(BUILD) tb/run-tests $(BUILD)/test-sg tests/cases/sg.list
