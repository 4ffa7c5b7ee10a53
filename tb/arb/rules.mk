# tb/arb: unit tests of zdma_arb with its requesters, one Verilator build per parameter corner.
TB_ARB_DIR := $(BUILD)/tb-arb
# NREQ 2 and 3 are where the first round of L_RG changes with GATE_DIV.
TB_ARB_CORNERS := n1_d1 n1_d2 n1_d8 n4_d1 n4_d2 n4_d8 n16_d1 n16_d2 n16_d8 n2_d1 n2_d2 n3_d1 n3_d2
TB_ARB_RTL := rtl/zdma_arb.v rtl/zdma_req_hs.v tb/zdma_arb_pair.v
# Bound checkers, named one by one so that a missing checker stops the build; the pair checker's
# BURST_MAX in its bind file matches the harness's tenures of BURST_MAX + 1 cycles.
TB_ARB_SVA := sva/zdma_arb_chk.sv sva/zdma_req_hs_chk.sv sva/zdma_pair_chk.sv \
  tb/arb/zdma_arb_pair_chk_bind.sv
TB_ARB_CPP := tb/arb/tb_arb.cpp tb/arb/arb_bench.cpp tb/arb/arb_model.cpp
TB_ARB_DEPS := $(TB_ARB_RTL) $(TB_ARB_SVA) $(TB_ARB_CPP) tb/arb/arb_bench.h tb/arb/arb_model.h \
  rtl/zdma_defs.vh tb/arb/rules.mk
TB_ARB_BINS := $(foreach corner,$(TB_ARB_CORNERS),$(TB_ARB_DIR)/$(corner)/tb_arb)
TEST_BINS += $(TB_ARB_BINS)

# Corner names read nX_dY: NREQ X, GATE_DIV Y.
tb_arb_nreq = $(patsubst n%,%,$(word 1,$(subst _, ,$(1))))
tb_arb_div = $(patsubst d%,%,$(word 2,$(subst _, ,$(1))))

$(TB_ARB_DIR)/%/tb_arb: $(TB_ARB_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VL_TB_FLAGS) --top-module zdma_arb_pair \
	  -GNREQ=$(call tb_arb_nreq,$*) -GGATE_DIV=$(call tb_arb_div,$*) \
	  -CFLAGS "-DTB_NREQ=$(call tb_arb_nreq,$*) -DTB_GATE_DIV=$(call tb_arb_div,$*)" \
	  --Mdir $(@D) -o tb_arb $(TB_ARB_RTL) $(TB_ARB_SVA) $(TB_ARB_CPP)

# Exhaustive latency search over the reference model's reachable states; plain C++, no RTL.
TB_ARB_SEARCH := $(TB_ARB_DIR)/latency_search/latency_search
TB_ARB_SEARCH_CPP := tb/arb/latency_search.cpp tb/arb/arb_model.cpp
TEST_BINS += $(TB_ARB_SEARCH)

$(TB_ARB_SEARCH): $(TB_ARB_SEARCH_CPP) tb/arb/latency_search.h tb/arb/arb_model.h \
  tb/arb/arb_bench.h tb/arb/rules.mk
	mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -o $@ $(TB_ARB_SEARCH_CPP)

.PHONY: tb-arb
tb-arb: $(TB_ARB_BINS) $(TB_ARB_SEARCH)
