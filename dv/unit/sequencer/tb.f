rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_hsiao_enc.sv
rtl/srr_apb_counter.sv
rtl/srr_apb_counters.sv
rtl/srr_apb_regs.sv
rtl/srr_apb_selftest.sv
rtl/srr_sequencer_error_merge.sv
rtl/srr_sequencer_context.sv
rtl/srr_sequencer.sv
rtl/sva/srr_sequencer_checker.sv
rtl/sva/srr_sequencer_bind.sv
rtl/sva/srr_recovery_checker.sv
rtl/sva/srr_recovery_bind.sv
rtl/sva/srr_apb_counters_checker.sv
rtl/sva/srr_apb_regs_checker.sv
rtl/sva/srr_apb_counters_bind.sv
rtl/sva/srr_apb_regs_bind.sv
dv/unit/sequencer/srr_sequencer_tb.sv
