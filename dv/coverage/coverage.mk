# Line, branch and cover-point coverage of the RTL over the top-level runs

COV_BUILD    := $(BUILD)/coverage
COV_SIM_DIR  := $(COV_BUILD)/sim
COV_SIM      := $(COV_SIM_DIR)/Vsrr_tb_top
COV_RUN      := $(COV_BUILD)/run
COV_SRC      := dv/coverage/srr_cover_points.sv dv/coverage/coverage.vlt
COV_MIN      := 90
# The line counters split the core port's accept vectors, which Verilator then reports as a
# circular bit dependency; the normal build has no such warning
COV_VFLAGS   := $(filter-out -Mdir $(DV_SIM_DIR),$(DV_VFLAGS)) --coverage-line --coverage-user \
                -Wno-UNOPTFLAT

.PHONY: coverage

$(COV_SIM): $(RTL_F) $(SVA_F) $(RTL_SRC) $(SVA_SRC) $(DV_TB_SRC) $(COV_SRC)
	@mkdir -p $(COV_SIM_DIR)
	@echo "coverage: building the testbench with coverage"
	$(VERILATOR) $(COV_VFLAGS) -Mdir $(COV_SIM_DIR) $(DV_WAIVERS) dv/coverage/coverage.vlt -f $(RTL_F) -f $(SVA_F) \
	  $(DV_TB_SRC) dv/coverage/srr_cover_points.sv > $(COV_BUILD)/build.log 2>&1 || { tail -30 $(COV_BUILD)/build.log; exit 1; }

# Every run of the test list writes its own data file, then the files are merged and judged
coverage: $(COV_SIM) dv-programs dv-golden
	@rm -rf $(COV_RUN) && mkdir -p $(COV_RUN)
	@echo "coverage: running $(DV_TEST_LIST)"
	@sed -e 's/#.*//' -e '/^\s*$$/d' $(DV_TEST_LIST) | \
	  xargs -P $(JOBS) -L 1 sh -c 'name=$$0; cd $(DV_CASES) && timeout $(DV_TIMEOUT) $(COV_SIM) \
	    "$$@" +verilator+coverage+file+$(COV_RUN)/$$name.dat > $(COV_RUN)/$$name.log 2>&1; \
	    test -s $(COV_RUN)/$$name.dat || { echo "coverage: $$name wrote no data"; exit 1; }'
	verilator_coverage -write $(COV_BUILD)/merged.dat $(COV_RUN)/*.dat
	verilator_coverage -write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	scripts/coverage_report.sh $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat $(COV_MIN)
