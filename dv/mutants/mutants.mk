# Mutation testing: every row of the table against its unit test

MUTANTS_TABLE   := dv/mutants/mutants.tsv
MUTANTS_BUILD   := $(BUILD)/mutants
# A mutated bench still stops at its own cycle watchdog, so the wall-clock limit only ends a hung
# build or run. It matches the limit of an unmutated unit, whose build and run it repeats.
MUTANTS_TIMEOUT ?= $(UNIT_TIMEOUT)
MUTANTS_IDS     := $(shell awk -F'\t' '/^M[0-9]/ { print $$1 }' $(MUTANTS_TABLE))
MUTANTS_RESULTS := $(addprefix $(MUTANTS_BUILD)/,$(addsuffix .result,$(MUTANTS_IDS)))

.PHONY: mutants mutants-force

mutants: $(MUTANTS_RESULTS)
	@echo "mutants: judging $(words $(MUTANTS_IDS)) rows"
	python3 scripts/mutants.py judge $(MUTANTS_BUILD)

# Start a row once the unmutated test of its unit has passed
define MUTANT_RULE
$(MUTANTS_BUILD)/$(1).result: unit-$(2) mutants-force
	@mkdir -p $(MUTANTS_BUILD)
	+python3 scripts/mutants.py run $(1) $(MUTANTS_BUILD) $(MUTANTS_TIMEOUT)
endef
$(foreach row,$(MUTANTS_IDS),$(eval $(call MUTANT_RULE,$(row),$(shell \
  awk -F'\t' '$$1 == "$(row)" { print $$2 }' $(MUTANTS_TABLE)))))
