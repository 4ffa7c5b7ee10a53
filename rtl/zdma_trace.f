+incdir+rtl
rtl/zdma_trace_ram.v
rtl/zdma_trace.v
