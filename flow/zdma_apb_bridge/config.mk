# zdma_apb_bridge on sky130hd at its default parameters: NAPB 4, slave i at 0x4000_0000 + i*4 KB,
# 4 KB each.
export DESIGN_NAME = zdma_apb_bridge
ZDMA_FILE_LIST = rtl/zdma_apb_bridge.f
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# A small core: an explicit area keeps the power grid legal (under about 30 um it is not). The
# buffers on its 329 ports take the placed area to about 9,000 um^2; this core keeps it near half
# full, so that placement and clock-tree repair find room.
export DIE_AREA = 0 0 150 150
export CORE_AREA = 5 5 145 145
