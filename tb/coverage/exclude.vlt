`verilator_config
// Coverage exclusions of make coverage, each with its reason. An exclusion by line carries one
// "// line N: <text>" guard per line; make coverage fails if the RTL no longer reads so.
// "// no points: <file>: <reason>" and "// no branch points: <file>: <reason>" name the files
// whose figure has nothing to count; make coverage fails if such a file gains points.

// zdma_req_hs: the state register is two bits and all four values are named states, so the
// default arm of the state case can never be taken.
// line 41: default: state_next = `ZDMA_HS_IDLE;
coverage_off -file "rtl/zdma_req_hs.v" -lines 41

// no points: rtl/zdma_chan.v: instances and their wiring only, no procedural block
// no points: rtl/zdma_top.v: instances, continuous assignments and the frozen-pin wiring only
// no branch points: rtl/zdma_ahb_mux.v: an AND-OR multiplexer in one loop, no decision
