# Line, branch and cover-point coverage of the RTL, merged from the data of the top-level runs

COV_BUILD := $(BUILD)/coverage
COV_MIN   := 90

.PHONY: coverage

# Every run of the test list must have written its data file
coverage: $(DV_RESULTS)
	@mkdir -p $(COV_BUILD)
	@for name in $(DV_TESTS); do test -s $(DV_RUN)/$$name.dat || \
	  { echo "coverage: $$name wrote no data"; exit 1; }; done
	verilator_coverage -write $(COV_BUILD)/merged.dat $(addprefix $(DV_RUN)/,$(addsuffix .dat,$(DV_TESTS)))
	verilator_coverage -write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	scripts/coverage_report.sh $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat $(COV_MIN)
