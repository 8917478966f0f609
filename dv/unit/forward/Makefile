# Load forwarding unit test

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/forward
SEED  ?= 1
DEPTH ?= 128

# The model is compiled with -O1, which builds as fast as the default -Os and runs faster. Verilator's
# DFG pass renames its temporaries after any RTL change, so it is off to let a mutant build take the
# unchanged objects from ccache.
OPT_FAST ?= -O1

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "forward: building with JournalDepth=$(DEPTH)"
	@mkdir -p $(BUILD)/$(DEPTH)
	cd $(ROOT) && verilator $(VFLAGS) -GDepth=$(DEPTH) -f dv/unit/forward/tb.f \
	  --top-module srr_forward_tb -Mdir $(BUILD)/$(DEPTH) -o srr_forward_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD)/$(DEPTH) -f Vsrr_forward_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "forward: running with seed $(SEED) from a random initial state"
	$(BUILD)/$(DEPTH)/srr_forward_tb +seed=$(SEED) $(RANDOM_INIT) | tee $(BUILD)/$(DEPTH)/run.log
	grep -q "forward: PASS" $(BUILD)/$(DEPTH)/run.log
