MUTANT_BUILD := $(BUILD)/mutants

.PHONY: mutants

mutants:
	@mkdir -p $(MUTANT_BUILD)
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(MUTANT_BUILD) --jobs 4
