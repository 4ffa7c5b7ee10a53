# formal/sg: the scatter-gather fetcher's bench, zdma_sg with its zdma_chan on zdma_arb at NREQ 2,
# run by the channel bench's sby runner, which fails on anything but every assertion proven and
# every cover reached in every task.
FORMAL_TARGETS += formal-sg
FORMAL_JOBS ?= 2
# Longest tasks first, so that the job slots end together. A prv task takes 8 to 11 minutes on a
# loaded machine (the descriptor address checks last): 1800 s a task.
FORMAL_SG_TASKS := cov_w32_d1 cov_w32_d2 prv_w32_d1 prv_w32_d2 prv_w64_d1 prv_w64_d2 \
  prv_w32_d2_b4 cov_w64_d1 cov_w64_d2 ci_w32_d2 ci_w64_d1 lat_w32_d2 lat_w64_d1 ai_w32_d1 \
  ai_w32_d2 ai_w64_d1 ai_w64_d2 ai_w32_d8 ai_w64_d8 cov_tight_w32_d8 cov_tight_w64_d8 \
  kin_w32_d1 kin_w32_d2 kin_w64_d1 kin_w64_d2
.PHONY: formal-sg
formal-sg:
	python3 formal/chan/run_sby.py formal-sg formal/sg/sg.sby $(BUILD)/formal-sg $(FORMAL_JOBS) \
	  1800 $(FORMAL_SG_TASKS)

# CI's subset: the walk state machine, the endings, one ending per descriptor, the jobs, no stuck
# requester and the AHB-Lite rules (abc pdr, without the descriptor data and address checks),
# and no stuck requester by k-induction, at two corners.
FORMAL_SG_CI_TASKS := ci_w32_d2 ci_w64_d1 kin_w32_d2 kin_w64_d1
FORMAL_CI_TARGETS += formal-sg-ci
.PHONY: formal-sg-ci
formal-sg-ci:
	python3 formal/chan/run_sby.py formal-sg-ci formal/sg/sg.sby $(BUILD)/formal-sg-ci \
	  $(FORMAL_JOBS) 900 $(FORMAL_SG_CI_TASKS)
