# Proofs with SymbiYosys, and the same properties as concurrent SVA in Verilator

FORMAL_DIR   := dv/formal
FORMAL_TASKS := fifo skid pending ring journal_lockstep journal_split journal_wrap drain_lockstep drain_split recovery
FORMAL_COVERS := journal_lockstep_cover journal_split_cover journal_wrap_cover drain_lockstep_cover drain_split_cover
FORMAL_SIM   := $(BUILD)/formal/sim/srr_formal_sim
FORMAL_RTL   := rtl/srr_pkg.sv rtl/srr_core_port_fifo.sv rtl/srr_mem_port_skid.sv \
                rtl/srr_commit_pending_queue.sv rtl/srr_journal_ring.sv rtl/srr_clock_gate.sv \
                rtl/srr_drain_lane.sv rtl/srr_drain.sv
FORMAL_SRC   := $(FORMAL_DIR)/srr_formal_tracker.sv $(FORMAL_DIR)/srr_fifo_formal.sv $(FORMAL_DIR)/srr_skid_formal.sv \
                $(FORMAL_DIR)/srr_pending_formal.sv $(FORMAL_DIR)/srr_ring_formal.sv \
                $(FORMAL_DIR)/srr_hsiao_dec_formal.sv $(FORMAL_DIR)/srr_drain_journal_model.sv \
                $(FORMAL_DIR)/srr_drain_formal.sv $(FORMAL_DIR)/srr_formal_sim.sv

# A proof ends at its depth or when abc pdr decides it, so the wall-clock limit only ends a hung
# solver. It is set far above the slowest task, journal_split, which took 216 s of CPU time on a
# heavily loaded machine.
FORMAL_TIMEOUT ?= 2400

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_COVERS))

formal: $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_COVERS)) formal-sim
	@echo "formal: $(words $(FORMAL_TASKS)) proofs passed, $(words $(FORMAL_COVERS)) cover runs reached every cover, SVA run passed"

# An undecided or failed proof fails the target. The engine line tells an unbounded proof (abc
# pdr) from a bounded one (smtbmc or btormc, to the depth in srr_proofs.sby).
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: running $*"
	@rm -rf $(BUILD)/formal/$*
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* srr_proofs.sby $* \
	  > /dev/null 2>&1 || \
	  { [ $$? -ne 124 ] || echo "formal: $* stopped by the wall-clock limit of $(FORMAL_TIMEOUT) s"; }
	@grep -q '^PASS' $(BUILD)/formal/$*/status || \
	  { echo "formal: $* did not pass"; tail -5 $(BUILD)/formal/$*/logfile.txt; exit 1; }
	@echo "formal: $* passed, $$(grep -o 'engine_0 ([a-z0-9 ]*) returned [A-Za-z]*' \
	  $(BUILD)/formal/$*/logfile.txt | head -1), \
	  $$(grep -o 'Elapsed process time.*' $(BUILD)/formal/$*/logfile.txt | head -1)"

# A cover run fails when a cover is not reached within the depth of its task
$(addprefix formal-,$(FORMAL_COVERS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: running $*"
	@rm -rf $(BUILD)/formal/$*
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* srr_proofs.sby $* \
	  > /dev/null 2>&1 || \
	  { [ $$? -ne 124 ] || echo "formal: $* stopped by the wall-clock limit of $(FORMAL_TIMEOUT) s"; }
	@sed -n 's/.*Reached cover statement in step \([0-9]*\) at [a-z_]*: \(.*\)$$/formal: $* reached \2 at cycle \1/p' \
	  $(BUILD)/formal/$*/logfile.txt
	@sed -n 's/.*Unreached cover statement at [a-z_]*: \(.*\)$$/formal: $* did not reach \1/p' \
	  $(BUILD)/formal/$*/logfile.txt
	@grep -q '^PASS' $(BUILD)/formal/$*/status && \
	  ! grep -q 'nreached cover' $(BUILD)/formal/$*/logfile.txt || \
	  { echo "formal: $* left a cover unreached or did not finish"; tail -5 $(BUILD)/formal/$*/logfile.txt; exit 1; }
	@echo "formal: $* reached every cover, $$(grep -o 'Elapsed process time.*' \
	  $(BUILD)/formal/$*/logfile.txt | head -1)"

# The SVA run starts from a random initial state on a fixed seed, which also seeds its stimulus
FORMAL_SIM_INIT := +verilator+rand+reset+2 +verilator+seed+1

$(FORMAL_SIM): $(FORMAL_RTL) $(FORMAL_SRC) $(FORMAL_DIR)/srr_formal_defs.svh
	@mkdir -p $(BUILD)/formal/sim
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD \
	  -I$(FORMAL_DIR) $(FORMAL_RTL) \
	  $(FORMAL_SRC) --top-module srr_formal_sim -Mdir $(BUILD)/formal/sim -o srr_formal_sim \
	  > $(BUILD)/formal/sim_build.log 2>&1 || { tail -20 $(BUILD)/formal/sim_build.log; exit 1; }

formal-sim: $(FORMAL_SIM)
	@echo "formal: concurrent SVA of the proofs on random stimulus"
	set -o pipefail; timeout $(FORMAL_TIMEOUT) $(FORMAL_SIM) $(FORMAL_SIM_INIT) | tee $(BUILD)/formal/sim.log
	@grep -q '^formal_sim: PASS' $(BUILD)/formal/sim.log
