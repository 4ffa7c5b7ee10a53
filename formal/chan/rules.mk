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

# CI's subset: !stuck and the pair invariants by k-induction at every corner, every cover, and the
# whole checker with abc pdr at the short-burst corner.
FORMAL_CHAN_CI_TASKS := kin_w32_d1 kin_w32_d2 kin_w32_d8 kin_w64_d1 kin_w64_d2 kin_w64_d8 \
  cov_w32_d1 cov_w32_d2 cov_w32_d8 cov_w64_d1 cov_w64_d2 cov_w64_d8 cov_w32_d2_b4 prv_w32_d2_b4
FORMAL_CI_TARGETS += formal-chan-ci
.PHONY: formal-chan-ci
formal-chan-ci:
	python3 formal/chan/run_sby.py formal-chan-ci formal/chan/chan.sby \
	  $(BUILD)/formal-chan/chan-ci $(FORMAL_JOBS) 900 $(FORMAL_CHAN_CI_TASKS)
