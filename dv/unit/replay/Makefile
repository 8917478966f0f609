# Device replay entry unit test

SHELL := /bin/bash

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/replay
SEED  ?= 1

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = --binary --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps \
         -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@echo "replay: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/replay/tb.f --top-module srr_device_replay_tb \
	  -Mdir $(BUILD) -o srr_device_replay_tb >/dev/null
	@echo "replay: running from a random initial state"
	set -o pipefail; $(BUILD)/srr_device_replay_tb $(RANDOM_INIT) | tee $(BUILD)/run.log
	grep -q ", 0 failed" $(BUILD)/run.log
