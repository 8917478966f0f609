# Sioule-RRU build and test

SHELL       := /bin/bash
ROOT        := $(abspath .)
BUILD       ?= $(ROOT)/build
JOBS        ?= $(shell nproc)
export TMPDIR ?= /tmp

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE_FMT ?= verible-verilog-format

RTL_F       := rtl/srr.f
SVA_F       := rtl/sva/srr_sva.f
RTL_SRC     := $(shell sed -e 's/\#.*//' -e '/^\s*$$/d' $(RTL_F))
SVA_SRC     := $(shell sed -e 's/\#.*//' -e '/^\s*$$/d' $(SVA_F))
SV_FILES    := $(shell git ls-files '*.sv' 2>/dev/null)

# Shipped builds: the full-size block and the reduced journal used for layout
LAYOUT_DEPTH := 32

.PHONY: all lint lint-verilator lint-slang lint-format elab test unit-test top-test \
        perf model synth pnr clean

all: lint elab test

# Lint
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@echo "lint: verilator -Wall, JournalDepth=128 and $(LAYOUT_DEPTH)"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module srr_top
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module srr_top \
	  -GJournalDepth=$(LAYOUT_DEPTH)
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) -f $(SVA_F) \
	  --top-module srr_top --assert

lint-slang:
	@echo "lint: slang, JournalDepth=128 and $(LAYOUT_DEPTH)"
	$(SLANG) -f $(RTL_F) --top srr_top -Werror
	$(SLANG) -f $(RTL_F) --top srr_top -Werror -G JournalDepth=$(LAYOUT_DEPTH)
	$(SLANG) -f $(RTL_F) -f $(SVA_F) --top srr_top -Werror

lint-format:
	@echo "lint: verible format check"
	@fail=0; for f in $(SV_FILES); do \
	  $(VERIBLE_FMT) --flagfile=.verible-format --verify $$f >/dev/null 2>&1 || \
	    { echo "needs formatting: $$f"; fail=1; }; \
	done; exit $$fail

# Elaboration checks: latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	scripts/elab_check.sh $(BUILD)/elab 128
	scripts/elab_check.sh $(BUILD)/elab $(LAYOUT_DEPTH)

# Tests
test: unit-test top-test

include dv/unit/unit.mk
include dv/dv.mk
include dv/formal/formal.mk

# Protocol models (outside CI)
model:
	@mkdir -p $(BUILD)/model
	scripts/run_models.sh $(BUILD)/model

# Synthesis and layout (outside CI)
synth:
	$(MAKE) -C syn synth BUILD=$(BUILD)/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(BUILD)/pnr

clean:
	rm -rf $(BUILD)
