// APB register block checker binding

bind srr_apb_regs srr_apb_regs_checker u_apb_regs_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .apb_req_i          (apb_req_i),
    .apb_rsp_o          (apb_rsp_o),
    .cfg_o              (cfg_o),
    .apb_seq_command_o  (apb_seq_command_o),
    .window_open        (window_open),
    .seq_apb_escalated_i(seq_apb_escalated_i),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q),
    .irq_o              (irq_o),
    .log_valid_q        (log_valid_q),
    .log_clear          (log_clear),
    .log_addr_q         (log_addr_q)
);
