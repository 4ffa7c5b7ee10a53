+incdir+rtl
rtl/zdma_arb.v
rtl/zdma_req_hs.v
rtl/zdma_chan_ctl.v
rtl/zdma_ahb_master.v
rtl/zdma_buf.v
rtl/zdma_chan.v
rtl/zdma_ahb_mux.v
rtl/zdma_hang_mon.v
rtl/zdma_top.v
