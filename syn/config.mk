# Sioule-RRU on IHP SG13G2 with the OpenROAD flow

export DESIGN_NAME     = srr_top
export DESIGN_NICKNAME = srr_top
export PLATFORM        = ihp-sg13g2

SRR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM     := RM_IHPSG13_1P_64x64_c2_bm_bist

export VERILOG_FILES = $(addprefix $(SRR_ROOT)/,$(shell sed -e 's/\#.*//' -e '/^\s*$$/d' \
                         $(SRR_ROOT)/rtl/srr.f)) $(SRR_ROOT)/syn/cells_blackbox.v
export VERILOG_DEFINES = -D SRR_USE_MACROS
export SDC_FILE        = $(SRR_ROOT)/syn/constraint.sdc

# Journal depth: 128 for synthesis and timing, reduced for layout
SRR_JOURNAL_DEPTH ?= 128
export VERILOG_TOP_PARAMS = JournalDepth $(SRR_JOURNAL_DEPTH)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export CORNERS            = slow fast

# Journal data macros
export ADDITIONAL_LEFS       = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS  = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS   = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS  = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS        = $(SRAM_DIR)/gds/$(SRAM).gds
export LOAD_ADDITIONAL_FILES = 0

export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
