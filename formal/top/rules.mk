# formal/top build rules: the subsystem bench, zdma_top with an AHB-Lite slave environment.
FORMAL_TARGETS += formal-top
FORMAL_JOBS ?= 2
# Longest tasks first, so that the two job slots end together.
FORMAL_TOP_TASKS := prv_n2_w32_d8 prv_n2_w64_d8 prv_n4_w32_d8 prv_n4_w32_d2 prv_n4_w32_d1 \
  prv_n4_w64_d8 prv_n4_w64_d2 prv_n4_w64_d1 prv_n2_w32_d1 prv_n2_w32_d2 prv_n2_w64_d1 \
  prv_n2_w64_d2 cov_n4_w32_d2 cov_n2_w32_d2 prv_n1_w32_d1 prv_n1_w32_d2 prv_n1_w32_d8 \
  prv_n1_w64_d1 prv_n1_w64_d2 prv_n1_w64_d8 prv_n16_w32_d1 prv_n16_w32_d2 prv_n16_w32_d8 \
  prv_n16_w64_d1 prv_n16_w64_d2 prv_n16_w64_d8 cov_n1_w32_d2 cov_n16_w32_d8
.PHONY: formal-top
formal-top:
	python3 formal/chan/run_sby.py formal-top formal/top/top.sby $(BUILD)/formal-top \
	  $(FORMAL_JOBS) 900 $(FORMAL_TOP_TASKS)

# CI's subset: the no-stuck, one-owner, hang and mux proofs at NREQ 1 (every checker) and NREQ 16
# (top and pair checkers) at every HDATA_W and GATE_DIV, and the covers there; NREQ 2 and 4 take
# minutes a task and run in make formal.
FORMAL_TOP_CI_TASKS := prv_n1_w32_d1 prv_n1_w32_d2 prv_n1_w32_d8 prv_n1_w64_d1 prv_n1_w64_d2 \
  prv_n1_w64_d8 prv_n16_w32_d1 prv_n16_w32_d2 prv_n16_w32_d8 prv_n16_w64_d1 prv_n16_w64_d2 \
  prv_n16_w64_d8 cov_n1_w32_d2 cov_n16_w32_d8
FORMAL_CI_TARGETS += formal-top-ci
.PHONY: formal-top-ci
formal-top-ci:
	python3 formal/chan/run_sby.py formal-top-ci formal/top/top.sby $(BUILD)/formal-top-ci \
	  $(FORMAL_JOBS) 900 $(FORMAL_TOP_CI_TASKS)
