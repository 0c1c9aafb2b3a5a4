MUTANTS_TABLE   ?= dv/mutants/mutants.tsv
MUTANTS_SETTLED ?= dv/mutants/settled.tsv
MUTANTS_DIR     := $(BUILD)/mutants
MUTANTS_JOBS    ?= 0
MUTANTS_BUILD_JOBS ?= 0
MUTANTS_KNOWN   ?= dv/mutants/known_issues.tsv

.PHONY: mutants mutants-equiv

# Rows listed as known issues are reported but not run, so they do not fail
# the step; every other row must be killed or settled.
mutants:
	@awk -F '\t' '{print "known issue, not run: " $$1 ": " $$2}' $(MUTANTS_KNOWN)
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS_TABLE) --settled $(MUTANTS_SETTLED) \
	  --work $(MUTANTS_DIR) --jobs $(MUTANTS_JOBS) --build-jobs $(MUTANTS_BUILD_JOBS) \
	  $$(awk -F '\t' -v known=$(MUTANTS_KNOWN) 'FILENAME == known {open[$$1] = 1; next} FNR > 1 && !($$1 in open) {print $$1}' \
	    $(MUTANTS_KNOWN) $(MUTANTS_TABLE))

# Equivalence proofs of the survivors that the settled list marks as proved.
# A row proved on the reduced unit compares the unit's own logic only.
mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --table $(MUTANTS_TABLE) --work $(BUILD)/mutants-equiv \
	  --reduced "$$(awk -F '\t' '$$2 ~ /^proved equivalent on the reduced unit/ {print $$1}' $(MUTANTS_SETTLED) | paste -sd,)" \
	  $$(awk -F '\t' '$$2 ~ /^proved equivalent/ {print $$1}' $(MUTANTS_SETTLED))
