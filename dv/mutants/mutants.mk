MUTANTS_TABLE ?= dv/mutants/mutants.tsv
MUTANTS_DIR   := $(BUILD)/mutants

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANTS_TABLE) --work $(MUTANTS_DIR)
