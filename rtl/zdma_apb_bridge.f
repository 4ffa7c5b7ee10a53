+incdir+rtl
rtl/zdma_apb_bridge.v
