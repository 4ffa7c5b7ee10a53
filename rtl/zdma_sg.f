+incdir+rtl
rtl/zdma_req_hs.v
rtl/zdma_ahb_master.v
rtl/zdma_sg.v
