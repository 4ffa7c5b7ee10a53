# zdma_ahb_timeout bench (run from the repository root). prv tasks prove every assertion of the
# checker with abc pdr, kin tasks by k-induction, cov tasks reach every cover with the assertions
# removed (prv proves them). Corners: TIMEOUT_CYC 2, 4 and 256, HDATA_W 32 and 64.
[tasks]
prv_t2_w32 prv t2_w32
prv_t4_w32 prv t4_w32
prv_t4_w64 prv t4_w64
prv_t256_w32 prv t256_w32
prv_t256_w64 prv t256_w64
kin_t2_w32 kin t2_w32
kin_t4_w32 kin t4_w32
kin_t4_w64 kin t4_w64
kin_t256_w32 kin t256_w32
kin_t256_w64 kin t256_w64
cov_t2_w32 cov t2_w32 cov_t2
cov_t4_w32 cov t4_w32 cov_t4
cov_t4_w64 cov t4_w64 cov_t4
cov_t256_w32 cov t256_w32 cov_t256

[options]
prv: mode prove
kin: mode prove
# k-induction closes at depth 12 at every corner with the strengthening invariants (a_inv_* in
# the checker, inv_* in the bench), all proven by the pdr tasks.
kin: depth 12
cov: mode cover
# Cover depth TIMEOUT_CYC + 24: every cover needs one timeout at most, then a few blocked cycles.
cov_t2: depth 26
cov_t4: depth 28
cov_t256: depth 280

# Boolector for the covers: at TIMEOUT_CYC 256 the run unrolls some 260 steps before the first
# timeout cover, and there Yices takes over twice as long.
[engines]
prv: abc pdr
kin: smtbmc yices
cov: smtbmc boolector

[script]
read_slang -f corner.f --top zdma_ahb_timeout_fv zdma_ahb_timeout.v zdma_ahb_timeout_chk.sv zdma_ahb_timeout_fv.sv
prep -top zdma_ahb_timeout_fv
flatten
cov: chformal -assert -remove
# 255 timeouts take over a thousand steps: the saturation is proven (a_count), its cover is
# reached in simulation.
cov: chformal -cover -remove zdma_ahb_timeout_fv/*c_count_saturated*

[file corner.f]
t2_w32: -G TIMEOUT_CYC=2 -G HDATA_W=32
t4_w32: -G TIMEOUT_CYC=4 -G HDATA_W=32
t4_w64: -G TIMEOUT_CYC=4 -G HDATA_W=64
t256_w32: -G TIMEOUT_CYC=256 -G HDATA_W=32
t256_w64: -G TIMEOUT_CYC=256 -G HDATA_W=64

[files]
rtl/zdma_defs.vh
rtl/zdma_ahb_timeout.v
sva/zdma_ahb_timeout_chk.sv
formal/ahb_timeout/zdma_ahb_timeout_fv.sv
