+incdir+rtl
rtl/zdma_hang_mon.v
