MUTANTS_TABLE   ?= dv/mutants/mutants.tsv
MUTANTS_SETTLED ?= dv/mutants/settled.tsv
MUTANTS_DIR     := $(BUILD)/mutants
MUTANTS_JOBS    ?= 0
MUTANTS_BUILD_JOBS ?= 0
MUTANTS_KNOWN   ?= dv/mutants/known_issues.tsv
MUTANTS_ROWS    ?=

.PHONY: mutants mutants-equiv

# Rows listed as known issues are reported but not run, so they do not fail
# the step; every other row must be killed or settled. MUTANTS_ROWS names the
# rows to run, default all. The binary32 bench takes its vectors from this
# tree's build, because they depend on no RTL.
mutants: fp32-vectors
	@awk -F '\t' '{print "known issue, not run: " $$1 ": " $$2}' $(MUTANTS_KNOWN)
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS_TABLE) --settled $(MUTANTS_SETTLED) \
	  --work $(MUTANTS_DIR) --jobs $(MUTANTS_JOBS) --build-jobs $(MUTANTS_BUILD_JOBS) \
	  --fp32-vectors $(abspath $(FP32_TB_VECTORS)) \
	  $$(awk -F '\t' -v known=$(MUTANTS_KNOWN) -v rows="$(MUTANTS_ROWS)" \
	    'BEGIN {n = split(rows, list, " "); for (i = 1; i <= n; i++) want[list[i]] = 1} \
	     FILENAME == known {open[$$1] = 1; next} FNR > 1 && !($$1 in open) && (n == 0 || $$1 in want) {print $$1}' \
	    $(MUTANTS_KNOWN) $(MUTANTS_TABLE))

# Equivalence proofs of the survivors that the settled list marks as proved.
# A row proved on the reduced unit compares the unit's own logic only. A row
# proved by the unit's miter holds only under the rules that the miter assumes,
# and a checker asserts each of them in simulation.
mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --table $(MUTANTS_TABLE) --work $(BUILD)/mutants-equiv \
	  --reduced "$$(awk -F '\t' '$$2 ~ /^proved equivalent on the reduced unit/ {print $$1}' $(MUTANTS_SETTLED) | paste -sd,)" \
	  --miter "$$(awk -F '\t' '$$2 ~ /^proved equivalent by the unit.s miter/ {print $$1}' $(MUTANTS_SETTLED) | paste -sd,)" \
	  $$(awk -F '\t' '$$2 ~ /^proved equivalent/ {print $$1}' $(MUTANTS_SETTLED))
