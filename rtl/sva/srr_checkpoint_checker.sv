// Register checkpoint checker

module srr_checkpoint_checker
  import srr_pkg::*;
(
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     lockstep,
    input srr_commit_t       [   NumCores-1:0]                      commit_aligned_i,
    input logic              [   NumCores-1:0]                      seq_checkpoint_vp_i,
    input logic              [   NumCores-1:0]                      seq_checkpoint_discard_i,
    input logic              [NumContexts-1:0]                      seq_checkpoint_restore_i,
    input logic                                                     seq_checkpoint_boot_i,
    input logic              [   NumCores-1:0]                      seq_checkpoint_abort_i,
    input logic              [   NumCores-1:0]                      file_boot,
    input logic              [   NumCores-1:0]                      stream_start,
    input logic              [   NumCores-1:0]                      stream_active,
    input logic              [   NumCores-1:0][CheckpointWords-1:0] file_select,
    input logic              [   NumCores-1:0][CheckpointWords-1:0] file_dirty,
    input srr_restore_beat_t [   NumCores-1:0]                      checkpoint_core_beat_o,
    input logic              [NumContexts-1:0]                      checkpoint_seq_restore_done_o,
    input srr_error_t        [   NumCores-1:0]                      stream_error,
    input srr_error_t        [NumContexts-1:0]                      checkpoint_seq_error_o
);

  localparam logic [RegIndexWidth-1:0] LastIndexA = RegIndexWidth'(CheckpointWords - 2);

  logic      [NumCores-1:0][CheckpointWords-1:0] written;
  logic      [NumCores-1:0]                      core_start;
  srr_addr_t [NumCores-1:0]                      first_word_q;

  // Decode the words each commit writes
  always_comb begin
    for (int file = 0; file < NumCores; file++) begin
      for (int word = 0; word < CheckpointWords; word++) begin
        written[file][word] = commit_aligned_i[file].valid
            && (word == 0 || commit_aligned_i[file].rd == RegIndexWidth'(word));
      end
    end
  end

  // Name the stream that feeds each core
  assign core_start[0] = stream_start[0];
  assign core_start[1] = lockstep ? stream_start[0] : stream_start[1];

  // Keep the PC word of the current stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_word_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (checkpoint_core_beat_o[core].beat_valid
            && checkpoint_core_beat_o[core].beat_index_a == '0) begin
          first_word_q[core] <= checkpoint_core_beat_o[core].beat_value_a;
        end
      end
    end
  end

  // Check the requests
  a_restore_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_checkpoint_restore_i[1] |-> !lockstep);

  a_boot_with_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_checkpoint_boot_i |-> |seq_checkpoint_restore_i);

  for (genvar file = 0; file < NumCores; file++) begin : g_file
    // Select and dirty rules
    a_vp_flips_dirty_or_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_checkpoint_vp_i[file]
      |=> file_select[file] == $past(
        file_select[file] ^ (file_dirty[file] | written[file])
    ));

    a_select_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_checkpoint_vp_i[file] |=> file_select[file] == $past(
        file_select[file]
    ));

    a_clear_dirty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_checkpoint_vp_i[file] || seq_checkpoint_discard_i[file] || file_boot[file]
      |=> file_dirty[file] == '0);

    a_set_dirty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_checkpoint_vp_i[file] && !seq_checkpoint_discard_i[file] && !file_boot[file]
      |=> file_dirty[file] == $past(
        file_dirty[file] | written[file]
    ));

    a_boot_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      file_boot[file] |-> !seq_checkpoint_vp_i[file] && !commit_aligned_i[file].valid);

    // The file must be still while it is read out or refreshed from file 0
    a_still_while_streaming :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_active[file] || (lockstep && stream_active[0])
      |-> !commit_aligned_i[file].valid && !seq_checkpoint_vp_i[file]);
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    // Beat count and order
    a_beat_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].beat_valid
      |-> checkpoint_core_beat_o[core].beat_index_a[0] == 1'b0
          && checkpoint_core_beat_o[core].beat_index_b
             == checkpoint_core_beat_o[core].beat_index_a + 1'b1);

    a_first_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_start[core] ##1 !core_start[core] ##1 !core_start[core]
      |=> checkpoint_core_beat_o[core].beat_valid
          && checkpoint_core_beat_o[core].beat_index_a == '0);

    a_first_beat_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].beat_valid && checkpoint_core_beat_o[core].beat_index_a == '0
      |-> $past(
        core_start[core], 3
    ));

    a_next_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].beat_valid
      && checkpoint_core_beat_o[core].beat_index_a != LastIndexA && !core_start[core]
      |=> checkpoint_core_beat_o[core].beat_valid
          && checkpoint_core_beat_o[core].beat_index_a
             == $past(
        checkpoint_core_beat_o[core].beat_index_a
    ) + RegIndexWidth'(2));

    a_beat_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].beat_valid && checkpoint_core_beat_o[core].beat_index_a != '0
      |-> $past(
        checkpoint_core_beat_o[core].beat_valid
    ) && $past(
        checkpoint_core_beat_o[core].beat_index_a
    ) == checkpoint_core_beat_o[core].beat_index_a - RegIndexWidth'(2));

    a_restart_pc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].restart
      |-> checkpoint_core_beat_o[core].restart_pc == first_word_q[core]);

    a_no_beat_at_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].restart |-> !checkpoint_core_beat_o[core].beat_valid);
  end

  // Restart timing
  a_restart_after_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    checkpoint_core_beat_o[0].restart
    |-> $past(
      checkpoint_core_beat_o[0].beat_valid
  ) && $past(
      checkpoint_core_beat_o[0].beat_index_a
  ) == LastIndexA);

  a_split_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    checkpoint_core_beat_o[1].restart && !lockstep
    |-> $past(
      checkpoint_core_beat_o[1].beat_valid
  ) && $past(
      checkpoint_core_beat_o[1].beat_index_a
  ) == LastIndexA);

  a_lockstep_same_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep
    |-> checkpoint_core_beat_o[1].beat_valid == checkpoint_core_beat_o[0].beat_valid
        && (!checkpoint_core_beat_o[0].beat_valid
            || (checkpoint_core_beat_o[1].beat_index_a == checkpoint_core_beat_o[0].beat_index_a
                && checkpoint_core_beat_o[1].beat_value_a
                   == checkpoint_core_beat_o[0].beat_value_a
                && checkpoint_core_beat_o[1].beat_value_b
                   == checkpoint_core_beat_o[0].beat_value_b)));

  a_lockstep_stagger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep && checkpoint_core_beat_o[0].restart && !stream_start[0] ##1 !stream_start[0]
    |=> checkpoint_core_beat_o[1].restart || stream_start[0] || seq_checkpoint_abort_i[1]);

  // A restart never goes out with abort high or with a new stream starting
  for (genvar core = 0; core < NumCores; core++) begin : g_restart
    a_restart_not_aborted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_core_beat_o[core].restart
      |-> !seq_checkpoint_abort_i[core] && !stream_start[lockstep ? 0 : core]);
  end

  a_lockstep_restart_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep && checkpoint_core_beat_o[1].restart |-> $past(
      checkpoint_core_beat_o[0].restart, 2
  ));

  // Done pulses with the restart of the context's last core
  a_done_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep
    |-> checkpoint_seq_restore_done_o == {1'b0, checkpoint_core_beat_o[1].restart});

  a_done_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lockstep
    |-> checkpoint_seq_restore_done_o
        == {checkpoint_core_beat_o[1].restart, checkpoint_core_beat_o[0].restart});

  // Error reports
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_error
    a_error_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      checkpoint_seq_error_o[ctx].valid
      |-> checkpoint_seq_error_o[ctx].cause == ERR_CHECKPOINT_ECC
          && (!checkpoint_seq_error_o[ctx].uncorrectable || checkpoint_seq_error_o[ctx].validated));
  end

  // A log-slot double error of either file survives the lockstep merge
  logic [NumCores-1:0] stream_log_double;
  for (genvar file = 0; file < NumCores; file++) begin : g_log_double
    assign stream_log_double[file] = stream_error[file].valid && !stream_error[file].validated;
  end

  a_log_double_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep && |stream_log_double
    |=> checkpoint_seq_error_o[0].valid
        && (!checkpoint_seq_error_o[0].validated || checkpoint_seq_error_o[0].uncorrectable));

  a_no_error_context_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep |-> !checkpoint_seq_error_o[1].valid);

endmodule
