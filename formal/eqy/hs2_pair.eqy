# The pair zdma_req_hs + zdma_arb at NREQ 1, GATE_DIV 2 against the documents' fixed module (Formal
# for Post-Silicon Debug, section "A Hypothesis, Then a Proof"), cycle by cycle on gnt and stuck.
# Both sides are read without FORMAL and without optimisation before every register that has no
# initial value becomes an arbitrary initial value; hs2_eqy_top compares from the first reset on.
# The state encodings differ, so only the ports are matched and abc pdr proves the sequential miter.

[gold]
read_verilog tests/fixtures/hs2_fixed.v
read_verilog -DHS2_EQY_DUT=hs2_fixed formal/eqy/hs2_eqy_top.v
hierarchy -check -top hs2_eqy_top
proc
flatten
# An undefined value on the gold side would excuse any gate value; pin it, so that cannot happen.
setundef -zero
formalff -clk2ff -ff2anyinit

[gate]
read_verilog -Irtl rtl/zdma_req_hs.v rtl/zdma_arb.v formal/eqy/zdma_hs2_equiv.v
read_verilog -DHS2_EQY_DUT=zdma_hs2_equiv formal/eqy/hs2_eqy_top.v
hierarchy -check -top hs2_eqy_top
proc
flatten
formalff -clk2ff -ff2anyinit

[match *]
nodefault
gold-match clk
gold-match rst
gold-match start
gold-match abort
gold-match dma_en
gold-match cg_en
gold-match gnt
gold-match stuck

[strategy pdr]
use sby
engine abc pdr
