// Lockstep AXI checker binding

bind srr_lockstep_axi srr_lockstep_axi_checker u_lockstep_axi_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .cfg_mode_i                 (cfg_mode_i),
    .core_axi_req_i             (core_axi_req_i),
    .core_axi_rsp_o             (core_axi_rsp_o),
    .port_axi_req_o             (port_axi_req_o),
    .port_axi_rsp_i             (port_axi_rsp_i),
    .port_enable_o              (port_enable_o),
    .seq_lockstep_squash_i      (seq_lockstep_squash_i),
    .follower_commit_store_valid(lockstep_commit_store_valid_o[1]),
    .lockstep_error_valid       (lockstep_seq_error_o.valid),
    .selftest_enable            (apb_lockstep_selftest_i.enable),
    .filled_delay_q             (filled_delay_q),
    .follower_read_request      (follower_read_request),
    .follower_write_request     (follower_write_request),
    .read_owed_full             (read_owed_full),
    .write_owed_full            (write_owed_full),
    .read_owed_empty            (read_owed_empty),
    .write_owed_empty           (write_owed_empty),
    .own_port                   (own_port),
    .held_b_foreign             (held_b_foreign),
    .held_r_foreign             (held_r_foreign),
    .held_b_unowed              (held_b_unowed),
    .held_r_unowed              (held_r_unowed)
);
