# zdma_chan on sky130hd at its default parameters: HDATA_W 32, BURST_MAX 16, COUNT_W 16.
export DESIGN_NAME = zdma_chan
ZDMA_FILE_LIST = rtl/zdma_chan.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# Large enough for the flow to size the core from the cell area.
export CORE_UTILIZATION = 40
