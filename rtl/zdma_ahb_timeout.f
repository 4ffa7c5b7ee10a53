+incdir+rtl
rtl/zdma_ahb_timeout.v
