+incdir+rtl
rtl/zdma_req_hs.v
rtl/zdma_chan_ctl.v
rtl/zdma_ahb_master.v
rtl/zdma_buf.v
rtl/zdma_chan.v
