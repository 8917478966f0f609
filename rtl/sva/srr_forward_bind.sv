// Load forwarding checker binding

bind srr_forward srr_forward_checker #(
    .JournalDepth(JournalDepth)
) u_forward_checker (
    .clk_i                            (clk_i),
    .rst_ni                           (rst_ni),
    .mode_i                           (cfg_i.mode),
    .journal_forward_lookup_valid_i   (journal_forward_lookup_valid_i),
    .journal_forward_lookup_i         (journal_forward_lookup_i),
    .journal_forward_lookup_match_i   (journal_forward_lookup_match_i),
    .forward_journal_lookup_ready_o   (forward_journal_lookup_ready_o),
    .journal_tags_i                   (journal_tags_i),
    .forward_journal_read_valid_o     (forward_journal_read_valid_o),
    .forward_journal_read_slot_o      (forward_journal_read_slot_o),
    .journal_forward_read_grant_i     (journal_forward_read_grant_i),
    .journal_forward_read_data_valid_i(journal_forward_read_data_valid_i),
    .forward_journal_slot_hold_o      (forward_journal_slot_hold_o),
    .forward_mem_ar_valid_o           (forward_mem_ar_valid_o),
    .forward_mem_ar_o                 (forward_mem_ar_o),
    .mem_forward_ar_ready_i           (mem_forward_ar_ready_i),
    .mem_forward_r_valid_i            (mem_forward_r_valid_i),
    .mem_forward_r_i                  (mem_forward_r_i),
    .forward_mem_r_ready_o            (forward_mem_r_ready_o),
    .forward_port_load_valid_o        (forward_port_load_valid_o),
    .forward_seq_error_o              (forward_seq_error_o),
    .journal_forward_closing_i        (journal_forward_closing_i),
    .core_squash                      (core_squash),
    .lookup_keep                      (lookup_keep),
    .lookup_load                      (lookup_load),
    .load_valid                       (load_valid),
    .load_accept                      (load_accept),
    .open_grant                       (open_grant),
    .newest_grant                     (newest_grant),
    .answer_fire                      (answer_fire),
    .oldest_load                      (oldest_load)
);
