# Unit testbenches: every folder under dv/unit with a Makefile that has a test target

UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/Makefile)))
UNIT_NAMES := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))

# Every bench stops itself through its own cycle watchdog or a bounded stimulus loop. The
# wall-clock limit only ends a hung process, so it is set far above the slowest unit, the journal
# bench, which took 187 s of CPU time to build and run on a heavily loaded machine.
UNIT_TIMEOUT ?= 1800

.PHONY: unit-test $(addprefix unit-,$(UNIT_NAMES))

unit-test: $(addprefix unit-,$(UNIT_NAMES))
	@echo "unit: $(words $(UNIT_NAMES)) unit testbenches passed: $(UNIT_NAMES)"

$(addprefix unit-,$(UNIT_NAMES)): unit-%:
	@echo "unit: $*"
	@mkdir -p $(BUILD)/unit/$*
	timeout $(UNIT_TIMEOUT) $(MAKE) --no-print-directory -C dv/unit/$* test ROOT=$(ROOT) \
	  BUILD=$(BUILD)/unit/$* || \
	  { status=$$?; [ $$status -ne 124 ] || \
	    echo "unit: $* stopped by the wall-clock limit of $(UNIT_TIMEOUT) s"; exit $$status; }
