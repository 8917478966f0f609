# Device replay entry unit test

SHELL := /bin/bash

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/replay

# The restore record's abort field matches a C++ name, which Verilator renames safely
VFLAGS = --binary --timing --assert --timescale 1ns/1ps -Wno-SYMRSVDWORD

.PHONY: test
test:
	@echo "replay: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/replay/tb.f --top-module srr_device_replay_tb \
	  -Mdir $(BUILD) -o srr_device_replay_tb >/dev/null
	@echo "replay: running"
	set -o pipefail; $(BUILD)/srr_device_replay_tb | tee $(BUILD)/run.log
	grep -q ", 0 failed" $(BUILD)/run.log
