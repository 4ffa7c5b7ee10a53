`verilator_config
// Lint waivers of the project for Verilator, the only waiver file. Each waiver names the rule,
// the file and the signal, with its reason above it. slang runs with no waivers.

// Checker-only register with a declaration initial value: it tells the power-up reset from a
// reset in operation for two covers. The design never relies on initial values; the checker
// reads this one as step 0 of the formal run and of simulation.
lint_off -rule PROCASSINIT -file "*sva/zdma_hang_mon_chk.sv" -match "*past_valid_reg*"

// The specification names the abort pins of zdma_top, zdma_chan, zdma_req_hs and zdma_sg
// "abort", which is also a C++ library function; Verilator only renames it in the C++ model it
// builds. The hardware name stays. The arbiter's test wrapper keeps the requester's name for the same pin.
lint_off -rule SYMRSVDWORD -file "*rtl/zdma_req_hs.v" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*rtl/zdma_chan.v" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*rtl/zdma_top.v" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*rtl/zdma_sg.v" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*tb/zdma_arb_pair.v" -match "*'abort'*"
