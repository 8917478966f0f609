# Register header against the register block

SHELL := /bin/bash

ROOT  ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/regmap
SEED  ?= 1
CC    ?= gcc

VFLAGS = --binary --timing --assert --x-assign unique --x-initial unique --timescale 1ns/1ps \
         -Wno-SYMRSVDWORD

# Start from a random initial state drawn from the seed
RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: test
test:
	@mkdir -p $(BUILD)
	@echo "regmap: listing the offsets of sw/srr_regs.h"
	$(CC) -std=c99 -Wall -Wextra -Werror -I $(ROOT)/sw -o $(BUILD)/srr_regs_list \
	  $(ROOT)/dv/unit/regmap/srr_regs_list.c
	$(BUILD)/srr_regs_list > $(BUILD)/srr_regs_list.txt
	@echo "regmap: building"
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/regmap/tb.f --top-module srr_regmap_tb \
	  -Mdir $(BUILD) -o srr_regmap_tb >/dev/null
	@echo "regmap: reading every offset from a random initial state"
	set -o pipefail; $(BUILD)/srr_regmap_tb +list=$(BUILD)/srr_regs_list.txt $(RANDOM_INIT) | \
	  tee $(BUILD)/run.log
	grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/run.log
