# Store journal unit test

ROOT   ?= $(abspath ../../..)
BUILD  ?= $(ROOT)/build/unit/journal
SEED   ?= 1
CYCLES ?= 20000
DEPTHS ?= 128 32

# The model is compiled with -O1, which builds in two thirds of the time of the default -Os and runs
# as fast. Verilator's DFG pass renames its temporaries after any RTL change, so it is off to let a
# mutant build take the unchanged objects from ccache.
OPT_FAST ?= -O1

# The restore record's abort field matches a C++ name, which Verilator renames safely. The
# testbench flips tag flops to inject upsets, which Verilator reports as a second driver.
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test: $(addprefix run-,$(DEPTHS))

run-%:
	@echo "journal: building with JournalDepth=$*"
	@mkdir -p $(BUILD)/depth$*
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/journal/tb.f --top-module srr_journal_tb \
	  -GJournalDepth=$* -Mdir $(BUILD)/depth$* -o srr_journal_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD)/depth$* -f Vsrr_journal_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "journal: running JournalDepth=$* with seed $(SEED) from a random initial state"
	$(BUILD)/depth$*/srr_journal_tb +seed=$(SEED) +cycles=$(CYCLES) $(RANDOM_INIT) | \
	  tee $(BUILD)/depth$*/run.log
	grep -q "journal: PASS" $(BUILD)/depth$*/run.log
