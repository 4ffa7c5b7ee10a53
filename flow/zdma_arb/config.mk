# zdma_arb on sky130hd at its default parameters: NREQ 4, GATE_DIV 2.
export DESIGN_NAME = zdma_arb
ZDMA_FILE_LIST = rtl/zdma_arb.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# A small core: an explicit area keeps the power grid legal (under about 30 um it is not).
export DIE_AREA = 0 0 60 60
export CORE_AREA = 5 5 55 55
