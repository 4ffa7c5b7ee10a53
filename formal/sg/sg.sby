# Scatter-gather bench (run from the repository root): zdma_sg with the real zdma_chan behind it,
# both on one zdma_arb at NREQ 2 through zdma_ahb_mux, one free AHB-Lite slave. Corners: HDATA_W
# 32 and 64, GATE_DIV 1 and 2 (8 for the abort-to-idle bound), channel BURST_MAX 2; w32_d2_b4 at
# BURST_MAX 4. prv tasks prove
# every assertion with abc pdr; kin tasks prove no stuck requester and the handshake and arbiter
# checkers by k-induction; ci tasks are CI's subset of the prv tasks; lat tasks prove the
# request-to-grant bound of both requesters, ai tasks the walk's abort-to-idle bound; cov tasks
# reach the covers with the assertions removed, at COMPLETED_W 1.
[tasks]
prv_w32_d1 prv w32_d1
prv_w32_d2 prv w32_d2
prv_w64_d1 prv w64_d1
prv_w64_d2 prv w64_d2
prv_w32_d2_b4 prv w32_d2_b4
ci_w32_d2 prv ci w32_d2
ci_w64_d1 prv ci w64_d1
lat_w32_d2 prv lat w32_d2
lat_w64_d1 prv lat w64_d1
ai_w32_d1 prv ai w32_d1
ai_w32_d2 prv ai w32_d2
ai_w64_d1 prv ai w64_d1
ai_w64_d2 prv ai w64_d2
ai_w32_d8 prv ai w32_d8
ai_w64_d8 prv ai w64_d8
kin_w32_d1 kin w32_d1
kin_w32_d2 kin w32_d2
kin_w64_d1 kin w64_d1
kin_w64_d2 kin w64_d2
cov_w32_d1 cov w32_d1_c1
cov_w32_d2 cov nochain3 w32_d2_c1
cov_w64_d1 cov w64_d1_c1
cov_w64_d2 cov w64_d2_c1
cov_tight_w32_d8 cov tight w32_d8
cov_tight_w64_d8 cov tight w64_d8

[options]
prv: mode prove
kin: mode prove
kin: depth 12
cov: mode cover
cov: depth 75
tight: depth 45

[engines]
prv: abc pdr
kin: smtbmc yices
cov: smtbmc yices

[script]
read_slang -f corner.f --top zdma_sg_fv zdma_req_hs.v zdma_arb.v zdma_chan_ctl.v zdma_ahb_master.v zdma_buf.v zdma_chan.v zdma_ahb_mux.v zdma_sg.v zdma_sg_chk.sv zdma_req_hs_chk.sv zdma_arb_chk.sv zdma_pair_chk.sv zdma_ahb_slave_env.sv zdma_sg_fv.sv
prep -top zdma_sg_fv
flatten
# k-induction for no stuck requester, the pair invariants and the handshake and arbiter checkers;
# the fetcher's checker and the bench's lemmas need the walk's history (not k-inductive at this
# depth) and are proven by the prv tasks.
kin: chformal -assert -remove zdma_sg_fv/*u_zdma_sg_chk.a_* zdma_sg_fv/*a_no_req_taken zdma_sg_fv/*a_no_stale_pending
# CI's subset leaves out the descriptor data and address checks (the command handed to the
# channel, desc_addr, the job addresses and the STATUS word), which take most of the proof time.
ci: chformal -assert -remove zdma_sg_fv/*a_chan_command zdma_sg_fv/*a_desc_walk zdma_sg_fv/*a_ending_desc_addr zdma_sg_fv/*a_desc_hold zdma_sg_fv/*a_fetch_shape zdma_sg_fv/*a_wb_shape zdma_sg_fv/*a_wb_data zdma_sg_fv/*a_wb_status_code
# The request-to-grant runs prove the bound with the pair, arbiter and requester checkers only.
lat: chformal -assert -remove zdma_sg_fv/*u_zdma_sg_chk.a_*
# The walk's abort-to-idle runs prove the bound with the pair, arbiter and requester checkers.
ai: chformal -assert -remove zdma_sg_fv/*u_zdma_sg_chk.a_*
cov: chformal -assert -remove
# Unreachable here, proven by the bench's a_no_req_taken and a_no_stale_pending: a requester in
# REQ while sampled, and the stale pending bit it leaves (reached on the arbiter's bench).
cov: chformal -cover -remove zdma_sg_fv/*c_hs_req_abort_taken zdma_sg_fv/*c_pend_req_over_gnt zdma_sg_fv/*c_pending_left_idle zdma_sg_fv/*c_pending_left_req
# The tight abort-to-idle cover alone, at GATE_DIV 8, where 2D + 1 is the larger term of L_AI.
tight: chformal -cover -remove zdma_sg_fv/* zdma_sg_fv/*c_walk_abort_worst %d
# A chain of three is reached in step 55 at HDATA_W 32 (eleven minutes, with cg_en low the trace
# of GATE_DIV 1): left to w32_d1 to keep this run short; reached at the three other corners.
nochain3: chformal -cover -remove zdma_sg_fv/*c_chain_three_done
# With GATE_DIV 1 the step enable is never low: the arbiter checker proves it (a_phase_div1).
w32_d1_c1: chformal -cover -remove zdma_sg_fv/*c_arb_hold_* zdma_sg_fv/*c_abort_step_low* zdma_sg_fv/*c_phase_restart*
w64_d1_c1: chformal -cover -remove zdma_sg_fv/*c_arb_hold_* zdma_sg_fv/*c_abort_step_low* zdma_sg_fv/*c_phase_restart*

[file corner.f]
-DZDMA_CHK_NO_STUCK_COVER
~lat: -DZDMA_CHK_NO_LATENCY
ai: -DZDMA_SG_FV_ABORT_IDLE
cov: -DZDMA_SG_FV_ABORT_IDLE
tight: -DZDMA_SG_FV_ABORT_IDLE_TIGHT
w32_d1: -G HDATA_W=32 -G GATE_DIV=1 -G BURST_MAX=2
w32_d2: -G HDATA_W=32 -G GATE_DIV=2 -G BURST_MAX=2
w64_d1: -G HDATA_W=64 -G GATE_DIV=1 -G BURST_MAX=2
w64_d2: -G HDATA_W=64 -G GATE_DIV=2 -G BURST_MAX=2
w32_d8: -G HDATA_W=32 -G GATE_DIV=8 -G BURST_MAX=2
w64_d8: -G HDATA_W=64 -G GATE_DIV=8 -G BURST_MAX=2
w32_d2_b4: -G HDATA_W=32 -G GATE_DIV=2 -G BURST_MAX=4
# Cover runs at COMPLETED_W 1, where the count saturates after one write-back.
w32_d1_c1: -G HDATA_W=32 -G GATE_DIV=1 -G BURST_MAX=2 -G COMPLETED_W=1
w32_d2_c1: -G HDATA_W=32 -G GATE_DIV=2 -G BURST_MAX=2 -G COMPLETED_W=1
w64_d1_c1: -G HDATA_W=64 -G GATE_DIV=1 -G BURST_MAX=2 -G COMPLETED_W=1
w64_d2_c1: -G HDATA_W=64 -G GATE_DIV=2 -G BURST_MAX=2 -G COMPLETED_W=1

[files]
rtl/zdma_defs.vh
rtl/zdma_sg_defs.vh
rtl/zdma_req_hs.v
rtl/zdma_arb.v
rtl/zdma_chan_ctl.v
rtl/zdma_ahb_master.v
rtl/zdma_buf.v
rtl/zdma_chan.v
rtl/zdma_ahb_mux.v
rtl/zdma_sg.v
sva/zdma_sg_chk.sv
sva/zdma_req_hs_chk.sv
sva/zdma_arb_chk.sv
sva/zdma_pair_chk.sv
formal/chan/zdma_ahb_slave_env.sv
formal/sg/zdma_sg_fv.sv
