# zdma_hang_mon on sky130hd at its default parameters: NREQ 4, STATE_W 46, HANG_CYC 64.
export DESIGN_NAME = zdma_hang_mon
ZDMA_FILE_LIST = rtl/zdma_hang_mon.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# A small core: an explicit area keeps the power grid legal (under about 30 um it is not).
export DIE_AREA = 0 0 90 90
export CORE_AREA = 5 5 85 85
