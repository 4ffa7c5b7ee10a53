// Lint waivers of the gate-level build of zdma_top (synthesized netlist and the kit's cells).
`verilator_config
// The tie cell has a high and a low output; synthesis connects only the one it uses.
lint_off -rule PINMISSING -file "*/gls/zdma_top.v" -match "*missing pin: 'LO'*"
lint_off -rule PINMISSING -file "*/gls/zdma_top.v" -match "*missing pin: 'HI'*"
// The port abort keeps its name from the RTL; Verilator renames it in the C++ model, and the
// top-level harness uses the renamed member.
lint_off -rule SYMRSVDWORD -file "*/gls/zdma_top.v" -match "*'abort'*"
