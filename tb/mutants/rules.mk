# make mutants: each row of tb/mutants/mutants.tsv (one-line RTL faults, deliberate test bugs) is
# applied to its own copy of the tree, which builds the one binary that the row's test needs and
# runs that test; each binary is also built from an unchanged copy, where the tests must pass.
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 120
MUTANT_TABLE ?= tb/mutants/mutants.tsv
MUTANT_DIR := $(abspath $(BUILD))/mutants
MUTANT_IDS := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^\#/ && NF && $$8 != "equivalent" {print $$7}' \
  $(MUTANT_TABLE)))
# One product build of each binary that the table's tests run on, named by its path under BUILD.
MUTANT_BASES := $(sort $(shell for test in $(MUTANT_TESTS); do \
  grep -h "^$$test " tests/cases/*.list; done | \
  awk '{sub(/^[$$]BUILD\//, "", $$2); gsub(/\//, ".", $$2); print "base-" $$2}'))
MUTANT_RUNS := $(MUTANT_IDS) $(MUTANT_BASES)

# Classes: killed (a check, an assertion or the cycle watchdog failed), survived (the test passed,
# or it crashed, timed out or did not build), equivalent (eqy), waived (a survivor whose row
# gives the reason), error (a row that cannot be applied, or a test that fails on the product).
.PHONY: mutants mutant-runs
mutants:
	@start=$$(date +%s); rm -rf $(MUTANT_DIR); mkdir -p $(MUTANT_DIR); \
	$(MAKE) --no-print-directory -f tb/mutants/rules.mk -k -j$(MUTANT_JOBS) BUILD=$(BUILD) \
	  MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_TABLE=$(MUTANT_TABLE) mutant-runs; \
	awk -F'\t' -v dir=$(MUTANT_DIR) -v secs=$$(( $$(date +%s) - start )) ' \
	  function verdict(id,  line, f) { \
	    if ((getline line < (dir "/" id ".result")) <= 0) return "error\tno result"; \
	    split(line, f, "\t"); return f[2] "\t" f[3]; } \
	  /^#/ || !NF { next } \
	  { rows++; if (NF != 8) { print "ERROR row " $$1 ": " NF " fields, not 8"; bad++; next } \
	    if (seen[$$1]++) { print "ERROR row " $$1 " twice"; bad++ } \
	    pool[$$2]++; \
	    if ($$8 ~ /^waived: ./) waivers++; \
	    else if ($$8 != "kill" && $$8 != "equivalent") { \
	      print "ERROR row " $$1 ": disposition " $$8; bad++ } \
	    split(verdict($$1), v, "\t"); class = v[1]; \
	    if (class == "survived" && $$8 ~ /^waived/) class = "waived"; \
	    count[class]++; \
	    printf "%-4s %-22s %-5s %-34s %-10s %s\n", $$1, $$3, $$4, $$7, class, v[2] } \
	  END { \
	    n = split("$(MUTANT_BASES)", bases, " "); \
	    for (b = 1; b <= n; b++) { split(verdict(bases[b]), v, "\t"); \
	      if (v[1] != "pass") { print "ERROR " bases[b] ": " v[2]; bad++ } } \
	    if (rows != 30) { print "ERROR " rows " rows, not 30"; bad++ } \
	    if (pool["control"] != 15 || pool["other"] != 15) { \
	      print "ERROR pools not 15 control and 15 other"; bad++ } \
	    if (waivers > 2) { print "ERROR " waivers " waivers, at most 2"; bad++ } \
	    bad += count["error"]; \
	    printf "%d killed, %d survived, %d waived, %d equivalent\n", \
	      count["killed"], count["survived"], count["waived"], count["equivalent"]; \
	    printf "%d errors; %d s with MUTANT_JOBS=$(MUTANT_JOBS)\n", bad, secs; \
	    exit (bad > 0 || count["survived"] > 0) }' $(MUTANT_TABLE)

mutant-runs: $(patsubst %,$(MUTANT_DIR)/%.result,$(MUTANT_RUNS))

$(MUTANT_DIR)/%.result:
	@MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) tb/mutants/run-mutant $(MUTANT_TABLE) $* $(MUTANT_DIR)
	@cat $@

# The draw, made once on the final RTL: the candidate lines of the nine units in two pools, then
# 15 lines of each by shuf with a fixed random source (the table's header states the rule).
MUTANT_UNITS := rtl/zdma_arb.v rtl/zdma_req_hs.v rtl/zdma_chan.v rtl/zdma_chan_ctl.v \
  rtl/zdma_ahb_master.v rtl/zdma_buf.v rtl/zdma_ahb_mux.v rtl/zdma_hang_mon.v rtl/zdma_top.v
MUTANT_DRAW_DIR := $(BUILD)/mutants-draw
MUTANT_SKIP := begin|end|end else begin|else begin|endcase|endgenerate|generate|endmodule|\);
MUTANT_CONTROL := state|pending|gnt|grant|taken|cancel|abort|error|hready|hresp|hang|need|own|req
MUTANT_CONTROL += |request|busy|start|check|cg|step
.PHONY: mutants-draw
mutants-draw:
	@mkdir -p $(MUTANT_DRAW_DIR)
	@awk -v out=$(MUTANT_DRAW_DIR) ' \
	  FNR == 1 { header = 0; dflt = 0 } \
	  { code = $$0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$$/, "", code) } \
	  /^module / { header = 1 } \
	  header { if (code ~ /^\);$$/) header = 0; next } \
	  dflt { n = split(code, w, /[^A-Za-z_]+/); \
	    for (k = 1; k <= n; k++) { dflt += (w[k] == "begin") - (w[k] == "end") } next } \
	  code ~ /^default[ \t]*:/ { dflt = (code ~ /begin$$/); next } \
	  code == "" || code ~ /^($(MUTANT_SKIP))$$/ { next } \
	  code ~ /^(`include|always |\(\* unused \*\)$$)/ || code ~ /unused_|g_bad_|_illegal_/ { next } \
	  code ~ /^(reg|wire|integer|genvar)[ \t]/ && code !~ /=/ { next } \
	  code ~ /^zdma_[a-z_0-9]+ *(#\(|u_[a-z_0-9]+ *\()$$/ { next } \
	  code ~ /^\) *u_[a-z_0-9]+ *\($$/ { next } \
	  { ctl = 0; n = split(code, id, /[^A-Za-z_0-9]+/); \
	    for (k = 1; k <= n; k++) { \
	      if (id[k] ~ /^((CTL|MST|ZDMA_ARB|ZDMA_HS)_[A-Z]|(burst|tenure)_end$$)/) ctl = 1; \
	      m = split(tolower(id[k]), piece, "_"); \
	      for (q = 1; q <= m; q++) if (piece[q] ~ /^($(subst $() ,,$(MUTANT_CONTROL)))$$/) ctl = 1 } \
	    print FILENAME ":" FNR "\t" code > (out "/" (ctl ? "control" : "other") ".txt") }' \
	  $(MUTANT_UNITS)
	@for pool in control other; do \
	  echo "== $$pool: $$(wc -l <$(MUTANT_DRAW_DIR)/$$pool.txt) candidates, 15 drawn"; \
	  shuf -n 15 --random-source=<(yes zdma-mutants) $(MUTANT_DRAW_DIR)/$$pool.txt; done
