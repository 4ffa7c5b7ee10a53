# formal/hang_mon: the hang monitor's bench, one sby run per task. formal/hang_mon/report.py lists
# every property of every run; a missing log, an unreached cover or anything but a proof fails.
FORMAL_HANG_TASKS := prove_h64_pdr prove_h64_kind cover_h64 prove_h3_pdr prove_h3_kind cover_h3 \
  prove_h1_pdr prove_h1_kind
FORMAL_HANG_DIR := $(BUILD)/formal/hang_mon

.PHONY: formal-hang
FORMAL_TARGETS += formal-hang
FORMAL_CI_TARGETS += formal-hang

formal-hang:
	rm -rf $(FORMAL_HANG_DIR) && mkdir -p $(FORMAL_HANG_DIR)
	printf '%s\n' $(FORMAL_HANG_TASKS) | xargs -P $(JOBS) -I{} sh -c 'timeout 600 sby \
	  -d $(FORMAL_HANG_DIR)/{} formal/hang_mon/hang_mon.sby {} >$(FORMAL_HANG_DIR)/{}.log 2>&1' || true
	formal/hang_mon/report.py $(FORMAL_HANG_DIR) sva/zdma_hang_mon_chk.sv $(FORMAL_HANG_TASKS) \
	  | tee $(FORMAL_HANG_DIR)/report.txt; exit $${PIPESTATUS[0]}
