// Register checkpoint checker binding

bind srr_checkpoint srr_checkpoint_checker u_checkpoint_checker (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .lockstep                     (lockstep),
    .commit_aligned_i             (commit_aligned_i),
    .seq_checkpoint_vp_i          (seq_checkpoint_vp_i),
    .seq_checkpoint_discard_i     (seq_checkpoint_discard_i),
    .seq_checkpoint_restore_i     (seq_checkpoint_restore_i),
    .seq_checkpoint_boot_i        (seq_checkpoint_boot_i),
    .seq_checkpoint_abort_i       (seq_checkpoint_abort_i),
    .file_boot                    (file_boot),
    .stream_start                 (stream_start),
    .stream_active                (stream_active),
    .file_select                  (file_select),
    .file_dirty                   (file_dirty),
    .checkpoint_core_beat_o       (checkpoint_core_beat_o),
    .checkpoint_seq_restore_done_o(checkpoint_seq_restore_done_o),
    .stream_error                 (stream_error),
    .checkpoint_seq_error_o       (checkpoint_seq_error_o)
);
