# Sequencer and register block unit test

SHELL := /bin/bash

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/sequencer
SEED  ?= 1

# The run is short, so the model is compiled without optimization. Verilator's DFG pass renames
# its temporaries after any RTL change, so it is off to let a mutant build take the unchanged
# objects from ccache.
OPT_FAST ?= -O0

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = -fno-dfg --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
         --timescale 1ns/1ps -Wno-SYMRSVDWORD -Wno-fatal

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "sequencer: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/sequencer/tb.f --top-module srr_sequencer_tb \
	  -Mdir $(BUILD) -o srr_sequencer_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD) -f Vsrr_sequencer_tb.mk OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "sequencer: running from a random initial state"
	set -o pipefail; $(BUILD)/srr_sequencer_tb $(RANDOM_INIT) | tee $(BUILD)/run.log
	grep -q ", 0 failed" $(BUILD)/run.log
