+incdir+rtl
rtl/zdma_arb.v
