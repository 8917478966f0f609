# Gate-level checks of the synthesized netlist (outside CI)

GL_NETLIST  ?= $(BUILD)/syn/results/ihp-sg13g2/srr_top/base/1_2_yosys.v
GL_BUILD    := $(BUILD)/gl
GL_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GL_CELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GL_SRAM_V   := $(GL_SRAM_DIR)/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
               $(GL_SRAM_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
GL_CELL_V   := $(GL_CELL_DIR)/verilog/sg13g2_stdcell.v $(GL_CELL_DIR)/verilog/sg13g2_udp.v
GL_CELL_LIB := $(GL_CELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
IVERILOG    ?= iverilog
GL_TIMEOUT  ?= 7200
VVP         ?= vvp

.PHONY: gl-reset gl-program

# Fail when there is no netlist, instead of building one behind the user's back
$(GL_NETLIST):
	@echo "gl: FAILED, no netlist at $@ (run make synth first)"; exit 1

# Reset from unknown state in Icarus, with the PDK's cell and SRAM models
GL_RESET_SIM := $(GL_BUILD)/reset/srr_gl_reset

$(GL_RESET_SIM): $(GL_NETLIST) dv/gl/srr_gl_reset_tb.sv rtl/srr_pkg.sv
	@mkdir -p $(dir $@)
	@echo "gl-reset: compiling $(GL_NETLIST) with Icarus"
	$(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -s srr_gl_reset_tb -o $@ \
	  rtl/srr_pkg.sv dv/gl/srr_gl_reset_tb.sv $(GL_NETLIST) $(GL_SRAM_V) $(GL_CELL_V)

gl-reset: $(GL_RESET_SIM)
	@echo "gl-reset: running"
	set -o pipefail; $(VVP) -n $(GL_RESET_SIM) | tee $(GL_BUILD)/reset/gl_reset.log
	@grep -q '^gl-reset: PASSED' $(GL_BUILD)/reset/gl_reset.log

# One run of the test list on the netlist in Verilator. Verilator cannot read the PDK's cell
# models, which use primitives, so the cells come from the Liberty file through Yosys.
GL_TEST       ?= sort_lockstep
GL_ARGS       := $(shell sed -e 's/\#.*//' $(DV_TEST_LIST) | awk '$$1 == "$(GL_TEST)" { $$1 = ""; print }')
GL_PROGRAMS   := $(foreach arg,$(filter +prog%,$(GL_ARGS)),$(basename $(lastword $(subst =, ,$(arg)))))
GL_CASE_FILES := $(foreach name,$(GL_PROGRAMS),$(addprefix $(DV_CASES)/$(name),.hex .sym .golden))
GL_SIM_DIR    := $(GL_BUILD)/sim
GL_SIM        := $(GL_SIM_DIR)/Vsrr_tb_top
GL_CELLS      := $(GL_BUILD)/sg13g2_cells.v
GL_TB_SRC     := dv/tb/srr_tb_pkg.sv dv/tb/srr_core_model.sv dv/tb/srr_axi_mem.sv \
                 dv/tb/srr_periph_model.sv dv/tb/srr_apb_master.sv dv/tb/srr_ref_model.sv \
                 dv/tb/srr_tb_top.sv
GL_VFLAGS     := --cc --exe --main --timing --assert --timescale 1ns/1ps --top-module srr_tb_top \
                 --output-split 3000 --output-split-cfuncs 300 -DSRR_GATE_LEVEL -DFUNCTIONAL \
                 -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Idv/tb -Mdir $(GL_SIM_DIR) \
                 -o Vsrr_tb_top

$(GL_CELLS): $(GL_CELL_LIB)
	@mkdir -p $(dir $@)
	@echo "gl-program: writing the cell models from $(notdir $<)"
	TMPDIR=/tmp $(YOSYS) -q -p "read_liberty -ignore_miss_func $<; write_verilog -noattr $@"

$(GL_SIM): $(GL_NETLIST) $(GL_CELLS) dv/gl/sg13g2_lgcp_1.v rtl/srr_pkg.sv $(GL_TB_SRC)
	@mkdir -p $(GL_SIM_DIR)
	@echo "gl-program: building the testbench on $(GL_NETLIST) with Verilator"
	$(VERILATOR) $(GL_VFLAGS) dv/tb/srr_tb.vlt rtl/srr_pkg.sv $(GL_TB_SRC) $(GL_NETLIST) \
	  $(GL_CELLS) dv/gl/sg13g2_lgcp_1.v $(GL_SRAM_V) > $(GL_SIM_DIR)/verilator.log 2>&1 || \
	  { tail -20 $(GL_SIM_DIR)/verilator.log; exit 1; }
	+$(MAKE) --no-print-directory -s -C $(GL_SIM_DIR) -f Vsrr_tb_top.mk > $(GL_SIM_DIR)/build.log

gl-program: $(GL_SIM) $(GL_CASE_FILES)
	@test -n "$(GL_ARGS)" || { echo "gl-program: FAILED, no run $(GL_TEST) in $(DV_TEST_LIST)"; exit 1; }
	@echo "gl-program: running $(GL_TEST) on the netlist ($(GL_ARGS))"
	set -o pipefail; cd $(DV_CASES) && timeout $(GL_TIMEOUT) $(GL_SIM) $(GL_ARGS) 2>&1 | \
	  tee $(GL_BUILD)/$(GL_TEST).log
	@grep -q '^1 passed, 0 failed$$' $(GL_BUILD)/$(GL_TEST).log
