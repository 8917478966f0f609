# Unit testbenches: every folder under dv/unit with a Makefile that has a test target

UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
UNIT_NAMES := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))

.PHONY: unit-test $(addprefix unit-,$(UNIT_NAMES))

unit-test: $(addprefix unit-,$(UNIT_NAMES))
	@echo "unit: $(words $(UNIT_NAMES)) unit testbenches passed: $(UNIT_NAMES)"

$(addprefix unit-,$(UNIT_NAMES)): unit-%:
	@echo "unit: $*"
	@mkdir -p $(BUILD)/unit/$*
	$(MAKE) --no-print-directory -C dv/unit/$* test ROOT=$(ROOT) BUILD=$(BUILD)/unit/$*
