# zdma_trace on sky130hd at its default parameters: WIDTH 32, DEPTH 64, DELTA_W 16; the trace RAM
# is 64 x 49 = 3136 bits of flops behind its wrapper, under the flow's 4096-bit memory limit.
export DESIGN_NAME = zdma_trace
ZDMA_FILE_LIST = rtl/zdma_trace.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Large enough for the flow to size the core from the cell area.
export CORE_UTILIZATION = 40
