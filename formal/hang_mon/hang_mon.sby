# Hang monitor bench: proofs at HANG_CYC 64, 3 and 1 with abc pdr and with k-induction, and cover
# runs at 64 and 3 in which every cover must be reached. Free inputs; reset in step 0 only.
[tasks]
prove_h64_pdr h64 pdr
prove_h64_kind h64 kind
cover_h64 h64 cover
prove_h3_pdr h3 pdr
prove_h3_kind h3 kind
cover_h3 h3 cover
prove_h1_pdr h1 pdr
prove_h1_kind h1 kind

[options]
pdr: mode prove
kind: mode prove
cover: mode cover
# k-induction depth HANG_CYC + 6; HANG_CYC + 2 is the shortest that closes: the checker's count
# and the monitor's agree only through the last HANG_CYC cycles of history.
prove_h64_kind: depth 70
prove_h3_kind: depth 9
prove_h1_kind: depth 7
# Cover depth 2 * HANG_CYC + 8: the re-arm cover needs the reset step, HANG_CYC cycles of the
# condition, a clear in the first hang cycle, HANG_CYC more and the second hang, 2 * HANG_CYC + 3
# steps (131 at 64).
cover_h64: depth 136
cover_h3: depth 14
timeout 300

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
h64: read_slang -G HANG_CYC=64 --top zdma_hang_mon_fv zdma_hang_mon.v zdma_hang_mon_chk.sv zdma_hang_mon_fv.sv
h3: read_slang -G HANG_CYC=3 --top zdma_hang_mon_fv zdma_hang_mon.v zdma_hang_mon_chk.sv zdma_hang_mon_fv.sv
h1: read_slang -G HANG_CYC=1 --top zdma_hang_mon_fv zdma_hang_mon.v zdma_hang_mon_chk.sv zdma_hang_mon_fv.sv
prep -top zdma_hang_mon_fv

[files]
rtl/zdma_defs.vh
rtl/zdma_hang_mon.v
sva/zdma_hang_mon_chk.sv
formal/hang_mon/zdma_hang_mon_fv.sv
