# formal/repro build rules: the documents' table reproduced on their own module, row by row.
FORMAL_TARGETS += formal-repro
FORMAL_CI_TARGETS += formal-repro
.PHONY: formal-repro
formal-repro:
	formal/repro/run_repro.sh $(BUILD)/formal-eqy/repro
