# Tag checker self-test unit test

SHELL := /bin/bash

ROOT   ?= $(abspath ../../..)
BUILD  ?= $(ROOT)/build/unit/tagselftest
SEED   ?= 1
DEPTHS ?= 128 32

# The run is short, so the model is compiled without optimization
OPT_FAST ?= -O0

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test: $(addprefix run-,$(DEPTHS))

run-%:
	@echo "tagselftest: building with JournalDepth=$*"
	@mkdir -p $(BUILD)/depth$*
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/tagselftest/tb.f \
	  --top-module srr_tag_selftest_tb -GJournalDepth=$* -Mdir $(BUILD)/depth$* \
	  -o srr_tag_selftest_tb >/dev/null
	+$(MAKE) -s --no-print-directory -C $(BUILD)/depth$* -f Vsrr_tag_selftest_tb.mk \
	  OPT_FAST=$(OPT_FAST) >/dev/null
	@echo "tagselftest: running JournalDepth=$* from a random initial state"
	set -o pipefail; $(BUILD)/depth$*/srr_tag_selftest_tb \
	  +steps=$(ROOT)/dv/tests/cases/tag_selftest_steps.txt $(RANDOM_INIT) | \
	  tee $(BUILD)/depth$*/run.log
	grep -q "tagselftest: PASS" $(BUILD)/depth$*/run.log
