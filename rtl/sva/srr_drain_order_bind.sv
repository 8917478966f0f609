// Drain order checker binding

bind srr_drain srr_drain_order_checker #(
    .JournalDepth(JournalDepth)
) u_drain_order_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mode_i        (cfg_i.mode),
    .tags_i        (journal_tags_i),
    .rings_i       (journal_rings_i),
    .w_load_i      (w_load),
    .w_ring_i      (w_ring),
    .w_first_addr_i(transaction_q[transaction_w_q[TransactionIndexWidth-1:0]].word_addr),
    .w_beat_i      (w_beat_q),
    .w_last_i      (w_last),
    .w_strb_i      (lane_w_strb[w_ring]),
    .b_accept_i    (b_accept),
    .free_valid_i  (drain_journal_free_valid_o),
    .free_count_i  (drain_journal_free_count_o)
);
