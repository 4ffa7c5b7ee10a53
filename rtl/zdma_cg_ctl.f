+incdir+rtl
rtl/zdma_clock_gate.v
rtl/zdma_cg_ctl.v
