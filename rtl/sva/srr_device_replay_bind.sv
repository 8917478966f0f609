// Device replay entry checker binding

bind srr_device_replay srr_device_replay_checker u_device_replay_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .squash_i                    (squash_i),
    .forward_replay_issue_i      (forward_replay_issue_i),
    .forward_replay_fill_i       (forward_replay_fill_i),
    .port_replay_head_valid_i    (port_replay_head_valid_i),
    .port_replay_head_word_addr_i(port_replay_head_word_addr_i),
    .seq_replay_vp_i             (seq_replay_vp_i),
    .replay_port_answer_o        (replay_port_answer_o),
    .entry_valid_q               (entry_valid_q),
    .entry_filled_q              (entry_filled_q),
    .entry_word_addr_q           (entry_word_addr_q),
    .consumed_q                  (consumed_q),
    .committed_q                 (committed_q),
    .release_entry               (release_entry)
);
