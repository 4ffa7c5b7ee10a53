# pnr: the stock OpenROAD flow ($FLOW_HOME) takes each block to a routed layout on sky130hd,
# one block at a time. A block fails unless every net is routed, the router leaves no DRC
# violation and setup and hold slack are not negative at the slow and the fast corner.
PNR_BLOCKS := zdma_arb zdma_chan zdma_hang_mon zdma_top zdma_ahb_timeout zdma_cg_ctl zdma_apb_bridge zdma_trace \
  zdma_sg
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 2
# A layout that has not finished in this many seconds fails.
PNR_TIMEOUT ?= 14400
# Not $(MAKE), so that make -n prints the flow command instead of running it.
PNR_FLOW_MAKE ?= make

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS))
pnr:
	@status=0; for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || status=1; \
	done; exit $$status

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@test -f rtl/$*.f || { echo "missing file list: rtl/$*.f"; exit 1; }
	@for src in $(filter-out +incdir+%,$(shell cat rtl/$*.f 2>/dev/null)); do \
	  test -f $$src || { echo "missing file for $*: $$src"; exit 1; }; \
	done
	@test -f "$$FLOW_HOME/Makefile" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@test -d "$$PDK_ROOT/sky130A" || { echo "PDK_ROOT does not hold sky130A"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	timeout $(PNR_TIMEOUT) $(PNR_FLOW_MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/flow/$*/config.mk WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  NUM_CORES=$(PNR_CORES) finish >$(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "$*: flow failed, see $(PNR_DIR)/$*/flow.log"; \
	    exit 1; }
	flow/check-pnr $* $(PNR_DIR)/$*
