# formal/chan build rules: the channel's bench, zdma_chan behind zdma_arb at NREQ 1.
FORMAL_TARGETS += formal-chan
FORMAL_JOBS ?= 2
FORMAL_CHAN_TASKS := prv_w32_d1 prv_w32_d2 prv_w32_d8 prv_w64_d1 prv_w64_d2 prv_w64_d8 \
  prv_w32_d2_b4 kin_w32_d1 kin_w32_d2 kin_w32_d8 kin_w64_d1 kin_w64_d2 kin_w64_d8 \
  cov_w32_d1 cov_w32_d2 cov_w32_d8 cov_w64_d1 cov_w64_d2 cov_w64_d8 cov_w32_d2_b4
.PHONY: formal-chan
formal-chan:
	python3 formal/chan/run_sby.py formal-chan formal/chan/chan.sby $(BUILD)/formal-chan/chan \
	  $(FORMAL_JOBS) 900 $(FORMAL_CHAN_TASKS)
