# zdma_apb_bridge bench (run from the repository root). prv tasks prove every assertion of the
# checker with abc pdr; cov tasks reach every cover with the assertions removed (prv proves them).
# No k-induction: a transfer can wait for an APB edge for ever in registers the checker does not
# name, so induction at any depth starts from a wait whose held transfer differs from the bus's.
# Corners: NAPB 1, 2 and 4 with the default map; NAPB 2 and 4 with overlapping regions, a region
# off the word grid, one past 2^32 and one ending at it (map1).
[tasks]
prv_n1 prv n1
prv_n2 prv n2
prv_n4 prv n4
prv_n2_map1 prv n2_map1
prv_n4_map1 prv n4_map1
cov_n1 cov n1
cov_n2 cov n2
cov_n4 cov n4
cov_n2_map1 cov n2_map1
cov_n4_map1 cov n4_map1

[options]
prv: mode prove
cov: mode cover
cov: depth 16

[engines]
prv: abc pdr
cov: smtbmc yices

[script]
read_slang -f corner.f --top zdma_apb_bridge_fv zdma_apb_bridge.v zdma_apb_bridge_chk.sv zdma_apb_bridge_fv.sv
prep -top zdma_apb_bridge_fv
flatten
cov: chformal -assert -remove

[file corner.f]
-I.
n1: -G NAPB=1 -G MAP=0
n2: -G NAPB=2 -G MAP=0
n4: -G NAPB=4 -G MAP=0
n2_map1: -G NAPB=2 -G MAP=1
n4_map1: -G NAPB=4 -G MAP=1

[files]
rtl/zdma_defs.vh
rtl/zdma_apb_bridge.v
sva/zdma_apb_bridge_chk.sv
formal/apb_bridge/zdma_apb_bridge_fv.sv
