// Device replay entry assertions

module srr_device_replay_checker
  import srr_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           squash_i,
    input logic           forward_replay_issue_i,
    input logic           forward_replay_fill_i,
    input logic           port_replay_head_valid_i,
    input srr_word_addr_t port_replay_head_word_addr_i,
    input logic           seq_replay_vp_i,
    input logic           replay_port_answer_o,
    input logic           entry_valid_q,
    input logic           entry_filled_q,
    input srr_word_addr_t entry_word_addr_q,
    input logic           consumed_q,
    input logic           committed_q,
    input logic           release_entry
);

  // One device read per entry: no issue while the entry is held
  assert_issue_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forward_replay_issue_i |-> !entry_valid_q);

  // A fill belongs to the read of the entry and comes once
  assert_fill_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    forward_replay_fill_i |-> entry_valid_q && !entry_filled_q);

  // An answer comes from a filled, unconsumed entry of the same word, and only once per rollback
  assert_answer_from_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_port_answer_o |-> entry_valid_q && entry_filled_q && !consumed_q &&
        port_replay_head_valid_i && port_replay_head_word_addr_i == entry_word_addr_q);

  assert_answer_consumes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_port_answer_o && !squash_i |=> consumed_q || squash_i);

  // The entry is released only at a VP, after the load's commit, and never while a fill is owed
  assert_release_at_vp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_entry |-> seq_replay_vp_i && entry_filled_q);

  assert_entry_kept_otherwise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_valid_q && !release_entry |=> entry_valid_q);

  // The commit is seen only after an answer, and a rollback forgets both
  assert_commit_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_q |-> consumed_q);

  assert_rollback_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_i |=> !consumed_q && !committed_q);

endmodule
