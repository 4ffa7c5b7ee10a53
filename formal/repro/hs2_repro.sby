# The documents' table (Formal for Post-Silicon Debug, section "Which Observation Mattered"), one
# task per row. own_notes runs the fixture's own lab-note block without the bench, to cross-check
# the bench; unfixed_pdr is the bench's control: the same assert must fail on the unfixed module.
[tasks]
own_notes cover own
lab_cover cover unfixed lab
free_cover cover unfixed
nogate_cover cover unfixed nogate
noabort_cover cover unfixed lab noabort
fixed_cover cover fixed lab
fixed_pdr pdr fixed lab
fixed_k4 k4 fixed lab
fixed_pdr_free pdr fixed
unfixed_pdr pdr unfixed lab

[options]
cover: mode cover
cover: depth 40
pdr: mode prove
k4: mode prove
k4: depth 4

[engines]
cover: smtbmc yices
k4: smtbmc yices
pdr: abc pdr

[script]
own: read_verilog -formal -sv hs2.v
own: prep -top hs2
unfixed: read_verilog hs2.v
fixed: read_verilog hs2_fixed.v
--pycode-begin--
if "own" not in tags:
  defines = ["-DHS2_REPRO_DUT=" + ("hs2_fixed" if "fixed" in tags else "hs2")]
  if "lab" in tags: defines.append("-DENV_LAB")
  if "nogate" in tags: defines.append("-DENV_NO_GATING")
  if "noabort" in tags: defines.append("-DENV_NO_ABORT")
  if "pdr" in tags or "k4" in tags: defines.append("-DCHECK_PROVE")
  output("read_verilog -formal -sv " + " ".join(defines) + " hs2_repro_bench.sv")
  output("prep -top hs2_repro_bench")
--pycode-end--

[files]
tests/fixtures/hs2.v
tests/fixtures/hs2_fixed.v
formal/repro/hs2_repro_bench.sv
