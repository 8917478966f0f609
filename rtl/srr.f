# Sioule-RRU RTL, packages first
rtl/srr_pkg.sv
rtl/srr_hsiao_pkg.sv
rtl/srr_apb_counter.sv
rtl/srr_apb_counters.sv
rtl/srr_apb_regs.sv
rtl/srr_apb_selftest.sv
rtl/srr_checkpoint.sv
rtl/srr_checkpoint_file.sv
rtl/srr_checkpoint_stream.sv
rtl/srr_clock_gate.sv
rtl/srr_commit_compare.sv
rtl/srr_commit_if.sv
rtl/srr_commit_pending_queue.sv
rtl/srr_core_port.sv
rtl/srr_core_port_fifo.sv
rtl/srr_device_replay.sv
rtl/srr_drain.sv
rtl/srr_drain_lane.sv
rtl/srr_forward.sv
rtl/srr_forward_bank.sv
rtl/srr_forward_memory.sv
rtl/srr_forward_select.sv
rtl/srr_hsiao_dec.sv
rtl/srr_hsiao_enc.sv
rtl/srr_journal.sv
rtl/srr_journal_bank.sv
rtl/srr_journal_inflight.sv
rtl/srr_journal_insert.sv
rtl/srr_journal_repair.sv
rtl/srr_journal_ring.sv
rtl/srr_journal_status.sv
rtl/srr_journal_tag_reduce.sv
rtl/srr_journal_tags.sv
rtl/srr_lockstep_axi.sv
rtl/srr_mem_port.sv
rtl/srr_mem_port_skid.sv
rtl/srr_ram_1p.sv
rtl/srr_ready_after_reset.sv
rtl/srr_request_compare.sv
rtl/srr_reset_sync.sv
rtl/srr_sequencer.sv
rtl/srr_sequencer_context.sv
rtl/srr_sequencer_error_merge.sv
rtl/srr_tag_selftest.sv
rtl/srr_top.sv
