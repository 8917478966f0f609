# Mutation testing: every row of the table against its unit test

MUTANTS_TABLE   := dv/mutants/mutants.tsv
MUTANTS_JOBS    ?= $(JOBS)
MUTANTS_TIMEOUT ?= 1800

.PHONY: mutants

mutants:
	@echo "mutants: running $(MUTANTS_TABLE) on $(MUTANTS_JOBS) workers"
	@mkdir -p $(BUILD)/mutants
	python3 scripts/mutants.py --root $(ROOT) --table $(MUTANTS_TABLE) run --check \
	  --build $(BUILD)/mutants --jobs $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT)
