# zdma_sg on sky130hd at its default parameters: HDATA_W 32, COMPLETED_W 16.
export DESIGN_NAME = zdma_sg
ZDMA_FILE_LIST = rtl/zdma_sg.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# About 12,000 um^2 of cells after synthesis: a 155 um core leaves room for the buffering the
# flow adds and for routing.
export DIE_AREA = 0 0 165 165
export CORE_AREA = 5 5 160 160
