# zdma_trace bench (run from the repository root), pclken free. prv tasks prove every assertion of
# the checker with abc pdr; cov tasks reach every cover with the assertions removed. Corners:
# WIDTH 2, DELTA_W 4, DEPTH 4 and 8. At DEPTH 8 a_read_stable and a_readout_mark each have a task
# of their own: apart, pdr closes them in one and three minutes; together it took over ten.
[tasks]
prv_d4 prv d4
prv_d8 prv d8 d8_rest
prv_d8_read_stable prv d8 d8_read_stable
prv_d8_readout_mark prv d8 d8_readout_mark
cov_d4 cov d4
cov_d8 cov d8

[options]
prv: mode prove
cov: mode cover
cov: depth 40

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
read_slang -f corner.f --top zdma_trace_fv zdma_trace_ram.v zdma_trace.v zdma_trace_chk.sv zdma_trace_fv.sv
prep -top zdma_trace_fv
flatten
cov: chformal -assert -remove
d8_rest: chformal -assert -remove zdma_trace_fv/*a_read_stable* zdma_trace_fv/*a_readout_mark*
d8_read_stable: chformal -assert -remove zdma_trace_fv/* zdma_trace_fv/*a_read_stable* %d
d8_readout_mark: chformal -assert -remove zdma_trace_fv/* zdma_trace_fv/*a_readout_mark* %d

[file corner.f]
d4: -G WIDTH=2 -G DEPTH=4 -G DELTA_W=4
d8: -G WIDTH=2 -G DEPTH=8 -G DELTA_W=4

[files]
rtl/zdma_trace_ram.v
rtl/zdma_trace.v
sva/zdma_trace_chk.sv
formal/trace/zdma_trace_fv.sv
