# formal/apb_bridge: the bridge's bench, run by the channel bench's sby runner, which fails on
# anything but every assertion proven and every cover reached in every task.
FORMAL_TARGETS += formal-apb-bridge
FORMAL_CI_TARGETS += formal-apb-bridge
FORMAL_JOBS ?= 2
FORMAL_APB_BRIDGE_TASKS := prv_n1 prv_n2 prv_n4 prv_n2_map1 prv_n4_map1 \
  cov_n1 cov_n2 cov_n4 cov_n2_map1 cov_n4_map1
.PHONY: formal-apb-bridge
formal-apb-bridge:
	python3 formal/chan/run_sby.py formal-apb-bridge formal/apb_bridge/apb_bridge.sby \
	  $(BUILD)/formal-apb-bridge $(FORMAL_JOBS) 900 $(FORMAL_APB_BRIDGE_TASKS)
