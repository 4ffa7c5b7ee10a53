# Settings shared by every block on sky130hd; each block's config.mk sets DESIGN_NAME and
# ZDMA_FILE_LIST, then includes this file.
ZDMA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = sky130hd
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(ZDMA_ROOT)/flow/$(DESIGN_NAME)/constraint.sdc

# The sources are the block's file list without its include directive.
ZDMA_SOURCES = $(filter %.v,$(shell cat $(ZDMA_ROOT)/$(ZDMA_FILE_LIST)))
export VERILOG_FILES = $(addprefix $(ZDMA_ROOT)/,$(ZDMA_SOURCES))
export VERILOG_INCLUDE_DIRS = $(ZDMA_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
# Without -noabc the adders on sky130hd become slow ripple chains.
export SYNTH_ARGS = -noabc

# Sign-off corners, setup and hold checked at both: slow (ss, 100 C, 1.60 V), fast (ff, -40 C,
# 1.95 V).
ZDMA_LIB_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS = slow fast
export SLOW_LIB_FILES = $(ZDMA_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(ZDMA_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# Routing and per-corner slack, written beside the final report for make pnr to check.
export POST_FINAL_REPORT_TCL = $(ZDMA_ROOT)/flow/signoff_report.tcl
