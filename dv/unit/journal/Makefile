# Store journal unit test

ROOT   ?= $(abspath ../../..)
BUILD  ?= $(ROOT)/build/unit/journal
SEED   ?= 1
CYCLES ?= 20000
DEPTHS ?= 128

# The restore record's abort field matches a C++ name, which Verilator renames safely. The
# testbench flips tag flops to inject upsets, which Verilator reports as a second driver.
VFLAGS = --cc --exe --main --timing --assert -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN

.PHONY: test
test: $(addprefix run-,$(DEPTHS))

run-%:
	@echo "journal: building with JournalDepth=$*"
	@mkdir -p $(BUILD)/depth$*
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/journal/tb.f --top-module srr_journal_tb \
	  -GJournalDepth=$* -Mdir $(BUILD)/depth$* -o srr_journal_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD)/depth$* -f Vsrr_journal_tb.mk >/dev/null
	@echo "journal: running JournalDepth=$* with seed $(SEED)"
	$(BUILD)/depth$*/srr_journal_tb +seed=$(SEED) +cycles=$(CYCLES) | tee $(BUILD)/depth$*/run.log
	grep -q "journal: PASS" $(BUILD)/depth$*/run.log
