# Top-level testbench: programs, golden state, simulator and runs

DV_BUILD     := $(BUILD)/dv
DV_CASES     := $(DV_BUILD)/cases
DV_SIM_DIR   := $(DV_BUILD)/sim
DV_SIM       := $(DV_SIM_DIR)/Vsrr_tb_top
DV_RUN       := $(DV_BUILD)/run
DV_CASE_DIR  := dv/tests/cases
DV_TEST_LIST := dv/tb/tests.list

# Every run stops itself at the bench's cycle watchdog (+timeout), so the wall-clock limit only
# ends a hung simulator. It must stay above the time the watchdog needs on a slow, loaded 2-core
# machine. The default of 2,000,000 cycles takes about 850 s of CPU time under load, and a run
# there may get less than half a core.
DV_TIMEOUT   ?= 3600

# Programs, each linked for both windows
RISCV_PREFIX ?= riscv64-unknown-elf-
DV_CFLAGS    := -march=rv32im -mabi=ilp32 -O2 -nostdlib -ffreestanding -static \
                -T $(DV_CASE_DIR)/link.ld -Wl,--no-warn-rwx-segments
DV_WINDOW_0  := 0x80000000
DV_WINDOW_1  := 0x80100000

DV_SOURCES   := $(filter-out %/crt0.S,$(wildcard $(DV_CASE_DIR)/*.c $(DV_CASE_DIR)/*.S))
DV_NAMES     := $(sort $(basename $(notdir $(DV_SOURCES))))
DV_NO_GOLDEN := $(sort $(basename $(notdir $(shell grep -l 'golden: none' $(DV_SOURCES) \
                  /dev/null 2>/dev/null))))
DV_OUTPUTS   := $(foreach name,$(DV_NAMES),$(foreach window,0 1,\
                  $(addprefix $(DV_CASES)/$(name)_$(window),.elf .hex .sym .dis)))
DV_GOLDEN    := $(foreach name,$(filter-out $(DV_NO_GOLDEN),$(DV_NAMES)),\
                  $(foreach window,0 1,$(DV_CASES)/$(name)_$(window).golden))

# Bench sources; the RTL comes from the shipped file lists
DV_TB_SRC    := dv/tb/srr_tb_pkg.sv dv/tb/srr_core_model.sv dv/tb/srr_axi_mem.sv \
                dv/tb/srr_periph_model.sv dv/tb/srr_apb_master.sv dv/tb/srr_ref_model.sv \
                dv/tb/srr_tests.sv dv/tb/srr_directed_tests.sv dv/tb/srr_upset_sites.sv \
                dv/tb/srr_campaign.sv dv/tb/srr_recovery_monitor.sv dv/tb/srr_tb_top.sv \
                dv/coverage/srr_cover_points.sv
DV_TB_INC    := $(wildcard dv/tb/*.svh)
DV_WAIVERS   := $(wildcard rtl/lint/waivers.vlt) dv/tb/srr_tb.vlt dv/coverage/coverage.vlt
# The bench always counts line and cover-point coverage, so that make coverage merges the data of
# the test runs instead of running them again. The line counters split the core port's accept
# vectors, which Verilator then reports as a circular bit dependency.
DV_VFLAGS    := --cc --exe --main --timing --assert --timescale 1ns/1ps --top-module srr_tb_top \
                --x-assign unique --x-initial unique --output-split 3000 --output-split-cfuncs 300 \
                --coverage-line --coverage-user -Wno-UNOPTFLAT \
                -Idv/tb -Mdir $(DV_SIM_DIR) -o Vsrr_tb_top

.PHONY: dv-programs dv-golden dv-sim dv-run top-test perf

# Start a run from a random initial state drawn from the first +seed of its plusargs, which the
# bench reads too, or from seed 1 like the bench when there is none
DV_RANDOM_INIT = +verilator+rand+reset+2 \
                 +verilator+seed+$$(echo " $(1) +seed=1" | grep -o " +seed=[0-9]*" | head -1 | cut -d= -f2)

dv-programs: $(DV_OUTPUTS) $(DV_CASES)/selftest_patterns.txt

dv-golden: $(DV_GOLDEN)

dv-sim: $(DV_SIM)

define DV_WINDOW_RULES
$(DV_CASES)/%_$(1).elf: $(DV_CASE_DIR)/%.c $(DV_CASE_DIR)/crt0.S $(DV_CASE_DIR)/link.ld
	@mkdir -p $(DV_CASES)
	$(RISCV_PREFIX)gcc $(DV_CFLAGS) -Wl,--defsym=__window_base=$(DV_WINDOW_$(1)) \
	  -o $$@ $(DV_CASE_DIR)/crt0.S $$<

$(DV_CASES)/%_$(1).elf: $(DV_CASE_DIR)/%.S $(DV_CASE_DIR)/crt0.S $(DV_CASE_DIR)/link.ld
	@mkdir -p $(DV_CASES)
	$(RISCV_PREFIX)gcc $(DV_CFLAGS) -Wl,--defsym=__window_base=$(DV_WINDOW_$(1)) \
	  -o $$@ $(DV_CASE_DIR)/crt0.S $$<
endef
$(foreach window,0 1,$(eval $(call DV_WINDOW_RULES,$(window))))

# Self-test pattern list, read by the registers test from the run folder
$(DV_CASES)/selftest_patterns.txt: $(DV_CASE_DIR)/selftest_patterns.txt
	@mkdir -p $(DV_CASES)
	cp $< $@

$(DV_CASES)/%.hex: $(DV_CASES)/%.elf
	$(RISCV_PREFIX)objcopy -O verilog $< $@

$(DV_CASES)/%.sym: $(DV_CASES)/%.elf
	$(RISCV_PREFIX)nm $< > $@

$(DV_CASES)/%.dis: $(DV_CASES)/%.elf
	$(RISCV_PREFIX)objdump -d $< > $@

$(DV_CASES)/%.golden: $(DV_CASES)/%.elf
	scripts/golden.py $< $@

.PRECIOUS: $(DV_CASES)/%.elf

# Simulator. The files that hold only test processes are compiled as slow code, without
# optimization. They are half of the C++ and most of its compile time at -Os, and a run spends
# well under 1% of its time in them. The rest stays at Verilator's -Os, because at -O1 the C++
# built in 12 instead of 16 CPU minutes but a run took 36% longer.
$(DV_SIM): $(RTL_F) $(SVA_F) $(RTL_SRC) $(SVA_SRC) $(DV_TB_SRC) $(DV_TB_INC)
	@mkdir -p $(DV_SIM_DIR)
	@echo "dv: building the testbench with Verilator"
	$(VERILATOR) $(DV_VFLAGS) $(DV_WAIVERS) -f $(RTL_F) -f $(SVA_F) $(DV_TB_SRC)
	scripts/cold_processes.sh $(DV_SIM_DIR) Vsrr_tb_top
	+$(MAKE) --no-print-directory -s -C $(DV_SIM_DIR) -f Vsrr_tb_top.mk > $(DV_SIM_DIR)/build.log

# One run: make dv-run TEST=name ARGS='+mode=split +prog0=...'
TEST ?= program
ARGS ?=
dv-run: $(DV_SIM) dv-programs dv-golden
	@mkdir -p $(DV_RUN)
	cd $(DV_CASES) && $(DV_SIM) +test=$(TEST) $(ARGS) $(call DV_RANDOM_INIT,$(ARGS)) 2>&1 | \
	  tee $(DV_RUN)/$(TEST).log
	@grep -q '^[0-9]* passed, 0 failed$$' $(DV_RUN)/$(TEST).log

# Every line of the test list as a target of its own, so that the runs share the make job slots
# with the other builds, then one summary line. A run named in the known-failure list is reported
# as KNOWN and does not fail the target; the list gives its reason.
DV_KNOWN   := dv/tb/known_failures.list
DV_TESTS   := $(shell sed -e 's/\#.*//' -e '/^\s*$$/d' $(DV_TEST_LIST) | cut -d' ' -f1)
DV_RESULTS := $(addprefix $(DV_RUN)/,$(addsuffix .result,$(DV_TESTS)))

.PHONY: dv-force

$(DV_RESULTS): $(DV_RUN)/%.result: $(DV_SIM) dv-programs dv-golden dv-force
	@mkdir -p $(DV_RUN)
	@args=$$(sed -e 's/#.*//' $(DV_TEST_LIST) | awk '$$1 == "$*" { $$1 = ""; print }'); \
	  TIMEFORMAT='%R %U %S'; \
	  { time (cd $(DV_CASES) && timeout $(DV_TIMEOUT) $(DV_SIM) $$args $(call DV_RANDOM_INIT,$$args) \
	    +verilator+coverage+file+$(DV_RUN)/$*.dat > $(DV_RUN)/$*.log 2>&1); } 2> $(DV_RUN)/$*.time; \
	  status=$$?; \
	  took=$$(awk '{ printf "%.0f s, %.0f s CPU", $$1, $$2 + $$3 }' $(DV_RUN)/$*.time); \
	  if [ $$status -eq 124 ]; then \
	    echo "dv: stopped by the wall-clock limit of $(DV_TIMEOUT) s" >> $(DV_RUN)/$*.log; \
	    took="$$took, wall-clock limit"; \
	  fi; \
	  if grep -q "^[0-9]* passed, 0 failed$$" $(DV_RUN)/$*.log; then \
	    echo "PASS $* ($$took)"; \
	  elif grep -q "^$*[[:space:]]" $(DV_KNOWN); then \
	    echo "KNOWN $* ($$took, known issue, see $(DV_KNOWN))"; \
	  else echo "FAIL $* ($$took, see $(DV_RUN)/$*.log)"; fi | tee $@

top-test: $(DV_RESULTS)
	@cat $(DV_RESULTS) > $(DV_RUN)/summary.txt
	@passed=$$(grep -c '^PASS' $(DV_RUN)/summary.txt); \
	  known=$$(grep -c '^KNOWN' $(DV_RUN)/summary.txt); \
	  failed=$$(grep -c '^FAIL' $(DV_RUN)/summary.txt); \
	  echo "top-test: $$known known failures listed in $(DV_KNOWN)"; \
	  echo "top-test: $$passed passed, $$failed failed"; \
	  test $$failed -eq 0

# Commit-rate loss at interval 256, 20-cycle write latency and 8 writes outstanding, then the
# load latency of every source class
perf: $(DV_SIM) $(DV_CASES)/perf_0.hex $(DV_CASES)/perf_1.hex \
      $(DV_CASES)/perf_0.golden $(DV_CASES)/perf_1.golden \
      $(DV_CASES)/perf_0.sym $(DV_CASES)/perf_1.sym \
      $(DV_CASES)/t_latency_0.hex $(DV_CASES)/t_latency_1.hex \
      $(DV_CASES)/t_latency_0.golden $(DV_CASES)/t_latency_1.golden \
      $(DV_CASES)/t_latency_0.sym $(DV_CASES)/t_latency_1.sym
	@mkdir -p $(DV_RUN)
	@echo "perf: lockstep"
	cd $(DV_CASES) && $(DV_SIM) +test=perf +mode=lockstep +interval=256 \
	  +prog0=perf_0.hex $(call DV_RANDOM_INIT) > $(DV_RUN)/perf_lockstep.log 2>&1; \
	  grep -E 'perf:|passed' $(DV_RUN)/perf_lockstep.log
	@echo "perf: split"
	cd $(DV_CASES) && $(DV_SIM) +test=perf +mode=split +interval=256 \
	  +prog0=perf_0.hex +prog1=perf_1.hex $(call DV_RANDOM_INIT) > $(DV_RUN)/perf_split.log 2>&1; \
	  grep -E 'perf:|passed' $(DV_RUN)/perf_split.log
	@echo "perf: load latency"
	cd $(DV_CASES) && $(DV_SIM) +test=load_latency +seed=25 $(call DV_RANDOM_INIT,+seed=25) \
	  > $(DV_RUN)/perf_latency.log 2>&1; \
	  grep -E 'load_latency:|ERROR|passed' $(DV_RUN)/perf_latency.log
	@grep -q '^1 passed, 0 failed$$' $(DV_RUN)/perf_lockstep.log && \
	  grep -q '^1 passed, 0 failed$$' $(DV_RUN)/perf_split.log && \
	  grep -q '^1 passed, 0 failed$$' $(DV_RUN)/perf_latency.log

# Upset campaign: shards of the campaign test on different seeds, then the summed figure. Each
# shard starts with single-injection runs and then carries about one injection per epoch. The
# shard output is line buffered, because an assertion stops the simulator without flushing it.
CAMPAIGN_INJECTIONS ?= 20000
CAMPAIGN_SHARDS     ?= 16
CAMPAIGN_SINGLE     ?= 2
CAMPAIGN_TIMEOUT    ?= 7200
CAMPAIGN_SEED0      ?= 0
CAMPAIGN_TARGET     := 99.9
CAMPAIGN_DIR        ?= $(DV_RUN)/campaign

.PHONY: campaign recovery

campaign: $(DV_SIM) dv-programs dv-golden
	@rm -rf $(CAMPAIGN_DIR) && mkdir -p $(CAMPAIGN_DIR)
	@echo "campaign: $(CAMPAIGN_INJECTIONS) injections in $(CAMPAIGN_SHARDS) shards"
	@seq 1 $(CAMPAIGN_SHARDS) | xargs -P $(JOBS) -I{} sh -c 'cd $(DV_CASES) && \
	  timeout $(CAMPAIGN_TIMEOUT) stdbuf -oL $(DV_SIM) +test=campaign +seed=$$(( $(CAMPAIGN_SEED0) + {} )) \
	    +injections=$$(( $(CAMPAIGN_INJECTIONS) / $(CAMPAIGN_SHARDS) )) \
	    +single_runs=$(CAMPAIGN_SINGLE) +timeout=400000000 \
	    $(call DV_RANDOM_INIT,+seed=$$(( $(CAMPAIGN_SEED0) + {} ))) \
	    > $(CAMPAIGN_DIR)/shard_{}.log 2>&1; \
	  echo "campaign: shard {} $$(grep "^campaign: total" $(CAMPAIGN_DIR)/shard_{}.log || \
	    echo "has no total line")"'
	@scripts/campaign_summary.sh $(CAMPAIGN_DIR) $(CAMPAIGN_SHARDS) $(CAMPAIGN_TARGET)

# Recovery time from error flag to restart: the worst case over every run log under build/dv/run
recovery:
	@scripts/recovery_summary.sh $(DV_RUN)
