# Register checkpoint unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/checkpoint
SEED  ?= 1

# The run is short, so the model is compiled without optimization. Verilator's DFG pass renames
# its temporaries after any RTL change, so it is off to let a mutant build take the unchanged
# objects from ccache.
OPT_FAST ?= -O0

# The restore record's abort field matches a C++ name, which Verilator renames safely.
# The testbench writes upsets straight into the slot flops, a second writer by design.
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         -Wno-SYMRSVDWORD -Wno-MULTIDRIVEN

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "checkpoint: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/checkpoint/tb.f \
	  --top-module srr_checkpoint_tb -Mdir $(BUILD) -o srr_checkpoint_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD) -f Vsrr_checkpoint_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "checkpoint: running with seed $(SEED) from a random initial state"
	$(BUILD)/srr_checkpoint_tb +seed=$(SEED) $(RANDOM_INIT) | tee $(BUILD)/run.log
	grep -q "checkpoint: PASS" $(BUILD)/run.log

