# Drain engine and memory port unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/drain
SEED  ?= 1
DEPTH ?= 128

# The run is short, so the model is compiled without optimization. Verilator's DFG pass renames
# its temporaries after any RTL change, so it is off to let a mutant build take the unchanged
# objects from ccache.
OPT_FAST ?= -O0

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "drain: building with JournalDepth $(DEPTH)"
	@mkdir -p $(BUILD)/$(DEPTH)
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/drain/tb.f --top-module srr_drain_tb \
	  -GJournalDepth=$(DEPTH) -Mdir $(BUILD)/$(DEPTH) -o srr_drain_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD)/$(DEPTH) -f Vsrr_drain_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "drain: running with seed $(SEED) from a random initial state"
	$(BUILD)/$(DEPTH)/srr_drain_tb +seed=$(SEED) $(RANDOM_INIT) | tee $(BUILD)/$(DEPTH)/run.log
	grep -q "drain: PASS" $(BUILD)/$(DEPTH)/run.log
