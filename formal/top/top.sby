# Subsystem bench (run from the repository root): zdma_top with free pins and an AHB-Lite slave.
# prv tasks prove with abc pdr the top checker, the pair checker and the channel checker of
# every channel (chunk plan left out, as on the channel bench); nolat leaves out the latency
# bounds (NREQ 4 and 16), nochan the channel checkers (NREQ 16).
# cov tasks reach the covers with the assertions removed.
[tasks]
prv_n1_w32_d1 prv n1_w32_d1
prv_n1_w32_d2 prv n1_w32_d2
prv_n1_w32_d8 prv n1_w32_d8
prv_n1_w64_d1 prv n1_w64_d1
prv_n1_w64_d2 prv n1_w64_d2
prv_n1_w64_d8 prv n1_w64_d8
prv_n2_w32_d1 prv n2_w32_d1
prv_n2_w32_d2 prv n2_w32_d2
prv_n2_w32_d8 prv n2_w32_d8
prv_n2_w64_d1 prv n2_w64_d1
prv_n2_w64_d2 prv n2_w64_d2
prv_n2_w64_d8 prv n2_w64_d8
prv_n4_w32_d1 prv nolat n4_w32_d1
prv_n4_w32_d2 prv nolat n4_w32_d2
prv_n4_w32_d8 prv nolat n4_w32_d8
prv_n4_w64_d1 prv nolat n4_w64_d1
prv_n4_w64_d2 prv nolat n4_w64_d2
prv_n4_w64_d8 prv nolat n4_w64_d8
prv_n16_w32_d1 prv nolat nochan n16_w32_d1
prv_n16_w32_d2 prv nolat nochan n16_w32_d2
prv_n16_w32_d8 prv nolat nochan n16_w32_d8
prv_n16_w64_d1 prv nolat nochan n16_w64_d1
prv_n16_w64_d2 prv nolat nochan n16_w64_d2
prv_n16_w64_d8 prv nolat nochan n16_w64_d8
cov_n1_w32_d2 cov one n1_w32_d2
cov_n2_w32_d2 cov n2_w32_d2
cov_n4_w32_d2 cov n4_w32_d2
cov_n16_w32_d8 cov nochan fewcov n16_w32_d8

[options]
prv: mode prove
cov: mode cover
cov: depth 60
fewcov: depth 30

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
read_slang -f corner.f --top zdma_top_fv zdma_req_hs.v zdma_arb.v zdma_chan_ctl.v zdma_ahb_master.v zdma_buf.v zdma_chan.v zdma_ahb_mux.v zdma_hang_mon.v zdma_top.v zdma_pair_chk.sv zdma_chan_chk.sv zdma_top_chk.sv zdma_top_pair_bind.sv zdma_ahb_slave_env.sv zdma_top_fv.sv
prep -top zdma_top_fv
flatten
prv: chformal -remove zdma_top_fv/*.a_plan_* zdma_top_fv/*.a_run_ok_*
cov: chformal -assert -remove
# At NREQ 16 one tenure per channel is too deep for the cover run: the per-channel covers are
# left to NREQ 2, the all-at-once covers stay.
fewcov: chformal -cover -remove zdma_top_fv/*.g_cover*
# With one channel the bus never passes between channels.
one: chformal -cover -remove zdma_top_fv/*.c_handover

[file corner.f]
-DZDMA_CHK_NO_STUCK_COVER
-DZDMA_CHK_NO_FSM_COVER
nolat: -DZDMA_CHK_NO_LATENCY
nochan: -DZDMA_TOP_CHK_NO_CHAN
n1_w32_d1: -G NREQ=1 -G HDATA_W=32 -G GATE_DIV=1
n1_w32_d2: -G NREQ=1 -G HDATA_W=32 -G GATE_DIV=2
n1_w32_d8: -G NREQ=1 -G HDATA_W=32 -G GATE_DIV=8
n1_w64_d1: -G NREQ=1 -G HDATA_W=64 -G GATE_DIV=1
n1_w64_d2: -G NREQ=1 -G HDATA_W=64 -G GATE_DIV=2
n1_w64_d8: -G NREQ=1 -G HDATA_W=64 -G GATE_DIV=8
n2_w32_d1: -G NREQ=2 -G HDATA_W=32 -G GATE_DIV=1
n2_w32_d2: -G NREQ=2 -G HDATA_W=32 -G GATE_DIV=2
n2_w32_d8: -G NREQ=2 -G HDATA_W=32 -G GATE_DIV=8
n2_w64_d1: -G NREQ=2 -G HDATA_W=64 -G GATE_DIV=1
n2_w64_d2: -G NREQ=2 -G HDATA_W=64 -G GATE_DIV=2
n2_w64_d8: -G NREQ=2 -G HDATA_W=64 -G GATE_DIV=8
n4_w32_d1: -G NREQ=4 -G HDATA_W=32 -G GATE_DIV=1
n4_w32_d2: -G NREQ=4 -G HDATA_W=32 -G GATE_DIV=2
n4_w32_d8: -G NREQ=4 -G HDATA_W=32 -G GATE_DIV=8
n4_w64_d1: -G NREQ=4 -G HDATA_W=64 -G GATE_DIV=1
n4_w64_d2: -G NREQ=4 -G HDATA_W=64 -G GATE_DIV=2
n4_w64_d8: -G NREQ=4 -G HDATA_W=64 -G GATE_DIV=8
n16_w32_d1: -G NREQ=16 -G HDATA_W=32 -G GATE_DIV=1
n16_w32_d2: -G NREQ=16 -G HDATA_W=32 -G GATE_DIV=2
n16_w32_d8: -G NREQ=16 -G HDATA_W=32 -G GATE_DIV=8
n16_w64_d1: -G NREQ=16 -G HDATA_W=64 -G GATE_DIV=1
n16_w64_d2: -G NREQ=16 -G HDATA_W=64 -G GATE_DIV=2
n16_w64_d8: -G NREQ=16 -G HDATA_W=64 -G GATE_DIV=8

[files]
rtl/zdma_defs.vh
rtl/zdma_req_hs.v
rtl/zdma_arb.v
rtl/zdma_chan_ctl.v
rtl/zdma_ahb_master.v
rtl/zdma_buf.v
rtl/zdma_chan.v
rtl/zdma_ahb_mux.v
rtl/zdma_hang_mon.v
rtl/zdma_top.v
sva/zdma_pair_chk.sv
sva/zdma_chan_chk.sv
sva/zdma_top_chk.sv
sva/zdma_top_pair_bind.sv
formal/chan/zdma_ahb_slave_env.sv
formal/top/zdma_top_fv.sv
