# Line, branch and cover-point coverage of the RTL, merged from the data of the top-level runs

COV_BUILD := $(BUILD)/coverage
COV_MIN   := 90

.PHONY: coverage

# Every run of the test list must have written its data file. A listed known failure that stops
# on an assertion writes none; it is named and left out.
coverage: $(DV_RESULTS)
	@mkdir -p $(COV_BUILD)
	@for name in $(DV_TESTS); do test -s $(DV_RUN)/$$name.dat && continue; \
	  if grep -q "^$$name[[:space:]]" $(DV_KNOWN); then \
	    echo "coverage: $$name (known failure) wrote no data and is not counted"; \
	  else echo "coverage: $$name wrote no data"; exit 1; fi; done
	verilator_coverage -write $(COV_BUILD)/merged.dat $(DV_RUN)/*.dat
	verilator_coverage -write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	scripts/coverage_report.sh $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat $(COV_MIN)
