# formal/eqy build rules: eqy shows the pair at NREQ 1, GATE_DIV 2 equivalent to the documents'
# fixed module.
FORMAL_TARGETS += formal-eqy
FORMAL_CI_TARGETS += formal-eqy
.PHONY: formal-eqy
formal-eqy:
	formal/eqy/run_eqy.sh $(BUILD)/formal-eqy/eqy
