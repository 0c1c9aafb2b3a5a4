MUTANTS_TABLE   ?= dv/mutants/mutants.tsv
MUTANTS_SETTLED ?= dv/mutants/settled.tsv
MUTANTS_DIR     := $(BUILD)/mutants
MUTANTS_JOBS    ?= 0

.PHONY: mutants mutants-equiv

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS_TABLE) --settled $(MUTANTS_SETTLED) \
	  --work $(MUTANTS_DIR) --jobs $(MUTANTS_JOBS)

# Equivalence proofs of the survivors that the settled list marks as proved
mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --table $(MUTANTS_TABLE) --work $(BUILD)/mutants-equiv \
	  $$(awk -F '\t' '$$2 ~ /^proved equivalent/ {print $$1}' $(MUTANTS_SETTLED))
