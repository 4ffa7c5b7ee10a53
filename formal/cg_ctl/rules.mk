# formal/cg_ctl: the clock-gating controller's bench, one sby run per task. formal/cg_ctl/report.py
# lists every property of every run; a missing log, an unreached cover, a label proven or reached
# nowhere, or anything but a proof fails.
FORMAL_CG_TASKS := prove_d1_i1_pdr prove_d1_i3_pdr prove_d1_i16_pdr prove_d2_i1_pdr prove_d2_i3_pdr \
  prove_d2_i16_pdr prove_d3_i1_pdr prove_d3_i3_pdr prove_d3_i16_pdr prove_d8_i1_pdr \
  prove_d8_i3_pdr prove_d8_i16_pdr prove_d1_i3_kind prove_d2_i3_kind prove_d3_i3_kind \
  prove_d8_i3_kind prove_d2_i16_kind cover_d1_i1 cover_d1_i3 cover_d1_i16 cover_d2_i1 \
  cover_d2_i3 cover_d2_i16 cover_d3_i1 cover_d3_i3 cover_d3_i16 cover_d8_i1 cover_d8_i3 \
  cover_d8_i16 prove_mc_d1_i1_pdr prove_mc_d2_i3_pdr prove_mc_d8_i3_pdr cover_mc_d2_i3 \
  prove_gate_pdr cover_gate
FORMAL_CG_DIR := $(BUILD)/formal/cg_ctl
FORMAL_CG_SOURCES := sva/zdma_cg_ctl_chk.sv,formal/cg_ctl/zdma_cg_ctl_fv.sv,formal/cg_ctl/zdma_clock_gate_fv.sv
# An output that is a decode of a register: Yosys reduces its assertion to constant true.
FORMAL_CG_FOLDED := a_running

.PHONY: formal-cg-ctl
FORMAL_TARGETS += formal-cg-ctl
FORMAL_CI_TARGETS += formal-cg-ctl

formal-cg-ctl:
	rm -rf $(FORMAL_CG_DIR) && mkdir -p $(FORMAL_CG_DIR)
	printf '%s\n' $(FORMAL_CG_TASKS) | xargs -P $(JOBS) -I{} sh -c 'timeout 900 sby \
	  -d $(FORMAL_CG_DIR)/{} formal/cg_ctl/cg_ctl.sby {} >$(FORMAL_CG_DIR)/{}.log 2>&1' || true
	formal/cg_ctl/report.py $(FORMAL_CG_DIR) $(FORMAL_CG_SOURCES) $(FORMAL_CG_FOLDED) \
	  $(FORMAL_CG_TASKS) \
	  | tee $(FORMAL_CG_DIR)/report.txt; exit $${PIPESTATUS[0]}
