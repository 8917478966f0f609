# Hsiao encoder and decoder unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/hsiao
SEED  ?= 1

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
	@echo "hsiao: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/hsiao/tb.f --top-module srr_hsiao_tb \
	  -Mdir $(BUILD) -o srr_hsiao_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD) -f Vsrr_hsiao_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "hsiao: running with seed $(SEED) from a random initial state"
	$(BUILD)/srr_hsiao_tb +seed=$(SEED) $(RANDOM_INIT) | tee $(BUILD)/run.log
	grep -q "hsiao: PASS" $(BUILD)/run.log
