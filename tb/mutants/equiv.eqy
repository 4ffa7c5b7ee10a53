# One mutated unit against the product's, with its submodules, at the unit's default parameters;
# run-mutant fills in the files. Registers are matched by name, so a fault that is harmless only
# in the states reachable from reset is not shown equivalent here.

[gold]
read_verilog -sv -I@INC@ @GOLD@
hierarchy -check -top @TOP@
proc
flatten
memory
opt_clean -purge

[gate]
read_verilog -sv -I@INC@ @GATE@
hierarchy -check -top @TOP@
proc
flatten
memory
opt_clean -purge

[strategy sat]
use sat
depth 5
