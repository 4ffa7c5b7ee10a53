# formal/ahb_timeout: the timeout block's bench, run by the channel bench's sby runner, which
# fails on anything but every assertion proven and every cover reached in every task.
FORMAL_TARGETS += formal-ahb-timeout
FORMAL_JOBS ?= 2
FORMAL_AHB_TIMEOUT_TASKS := prv_t2_w32 prv_t4_w32 prv_t4_w64 prv_t256_w32 prv_t256_w64 \
  kin_t2_w32 kin_t4_w32 kin_t4_w64 kin_t256_w32 kin_t256_w64 cov_t2_w32 cov_t4_w32 cov_t4_w64 \
  cov_t256_w32
.PHONY: formal-ahb-timeout
formal-ahb-timeout:
	python3 formal/chan/run_sby.py formal-ahb-timeout formal/ahb_timeout/ahb_timeout.sby \
	  $(BUILD)/formal-ahb-timeout $(FORMAL_JOBS) 900 $(FORMAL_AHB_TIMEOUT_TASKS)

# CI's subset: every proof, and the covers at TIMEOUT_CYC 2 and 4; the cover run at 256 (ten
# minutes) runs in make formal.
FORMAL_AHB_TIMEOUT_CI_TASKS := $(filter-out cov_t256_w32,$(FORMAL_AHB_TIMEOUT_TASKS))
FORMAL_CI_TARGETS += formal-ahb-timeout-ci
.PHONY: formal-ahb-timeout-ci
formal-ahb-timeout-ci:
	python3 formal/chan/run_sby.py formal-ahb-timeout-ci formal/ahb_timeout/ahb_timeout.sby \
	  $(BUILD)/formal-ahb-timeout-ci $(FORMAL_JOBS) 900 $(FORMAL_AHB_TIMEOUT_CI_TASKS)
