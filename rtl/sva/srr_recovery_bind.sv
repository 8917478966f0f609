// Recovery time checker binding

bind srr_sequencer_context srr_recovery_checker u_recovery_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rollback_error_i(rollback_error),
    .restore_done_i  (restore_done_i),
    .escalate_i      (escalate_i),
    .escalated_i     (state_q == S_ESCALATED)
);
