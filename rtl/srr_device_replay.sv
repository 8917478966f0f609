// Device load replay entry

module srr_device_replay
  import srr_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           lockstep_i,
    input  logic           squash_i,
    input  logic           forward_replay_issue_i,
    input  srr_word_addr_t forward_replay_issue_word_addr_i,
    input  logic           forward_replay_fill_i,
    input  srr_load_rsp_t  forward_replay_fill_rsp_i,
    input  logic           forward_replay_fill_forwarded_i,
    input  logic           port_replay_head_valid_i,
    input  srr_word_addr_t port_replay_head_word_addr_i,
    input  logic           port_replay_answer_allowed_i,
    // Only the valid bit and the opcode of the commit record are used
    // verilator lint_off UNUSEDSIGNAL
    input  srr_commit_t    commit_replay_aligned_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           seq_replay_vp_i,
    output logic           replay_port_free_o,
    output logic           replay_port_committed_o,
    output logic           replay_port_claim_o,
    output logic           replay_port_answer_o,
    output srr_load_rsp_t  replay_port_answer_rsp_o,
    output srr_error_t     replay_seq_error_o
);

  localparam logic [6:0] OpcodeLoad = 7'b0000011;

  logic                             entry_valid_q;
  logic                             entry_filled_q;
  srr_word_addr_t                   entry_word_addr_q;
  srr_load_rsp_t                    entry_rsp_q;
  logic                             consumed_q;
  logic                             committed_q;
  logic                             watch_q;
  logic           [StaggerCycles:0] arm_line_q;
  logic                             error_reported_q;

  logic                             head_match;
  logic                             claim;
  logic                             mismatch;
  logic                             answer;
  logic                             consume;
  logic                             watching;
  logic                             load_commit;
  logic                             committed_now;
  logic                             release_entry;

  // Match the device load at the port head against an unconsumed entry
  assign head_match = entry_word_addr_q == port_replay_head_word_addr_i;
  assign claim = port_replay_head_valid_i && entry_valid_q && !consumed_q;
  assign mismatch = claim && !head_match;
  assign answer = claim && head_match && entry_filled_q && port_replay_answer_allowed_i;

  // Consume the entry with the first answer of the load, from memory or from the entry
  assign consume = answer || (forward_replay_fill_i && forward_replay_fill_forwarded_i);

  // Watch the aligned stream for the load's commit. Records of older instructions can still be
  // in the stagger line when the answer goes out, so the watch starts once they have passed.
  assign watching = watch_q || (lockstep_i ? arm_line_q[StaggerCycles] : arm_line_q[0]);
  assign load_commit = commit_replay_aligned_i.valid &&
      commit_replay_aligned_i.insn[6:0] == OpcodeLoad;
  assign committed_now = committed_q || (watching && load_commit);

  // Release at a VP that holds the load's commit, the commit of the VP cycle included
  assign release_entry = seq_replay_vp_i && entry_valid_q && committed_now;

  // Entry contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q     <= 1'b0;
      entry_filled_q    <= 1'b0;
      entry_word_addr_q <= '0;
      entry_rsp_q       <= '0;
    end else if (forward_replay_issue_i) begin
      entry_valid_q     <= 1'b1;
      entry_filled_q    <= 1'b0;
      entry_word_addr_q <= forward_replay_issue_word_addr_i;
    end else if (release_entry) begin
      entry_valid_q  <= 1'b0;
      entry_filled_q <= 1'b0;
    end else if (forward_replay_fill_i) begin
      entry_filled_q <= 1'b1;
      entry_rsp_q    <= forward_replay_fill_rsp_i;
    end
  end

  // Consumed mark and commit watch, both cleared by a rollback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q  <= 1'b0;
      committed_q <= 1'b0;
      watch_q     <= 1'b0;
      arm_line_q  <= '0;
    end else if (squash_i || forward_replay_issue_i || release_entry) begin
      consumed_q  <= 1'b0;
      committed_q <= 1'b0;
      watch_q     <= 1'b0;
      arm_line_q  <= '0;
    end else begin
      consumed_q  <= consumed_q || consume;
      committed_q <= committed_now;
      watch_q     <= watching;
      arm_line_q  <= {arm_line_q[StaggerCycles-1:0], consume};
    end
  end

  // Report a mismatch once per rollback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_reported_q <= 1'b0;
    end else if (squash_i) begin
      error_reported_q <= 1'b0;
    end else if (mismatch) begin
      error_reported_q <= 1'b1;
    end
  end

  always_comb begin
    replay_seq_error_o       = '0;
    replay_seq_error_o.valid = mismatch && !error_reported_q;
    replay_seq_error_o.cause = ERR_DEVICE_REPLAY;
    replay_seq_error_o.addr  = {port_replay_head_word_addr_i, 2'b00};
  end

  // Outputs
  assign replay_port_free_o       = !entry_valid_q;
  assign replay_port_committed_o  = entry_valid_q && committed_q;
  assign replay_port_claim_o      = claim;
  assign replay_port_answer_o     = answer;
  assign replay_port_answer_rsp_o = entry_rsp_q;

endmodule
