# formal/trace: the trace buffer's bench, run by the channel bench's sby runner, which fails on
# anything but every assertion proven and every cover reached in every task.
FORMAL_TARGETS += formal-trace
FORMAL_JOBS ?= 2
FORMAL_TRACE_TASKS := prv_d4 prv_d8 prv_d8_read_stable prv_d8_readout_mark cov_d4 cov_d8
.PHONY: formal-trace
formal-trace:
	python3 formal/chan/run_sby.py formal-trace formal/trace/trace.sby \
	  $(BUILD)/formal-trace $(FORMAL_JOBS) 900 $(FORMAL_TRACE_TASKS)

# CI's subset: the whole checker at DEPTH 4 and every cover at both depths; DEPTH 8 runs in
# make formal.
FORMAL_TRACE_CI_TASKS := prv_d4 cov_d4 cov_d8
FORMAL_CI_TARGETS += formal-trace-ci
.PHONY: formal-trace-ci
formal-trace-ci:
	python3 formal/chan/run_sby.py formal-trace-ci formal/trace/trace.sby \
	  $(BUILD)/formal-trace-ci $(FORMAL_JOBS) 900 $(FORMAL_TRACE_CI_TASKS)
