// Tag checker self-test checker binding

bind srr_journal srr_tag_selftest_checker #(
    .JournalDepth(JournalDepth)
) u_tag_selftest_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .apb_journal_tag_start_i (apb_journal_tag_start_i),
    .journal_apb_tag_status_o(journal_apb_tag_status_o),
    .tag_selftest_busy       (tag_selftest_busy),
    .tag_selftest_write      (tag_selftest_write),
    .tag_selftest_clear      (tag_selftest_clear),
    .write_land              (write_land),
    .journal_tags_o          (journal_tags_o),
    .journal_rings_o         (journal_rings_o),
    .journal_seq_error_o     (journal_seq_error_o),
    .ring_claimed            (ring_claimed)
);
