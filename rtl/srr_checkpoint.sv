// Register checkpoint

module srr_checkpoint
  import srr_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  srr_config_t                               cfg_i,
    input  srr_commit_t        [   NumCores-1:0]      commit_aligned_i,
    input  logic               [   NumCores-1:0]      seq_checkpoint_vp_i,
    input  logic               [   NumCores-1:0]      seq_checkpoint_discard_i,
    input  logic               [NumContexts-1:0]      seq_checkpoint_restore_i,
    input  logic                                      seq_checkpoint_boot_i,
    input  logic               [   NumCores-1:0]      seq_checkpoint_abort_i,
    output srr_restore_beat_t  [   NumCores-1:0]      checkpoint_core_beat_o,
    output logic               [NumContexts-1:0]      checkpoint_seq_restore_done_o,
    output srr_error_t         [NumContexts-1:0]      checkpoint_seq_error_o,
    output logic               [NumContexts-1:0]      checkpoint_seq_scrub_busy_o,
    input  srr_st_checkpoint_t                        apb_checkpoint_selftest_i,
    output srr_st_verdict_t    [   NumCores-1:0][1:0] checkpoint_apb_selftest_o
);

  localparam int unsigned PairWidth = $clog2(RestoreBeats);
  localparam int unsigned CodeWidth = CheckpointCodeWidth;

  typedef logic [CodeWidth-1:0] code_t;

  // Stream reports by outcome. A double error in a log slot is reported as open data and rolls
  // back, a double error in checkpoint data as validated and uncorrectable.
  typedef enum logic [1:0] {
    RANK_NONE,
    RANK_CORRECTED,
    RANK_LOG_DOUBLE,
    RANK_CHECKPOINT_DOUBLE
  } error_rank_e;

  function automatic error_rank_e error_rank(logic valid, logic validated, logic uncorrectable);
    if (!valid) begin
      return RANK_NONE;
    end else if (uncorrectable) begin
      return RANK_CHECKPOINT_DOUBLE;
    end else if (!validated) begin
      return RANK_LOG_DOUBLE;
    end else begin
      return RANK_CORRECTED;
    end
  endfunction

  logic                                                                      lockstep;

  // Per file
  logic              [     NumCores-1:0]                                     stream_start;
  logic              [     NumCores-1:0]                                     file_boot;
  srr_addr_t         [     NumCores-1:0]                                     file_boot_pc;
  logic              [     NumCores-1:0][                1:0]                file_writeback_valid;
  logic              [     NumCores-1:0][                1:0][PairWidth-1:0] file_writeback_pair;
  logic              [     NumCores-1:0][                1:0]                file_writeback_slot;
  code_t             [     NumCores-1:0][                1:0]                file_writeback_code;
  logic              [     NumCores-1:0][                1:0][PairWidth-1:0] stream_file_read_pair;
  logic              [     NumCores-1:0][                1:0]                stream_file_read_slot;
  code_t             [     NumCores-1:0][                1:0]                file_stream_read_code;
  logic              [     NumCores-1:0][CheckpointWords-1:0]                file_select;
  logic              [     NumCores-1:0][CheckpointWords-1:0]                file_dirty;
  logic              [     NumCores-1:0][CheckpointWords-1:0][          1:0] file_slot_write;
  logic              [     NumCores-1:0]                                     file_initialized;
  logic              [     NumCores-1:0]                                     stream_scrub_enable;

  // Per stream
  logic              [     NumCores-1:0]                                     stream_active;
  logic              [     NumCores-1:0]                                     stream_beat_valid;
  logic              [     NumCores-1:0][      PairWidth-1:0]                stream_beat_pair;
  srr_word_t         [     NumCores-1:0][                1:0]                stream_beat_value;
  logic              [     NumCores-1:0][                1:0]                stream_copy_valid;
  code_t             [     NumCores-1:0][                1:0]                stream_copy_code;
  logic              [     NumCores-1:0]                                     stream_restart;
  srr_addr_t         [     NumCores-1:0]                                     stream_restart_pc;
  logic              [     NumCores-1:0][                1:0]                stream_writeback_valid;
  logic              [     NumCores-1:0][                1:0][PairWidth-1:0] stream_writeback_pair;
  logic              [     NumCores-1:0][                1:0]                stream_writeback_slot;
  code_t             [     NumCores-1:0][                1:0]                stream_writeback_code;
  srr_error_t        [     NumCores-1:0]                                     stream_error;
  logic              [     NumCores-1:0]                                     stream_scrub_busy;

  // Lockstep copy of file 0 into file 1
  logic                                                                      copy_active;
  logic              [              1:0]                                     copy_valid;
  logic              [              1:0]                                     copy_slot;

  // Outputs
  srr_restore_beat_t [     NumCores-1:0]                                     beat_next;
  srr_restore_beat_t [     NumCores-1:0]                                     beat_q;
  logic              [StaggerCycles-1:0]                                     stagger_restart_q;
  srr_addr_t         [StaggerCycles-1:0]                                     stagger_restart_pc_q;
  logic              [     NumCores-1:0]                                     restart_out;
  logic              [  NumContexts-1:0]                                     restore_done;
  error_rank_e       [     NumCores-1:0]                                     file_error_rank;
  srr_error_t        [  NumContexts-1:0]                                     error_next;
  srr_error_t        [  NumContexts-1:0]                                     error_q;

  assign lockstep = cfg_i.mode == MODE_LOCKSTEP;

  // Start the streams; in lockstep file 0 serves both cores and file 1 is refreshed from it
  assign stream_start[0] = seq_checkpoint_restore_i[0];
  assign stream_start[1] = seq_checkpoint_restore_i[1] && !lockstep;

  // Boot every file of a started context with zeros and the boot address
  assign file_boot[0] = seq_checkpoint_boot_i && seq_checkpoint_restore_i[0];
  assign file_boot[1]    = seq_checkpoint_boot_i
      && (lockstep ? seq_checkpoint_restore_i[0] : seq_checkpoint_restore_i[1]);
  assign file_boot_pc[0] = cfg_i.boot_addr[0];
  assign file_boot_pc[1] = lockstep ? cfg_i.boot_addr[0] : cfg_i.boot_addr[1];

  // Scrub a file only while nothing else rewrites it
  assign copy_active = lockstep && stream_active[0];
  assign stream_scrub_enable[0] = file_initialized[0];
  assign stream_scrub_enable[1] = file_initialized[1] && !copy_active;

  // Copy each word restored from file 0 into the checkpoint slot of file 1
  for (genvar port = 0; port < 2; port++) begin : g_copy
    assign copy_valid[port] = lockstep && stream_copy_valid[0][port];
    assign copy_slot[port]  = file_select[1][{stream_beat_pair[0], 1'(port)}];
  end

  assign file_writeback_valid[0] = stream_writeback_valid[0];
  assign file_writeback_pair[0]  = stream_writeback_pair[0];
  assign file_writeback_slot[0]  = stream_writeback_slot[0];
  assign file_writeback_code[0]  = stream_writeback_code[0];

  always_comb begin
    if (|copy_valid) begin
      file_writeback_valid[1] = copy_valid;
      file_writeback_pair[1]  = {2{stream_beat_pair[0]}};
      file_writeback_slot[1]  = copy_slot;
      file_writeback_code[1]  = stream_copy_code[0];
    end else begin
      file_writeback_valid[1] = stream_writeback_valid[1];
      file_writeback_pair[1]  = stream_writeback_pair[1];
      file_writeback_slot[1]  = stream_writeback_slot[1];
      file_writeback_code[1]  = stream_writeback_code[1];
    end
  end

  // Files and streams
  for (genvar file = 0; file < NumCores; file++) begin : g_file
    srr_checkpoint_file u_file (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .commit_i         (commit_aligned_i[file]),
        .vp_i             (seq_checkpoint_vp_i[file]),
        .discard_i        (seq_checkpoint_discard_i[file]),
        .boot_i           (file_boot[file]),
        .boot_pc_i        (file_boot_pc[file]),
        .writeback_valid_i(file_writeback_valid[file]),
        .writeback_pair_i (file_writeback_pair[file]),
        .writeback_slot_i (file_writeback_slot[file]),
        .writeback_code_i (file_writeback_code[file]),
        .read_pair_i      (stream_file_read_pair[file]),
        .read_slot_i      (stream_file_read_slot[file]),
        .read_code_o      (file_stream_read_code[file]),
        .select_o         (file_select[file]),
        .dirty_o          (file_dirty[file]),
        .slot_write_o     (file_slot_write[file]),
        .initialized_o    (file_initialized[file])
    );

    srr_checkpoint_stream #(
        .FileIndex(1'(file))
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (stream_start[file]),
        .scrub_enable_i   (stream_scrub_enable[file]),
        .select_i         (file_select[file]),
        .dirty_i          (file_dirty[file]),
        .slot_write_i     (file_slot_write[file]),
        .read_pair_o      (stream_file_read_pair[file]),
        .read_slot_o      (stream_file_read_slot[file]),
        .read_code_i      (file_stream_read_code[file]),
        .active_o         (stream_active[file]),
        .beat_valid_o     (stream_beat_valid[file]),
        .beat_pair_o      (stream_beat_pair[file]),
        .beat_value_o     (stream_beat_value[file]),
        .beat_copy_valid_o(stream_copy_valid[file]),
        .beat_code_o      (stream_copy_code[file]),
        .restart_o        (stream_restart[file]),
        .restart_pc_o     (stream_restart_pc[file]),
        .writeback_valid_o(stream_writeback_valid[file]),
        .writeback_pair_o (stream_writeback_pair[file]),
        .writeback_slot_o (stream_writeback_slot[file]),
        .writeback_code_o (stream_writeback_code[file]),
        .error_o          (stream_error[file]),
        .scrub_log_busy_o (stream_scrub_busy[file]),
        .selftest_i       (apb_checkpoint_selftest_i),
        .selftest_result_o(checkpoint_apb_selftest_o[file])
    );
  end

  // Form the beats; in lockstep core 1 takes the beats of file 0
  for (genvar core = 0; core < NumCores; core++) begin : g_beat
    localparam int unsigned Source = core;

    always_comb begin
      logic source;
      source                       = lockstep ? 1'b0 : 1'(Source);
      beat_next[core]              = '0;
      beat_next[core].beat_valid   = stream_beat_valid[source];
      beat_next[core].beat_index_a = {stream_beat_pair[source], 1'b0};
      beat_next[core].beat_value_a = stream_beat_value[source][0];
      beat_next[core].beat_index_b = {stream_beat_pair[source], 1'b1};
      beat_next[core].beat_value_b = stream_beat_value[source][1];
      if (core == 0 || !lockstep) begin
        beat_next[core].restart    = stream_restart[source];
        beat_next[core].restart_pc = stream_restart_pc[source];
      end else begin
        beat_next[core].restart    = stagger_restart_q[StaggerCycles-1] && !stream_start[0];
        beat_next[core].restart_pc = stagger_restart_pc_q[StaggerCycles-1];
      end
    end
  end

  // Delay core 1's restart in lockstep; a new start cancels it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stagger_restart_q    <= '0;
      stagger_restart_pc_q <= '0;
    end else begin
      stagger_restart_q    <= {stagger_restart_q[StaggerCycles-2:0], stream_restart[0]};
      stagger_restart_pc_q <= {stagger_restart_pc_q[StaggerCycles-2:0], stream_restart_pc[0]};
      if (stream_start[0]) begin
        stagger_restart_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_next;
    end
  end

  // Withhold a registered restart that a new restore pulse or an abort overtakes, so that a
  // core never leaves the halted state with abort high or in the middle of a new stream
  for (genvar core = 0; core < NumCores; core++) begin : g_restart
    assign restart_out[core] = beat_q[core].restart && !seq_checkpoint_abort_i[core]
        && !stream_start[lockstep ? 0 : core];
  end

  // Report done with the restart of the context's last core
  assign restore_done[0] = lockstep ? restart_out[1] : restart_out[0];
  assign restore_done[1] = !lockstep && restart_out[1];

  // Merge the errors of the files of each context, worst first. A log-slot error ranks above a
  // corrected one, as in the streamer, because a double error there must roll back before the
  // next VP makes the slot checkpoint data.
  always_comb begin
    for (int unsigned file = 0; file < NumCores; file++) begin
      file_error_rank[file] = error_rank(stream_error[file].valid, stream_error[file].validated,
                                         stream_error[file].uncorrectable);
    end
  end

  always_comb begin
    error_next = '0;
    if (lockstep) begin
      if (file_error_rank[1] > file_error_rank[0]) begin
        error_next[0] = stream_error[1];
      end else begin
        error_next[0] = stream_error[0];
      end
    end else begin
      error_next = stream_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= error_next;
    end
  end

  // Only the mode and boot addresses of the configuration are used, and file 1 is never copied
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.interval, cfg_i.watermark, cfg_i.retry_limit, cfg_i.region,
                           stream_active[1], stream_copy_valid[1], stream_copy_code[1]};

  always_comb begin
    checkpoint_core_beat_o = beat_q;
    for (int unsigned core = 0; core < NumCores; core++) begin
      checkpoint_core_beat_o[core].restart = restart_out[core];
    end
  end

  // Hold the VP of a context while a dirty log slot of its files is in the scrub decode
  assign checkpoint_seq_scrub_busy_o[0] = stream_scrub_busy[0] || (lockstep && stream_scrub_busy[1]);
  assign checkpoint_seq_scrub_busy_o[1] = !lockstep && stream_scrub_busy[1];

  assign checkpoint_seq_restore_done_o = restore_done;
  assign checkpoint_seq_error_o = error_q;

endmodule
