// Recovery sequencer checker binding

bind srr_sequencer srr_sequencer_checker u_sequencer_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mode_i          (cfg_i.mode),
    .escalated_i     (escalated_q),
    .vp_i            (vp),
    .error_i         (error_any),
    .rollback_error_i(error_rollback),
    .queue_ready_i   (context_queue_ready),
    .insert_idle_i   (journal_seq_insert_idle_i),
    .decode_busy_i   (context_decode_busy),
    .pending_empty_i (commit_seq_pending_empty_i),
    .discard_i       (seq_journal_discard_o),
    .abort_i         (seq_core_abort_o),
    .squash_i        (seq_forward_squash_o),
    .restore_i       (seq_checkpoint_restore_o),
    .restore_done_i  (checkpoint_seq_restore_done_i),
    .cores_halted_i  (context_cores_halted),
    .rollback_start_i(rollback_start),
    .aborting_i      (aborting),
    .system_retired_i(commit_seq_system_retired_i),
    .core_restart_i  (core_restart_i),
    .core_abort_i    (seq_core_abort_o),
    .core_halt_i     (seq_core_halt_o),
    .port_squash_i   (seq_port_squash_o),
    .forward_squash_i(seq_forward_squash_o)
);
