# Channel bench (run from the repository root): zdma_chan behind zdma_arb at NREQ 1. prv tasks
# prove every channel and pair assertion and the bench's chunk-plan invariants with abc pdr; kin
# tasks prove no stuck state and the pair invariants by k-induction; cov tasks reach the covers
# with the assertions removed (prv proves them) and covers unreachable by construction left out.
[tasks]
prv_w32_d1 prv w32_d1
prv_w32_d2 prv w32_d2
prv_w32_d8 prv w32_d8
prv_w64_d1 prv w64_d1
prv_w64_d2 prv w64_d2
prv_w64_d8 prv w64_d8
prv_w32_d2_b4 prv w32_d2_b4
kin_w32_d1 kin w32_d1
kin_w32_d2 kin w32_d2
kin_w32_d8 kin w32_d8
kin_w64_d1 kin w64_d1
kin_w64_d2 kin w64_d2
kin_w64_d8 kin w64_d8
cov_w32_d1 cov w32_d1
cov_w32_d2 cov w32_d2
cov_w32_d8 cov w32_d8
cov_w64_d1 cov w64_d1
cov_w64_d2 cov w64_d2
cov_w64_d8 cov w64_d8
cov_w32_d2_b4 cov w32_d2_b4

[options]
prv: mode prove
kin: mode prove
kin: depth 12
cov: mode cover
cov: depth 80

[engines]
prv: abc pdr
kin: smtbmc yices
cov: smtbmc yices

[script]
read_slang -f corner.f --top zdma_chan_fv zdma_req_hs.v zdma_arb.v zdma_chan_ctl.v zdma_ahb_master.v zdma_buf.v zdma_chan.v zdma_pair_chk.sv zdma_chan_chk.sv zdma_ahb_slave_env.sv zdma_chan_fv.sv
prep -top zdma_chan_fv
flatten
# k-induction for no stuck state and the pair invariants (the channel's bus assertions are not
# k-inductive: a slave may stall for any number of cycles).
kin: chformal -remove zdma_chan_fv/u_chan_chk.* zdma_chan_fv/*a_latency_rg zdma_chan_fv/a_inv_*
cov: chformal -assert -remove
# With GATE_DIV 1 the step enable is never low.
w32_d1: chformal -cover -remove zdma_chan_fv/*c_abort_step_low*
w64_d1: chformal -cover -remove zdma_chan_fv/*c_abort_step_low*

[file corner.f]
-DZDMA_CHK_NO_STUCK_COVER
-DZDMA_CHK_NO_FSM_COVER
w32_d1: -G HDATA_W=32 -G GATE_DIV=1 -G BURST_MAX=16
w32_d2: -G HDATA_W=32 -G GATE_DIV=2 -G BURST_MAX=16
w32_d8: -G HDATA_W=32 -G GATE_DIV=8 -G BURST_MAX=16
w64_d1: -G HDATA_W=64 -G GATE_DIV=1 -G BURST_MAX=16
w64_d2: -G HDATA_W=64 -G GATE_DIV=2 -G BURST_MAX=16
w64_d8: -G HDATA_W=64 -G GATE_DIV=8 -G BURST_MAX=16
w32_d2_b4: -G HDATA_W=32 -G GATE_DIV=2 -G BURST_MAX=4

[files]
rtl/zdma_defs.vh
rtl/zdma_req_hs.v
rtl/zdma_arb.v
rtl/zdma_chan_ctl.v
rtl/zdma_ahb_master.v
rtl/zdma_buf.v
rtl/zdma_chan.v
sva/zdma_pair_chk.sv
sva/zdma_chan_chk.sv
formal/chan/zdma_ahb_slave_env.sv
formal/chan/zdma_chan_fv.sv
