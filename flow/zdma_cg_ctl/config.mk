# zdma_cg_ctl on sky130hd at its default parameters: NACT 1, NWAKE 4, DIV 2, IDLE_CYC 16.
export DESIGN_NAME = zdma_cg_ctl
ZDMA_FILE_LIST = rtl/zdma_cg_ctl.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The clock-gate wrapper takes the library's scan clock-gate cell in place of its model.
export VERILOG_DEFINES = -D ZDMA_SKY130_ICG

# A small core: an explicit area keeps the power grid legal (under about 30 um it is not).
export DIE_AREA = 0 0 60 60
export CORE_AREA = 5 5 55 55
