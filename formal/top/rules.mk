# formal/top build rules: the subsystem bench, zdma_top with an AHB-Lite slave environment.
FORMAL_TARGETS += formal-top
FORMAL_JOBS ?= 2
FORMAL_TOP_TASKS := prv_n2_w32_d1 prv_n2_w32_d2 prv_n2_w32_d8 prv_n2_w64_d1 prv_n2_w64_d2 \
  prv_n2_w64_d8 prv_n4_w32_d2 prv_n16_w32_d1 prv_n16_w32_d2 prv_n16_w32_d8 \
  prv_n16_w64_d1 prv_n16_w64_d2 prv_n16_w64_d8 cov_n2_w32_d2 cov_n16_w32_d8
.PHONY: formal-top
formal-top:
	python3 formal/chan/run_sby.py formal-top formal/top/top.sby $(BUILD)/formal-chan/top \
	  $(FORMAL_JOBS) 900 $(FORMAL_TOP_TASKS)
