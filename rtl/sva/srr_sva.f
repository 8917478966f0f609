# Bound assertion checkers
rtl/sva/srr_apb_counters_checker.sv
rtl/sva/srr_apb_regs_checker.sv
rtl/sva/srr_checkpoint_checker.sv
rtl/sva/srr_commit_if_checker.sv
rtl/sva/srr_core_port_checker.sv
rtl/sva/srr_device_replay_checker.sv
rtl/sva/srr_drain_checker.sv
rtl/sva/srr_drain_order_checker.sv
rtl/sva/srr_forward_checker.sv
rtl/sva/srr_journal_checker.sv
rtl/sva/srr_journal_owner_checker.sv
rtl/sva/srr_lockstep_axi_checker.sv
rtl/sva/srr_mem_port_checker.sv
rtl/sva/srr_recovery_checker.sv
rtl/sva/srr_sequencer_checker.sv
rtl/sva/srr_tag_selftest_checker.sv
rtl/sva/srr_apb_counters_bind.sv
rtl/sva/srr_apb_regs_bind.sv
rtl/sva/srr_checkpoint_bind.sv
rtl/sva/srr_commit_if_bind.sv
rtl/sva/srr_core_port_bind.sv
rtl/sva/srr_device_replay_bind.sv
rtl/sva/srr_drain_bind.sv
rtl/sva/srr_drain_order_bind.sv
rtl/sva/srr_forward_bind.sv
rtl/sva/srr_journal_bind.sv
rtl/sva/srr_journal_owner_bind.sv
rtl/sva/srr_lockstep_axi_bind.sv
rtl/sva/srr_mem_port_bind.sv
rtl/sva/srr_recovery_bind.sv
rtl/sva/srr_sequencer_bind.sv
rtl/sva/srr_tag_selftest_bind.sv
