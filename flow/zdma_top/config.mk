# zdma_top on sky130hd at its default parameters: NREQ 4, GATE_DIV 2, HDATA_W 32, BURST_MAX 16,
# HANG_CYC 64, COUNT_W 16.
export DESIGN_NAME = zdma_top
ZDMA_FILE_LIST = rtl/zdma_top.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Large enough for the flow to size the core from the cell area.
export CORE_UTILIZATION = 40
