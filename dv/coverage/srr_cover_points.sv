// Corner cases of the test plan

module srr_cover_context (
    input logic clk_i,
    input logic rst_ni,
    input logic vp_blocked_by_error,
    input logic error_in_restore
);

  // Error in the cycle a VP would otherwise be taken
  cover_error_at_vp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vp_blocked_by_error);

  // Error while the restore streams
  cover_error_in_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_in_restore);

endmodule

module srr_cover_top (
    input logic clk_i,
    input logic rst_ni,
    input logic journal_full_mem_stall,
    input logic drain_slverr
);

  // Journal full while memory holds off writes
  cover_full_journal_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) journal_full_mem_stall);

  // Error response during the drain
  cover_drain_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_slverr);

endmodule

module srr_cover_forward (
    input logic clk_i,
    input logic rst_ni,
    input logic split_epochs
);

  // Load with bytes from the open epoch and from a validated entry
  cover_load_both_epochs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_epochs);

endmodule

bind srr_sequencer_context srr_cover_context u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .vp_blocked_by_error(live && trigger && rollback_error_i && queue_ready_i && insert_idle_i
                         && !decode_busy_i && pending_empty_i),
    .error_in_restore(rollback_error && state_q == S_RESTORING)
);

bind srr_top srr_cover_top u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .journal_full_mem_stall(journal_port_store_space == '0 && mem_axi_req_o.aw_valid
                            && !mem_axi_rsp_i.aw_ready),
    .drain_slverr(mem_axi_rsp_i.b_valid && mem_axi_req_o.b_ready && mem_axi_rsp_i.b.resp[1])
);

bind srr_forward srr_cover_forward u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .split_epochs(journal_forward_lookup_valid_i && forward_journal_lookup_ready_o
                  && |open_lanes && |newest_lanes)
);
