// Commit interface checker binding

bind srr_commit_if srr_commit_if_checker u_commit_if_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .cfg_mode_i                 (cfg_mode_i),
    .mode_q                     (mode_q),
    .core_commit_i              (core_commit_i),
    .seq_commit_squash_i        (seq_commit_squash_i),
    .commit_aligned_o           (commit_aligned_o),
    .commit_port_aligned_o      (commit_port_aligned_o),
    .commit_seq_error_o         (commit_seq_error_o),
    .core_squash                (core_squash),
    .pending_overflow           (pending_overflow),
    .pending_check_error        (pending_check_error),
    .commit_seq_pending_empty_o (commit_seq_pending_empty_o),
    .commit_seq_system_retired_o(commit_seq_system_retired_o)
);
