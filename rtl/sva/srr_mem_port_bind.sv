// Memory port checker binding

bind srr_mem_port srr_mem_port_checker u_mem_port_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .forward_ar_valid_i(forward_mem_ar_valid_i),
    .forward_ar_i      (forward_mem_ar_i),
    .forward_ar_ready_i(mem_forward_ar_ready_o),
    .forward_r_valid_i (mem_forward_r_valid_o),
    .forward_r_i       (mem_forward_r_o),
    .forward_r_ready_i (forward_mem_r_ready_i),
    .drain_aw_valid_i  (drain_mem_aw_valid_i),
    .drain_aw_i        (drain_mem_aw_i),
    .drain_aw_ready_i  (mem_drain_aw_ready_o),
    .drain_w_valid_i   (drain_mem_w_valid_i),
    .drain_w_i         (drain_mem_w_i),
    .drain_w_ready_i   (mem_drain_w_ready_o),
    .drain_b_valid_i   (mem_drain_b_valid_o),
    .drain_b_i         (mem_drain_b_o),
    .drain_b_ready_i   (drain_mem_b_ready_i),
    .stop_i            (seq_mem_stop_i),
    .mem_req_i         (mem_axi_req_o),
    .mem_rsp_i         (mem_axi_rsp_i)
);
