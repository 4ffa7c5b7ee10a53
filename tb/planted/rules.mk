# tb/planted: the top-level hang test. The planted zdma_req_hs.v is a deliberate test bug, made in
# the build folder from rtl/zdma_req_hs.v by the rule below (the abort exit of WAIT removed) and
# built into hang_top_planted and the trace buffer's trace_sys_planted only; hang_top_fixed runs
# the same stimulus on the product top.
PLANTED_DIR := $(BUILD)/tb/planted
PLANTED_ABORT_EXIT := else if (abort && !taken) state_next = `ZDMA_HS_IDLE;
PLANTED_DEPS := tb/planted/planted_tb.cpp tb/hang/hang_model.h tb/hang/port_bits.h \
  tb/top/ahb_slave.h rtl/zdma_defs.vh sva/zdma_hang_mon_chk.sv \
  $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/zdma_top.f)

# The copy stops if the product's abort exit is not exactly one line.
$(PLANTED_DIR)/zdma_req_hs.v: rtl/zdma_req_hs.v tb/planted/rules.mk
	mkdir -p $(@D)
	[ "$$(grep -cF '$(PLANTED_ABORT_EXIT)' $<)" = 1 ] || \
	  { echo "abort exit of WAIT not found once in $<"; exit 1; }
	{ echo '// zdma_req_hs, planted copy: a deliberate test bug, for hang_top_planted and trace_sys_planted only.'; \
	  echo '// Made from rtl/zdma_req_hs.v by tb/planted/rules.mk, the abort exit of WAIT removed:'; \
	  echo '// WAIT ignores abort, as in the unfixed module of Formal for Post-Silicon Debug, section'; \
	  echo '// "A Hypothesis, Then a Proof". The cancel still clears the pending bit: the requester hangs.'; \
	  grep -vF '$(PLANTED_ABORT_EXIT)' $< | sed '/^\/\//d'; } >$@

$(PLANTED_DIR)/zdma_top_planted.f: rtl/zdma_top.f
	mkdir -p $(@D)
	sed 's|^rtl/zdma_req_hs\.v$$|$(PLANTED_DIR)/zdma_req_hs.v|' $< >$@
	grep -qx '$(PLANTED_DIR)/zdma_req_hs.v' $@

# $(call planted_build,dir,file list,TB_PLANTED)
define planted_build
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_top -CFLAGS "-DTB_PLANTED=$(3)" --Mdir $(1) \
	  -o Vzdma_top -f $(2) sva/zdma_hang_mon_chk.sv tb/planted/planted_tb.cpp >$(1).log 2>&1 \
	  || { tail -n 40 $(1).log; exit 1; }
endef

$(PLANTED_DIR)/planted/Vzdma_top: $(PLANTED_DEPS) $(PLANTED_DIR)/zdma_req_hs.v \
  $(PLANTED_DIR)/zdma_top_planted.f
	$(call planted_build,$(PLANTED_DIR)/planted,$(PLANTED_DIR)/zdma_top_planted.f,1)

$(PLANTED_DIR)/fixed/Vzdma_top: $(PLANTED_DEPS) rtl/zdma_top.f
	mkdir -p $(PLANTED_DIR)
	$(call planted_build,$(PLANTED_DIR)/fixed,rtl/zdma_top.f,0)

TEST_BINS += $(PLANTED_DIR)/planted/Vzdma_top $(PLANTED_DIR)/fixed/Vzdma_top
