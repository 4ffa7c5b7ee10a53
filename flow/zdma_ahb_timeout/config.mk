# zdma_ahb_timeout on sky130hd at its default parameters: HDATA_W 32, TIMEOUT_CYC 256.
export DESIGN_NAME = zdma_ahb_timeout
ZDMA_FILE_LIST = rtl/zdma_ahb_timeout.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# A small core: an explicit area keeps the power grid legal (under about 30 um it is not).
export DIE_AREA = 0 0 110 110
export CORE_AREA = 5 5 105 105
