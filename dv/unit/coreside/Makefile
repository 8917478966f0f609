# Core ports, lockstep AXI and commit interface unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/coreside
SEED  ?= 1

# The run is short, so the model is compiled without optimization. Verilator's DFG pass renames
# its temporaries after any RTL change, so it is off to let a mutant build take the unchanged
# objects from ccache.
OPT_FAST ?= -O0

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         --timescale 1ns/1ps -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "coreside: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/coreside/tb.f --top-module srr_coreside_tb \
	  -Mdir $(BUILD) -o srr_coreside_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD) -f Vsrr_coreside_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "coreside: running with seed $(SEED) from a random initial state"
	$(BUILD)/srr_coreside_tb +seed=$(SEED) $(RANDOM_INIT) | tee $(BUILD)/run.log
	grep -q "coreside: PASS" $(BUILD)/run.log
