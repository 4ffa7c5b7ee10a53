# Clock-gating controller bench. Single-clock tasks (sc): the controller with the gate's cycle-level
# abstraction, abc pdr at DIV 1, 2, 3, 8 x IDLE_CYC 1, 3, 16, k-induction where it closes, and
# cover runs. Multiclock tasks (mc): the controller with the gate's latch model, and the gate alone.
[tasks]
prove_d1_i1_pdr d1i1 sc ctl pdr
prove_d1_i3_pdr d1i3 sc ctl pdr
prove_d1_i16_pdr d1i16 sc ctl pdr
prove_d2_i1_pdr d2i1 sc ctl pdr
prove_d2_i3_pdr d2i3 sc ctl pdr
prove_d2_i16_pdr d2i16 sc ctl pdr
prove_d3_i1_pdr d3i1 sc ctl pdr
prove_d3_i3_pdr d3i3 sc ctl pdr
prove_d3_i16_pdr d3i16 sc ctl pdr
prove_d8_i1_pdr d8i1 sc ctl pdr
prove_d8_i3_pdr d8i3 sc ctl pdr
prove_d8_i16_pdr d8i16 sc ctl pdr
prove_d1_i3_kind d1i3 sc ctl kind
prove_d2_i3_kind d2i3 sc ctl kind
prove_d3_i3_kind d3i3 sc ctl kind
prove_d8_i3_kind d8i3 sc ctl kind
prove_d2_i16_kind d2i16 sc ctl kind
cover_d1_i1 d1i1 sc ctl cover
cover_d1_i3 d1i3 sc ctl cover
cover_d1_i16 d1i16 sc ctl cover
cover_d2_i1 d2i1 sc ctl cover
cover_d2_i3 d2i3 sc ctl cover
cover_d2_i16 d2i16 sc ctl cover
cover_d3_i1 d3i1 sc ctl cover
cover_d3_i3 d3i3 sc ctl cover
cover_d3_i16 d3i16 sc ctl cover
cover_d8_i1 d8i1 sc ctl cover
cover_d8_i3 d8i3 sc ctl cover
cover_d8_i16 d8i16 sc ctl cover
prove_mc_d1_i1_pdr d1i1mc mc ctl pdr
prove_mc_d2_i3_pdr d2i3mc mc ctl pdr
prove_mc_d8_i3_pdr d8i3mc mc ctl pdr
cover_mc_d2_i3 d2i3mc mc ctl cover
prove_gate_pdr gate mc pdr
cover_gate gate mc cover

[options]
pdr: mode prove
kind: mode prove
cover: mode cover
mc: multiclock on
# k-induction depth: IDLE_CYC + 2 * DIV + 4, past the longest stretch (an idle count, then a DIV
# period) in which the checker's helper registers and the design's counters could disagree.
prove_d1_i3_kind: depth 9
prove_d2_i3_kind: depth 11
prove_d3_i3_kind: depth 13
prove_d8_i3_kind: depth 23
prove_d2_i16_kind: depth 24
# Cover depth: reset, IDLE_CYC quiet cycles, then two DIV periods and a few cycles of slack;
# a multiclock step is half a cycle or less.
cover_d1_i1: depth 16
cover_d1_i3: depth 18
cover_d1_i16: depth 31
cover_d2_i1: depth 19
cover_d2_i3: depth 21
cover_d2_i16: depth 34
cover_d3_i1: depth 22
cover_d3_i3: depth 24
cover_d3_i16: depth 37
cover_d8_i1: depth 37
cover_d8_i3: depth 39
cover_d8_i16: depth 52
cover_mc_d2_i3: depth 40
cover_gate: depth 12
timeout 600

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
d1i1: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=1 -G IDLE_CYC=1 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d1i3: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=1 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d1i16: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=1 -G IDLE_CYC=16 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d2i1: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=2 -G IDLE_CYC=1 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d2i3: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=2 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d2i16: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=2 -G IDLE_CYC=16 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d3i1: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=3 -G IDLE_CYC=1 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d3i3: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=3 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d3i16: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=3 -G IDLE_CYC=16 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d8i1: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=8 -G IDLE_CYC=1 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d8i3: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=8 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d8i16: read_slang -D ZDMA_CG_GATE_ABSTRACT -G DIV=8 -G IDLE_CYC=16 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate_cycle.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d1i1mc: read_slang -D FORMAL -G DIV=1 -G IDLE_CYC=1 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d2i3mc: read_slang -D FORMAL -G DIV=2 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
d8i3mc: read_slang -D FORMAL -G DIV=8 -G IDLE_CYC=3 --top zdma_cg_ctl_fv zdma_cg_ctl.v zdma_clock_gate.v zdma_cg_ctl_chk.sv zdma_cg_ctl_fv.sv
ctl: prep -top zdma_cg_ctl_fv
gate: read_slang --top zdma_clock_gate_fv zdma_clock_gate.v zdma_clock_gate_fv.sv
gate: prep -top zdma_clock_gate_fv

[files]
rtl/zdma_cg_ctl.v
rtl/zdma_clock_gate.v
sva/zdma_cg_ctl_chk.sv
formal/cg_ctl/zdma_cg_ctl_fv.sv
formal/cg_ctl/zdma_clock_gate_cycle.v
formal/cg_ctl/zdma_clock_gate_fv.sv
