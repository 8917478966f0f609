// Core port checker binding

bind srr_core_port srr_core_port_checker #(
    .WriteResponseDepth(WriteResponseDepth)
) u_core_port_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .enable_i                    (enable_i),
    .seq_port_squash_i           (seq_port_squash_i),
    .core_port_axi_req_i         (core_port_axi_req_i),
    .port_core_axi_rsp_o         (port_core_axi_rsp_o),
    .port_journal_req_valid_o    (port_journal_req_valid_o),
    .port_journal_req_o          (port_journal_req_o),
    .journal_port_req_ready_i    (journal_port_req_ready_i),
    .port_journal_store_reserve_o(port_journal_store_reserve_o),
    .port_commit_store_valid_o   (port_commit_store_valid_o),
    .queue_push                  (queue_push),
    .queue_full                  (queue_full),
    .answer_push                 (answer_push),
    .answer_full                 (answer_full),
    .write_response_push         (write_response_push),
    .write_response_full         (write_response_full),
    .read_accept                 (read_accept),
    .read_order_full             (read_order_full),
    .loads_unanswered_q          (loads_unanswered_q)
);
