// Checkpoint restore streamer and scrubber

module srr_checkpoint_stream
  import srr_pkg::*;
#(
    parameter logic FileIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic scrub_enable_i,
    input logic [CheckpointWords-1:0] select_i,
    input logic [CheckpointWords-1:0] dirty_i,
    input logic [CheckpointWords-1:0][1:0] slot_write_i,
    output logic [1:0][$clog2(RestoreBeats)-1:0] read_pair_o,
    output logic [1:0] read_slot_o,
    input logic [1:0][CheckpointCodeWidth-1:0] read_code_i,
    output logic active_o,
    output logic beat_valid_o,
    output logic [$clog2(RestoreBeats)-1:0] beat_pair_o,
    output srr_word_t [1:0] beat_value_o,
    output logic [1:0] beat_copy_valid_o,
    output logic [1:0][CheckpointCodeWidth-1:0] beat_code_o,
    output logic restart_o,
    output srr_addr_t restart_pc_o,
    output logic [1:0] writeback_valid_o,
    output logic [1:0][$clog2(RestoreBeats)-1:0] writeback_pair_o,
    output logic [1:0] writeback_slot_o,
    output logic [1:0][CheckpointCodeWidth-1:0] writeback_code_o,
    output srr_error_t error_o,
    output logic scrub_log_busy_o,
    input srr_st_checkpoint_t selftest_i,
    output srr_st_verdict_t [1:0] selftest_result_o
);

  localparam int unsigned PairWidth = $clog2(RestoreBeats);
  localparam int unsigned CodeWidth = CheckpointCodeWidth;
  localparam int unsigned CheckWidth = CheckpointCheckWidth;
  localparam int unsigned ScrubWidth = RegIndexWidth + 1;
  localparam logic [PairWidth-1:0] LastPair = PairWidth'(RestoreBeats - 1);

  typedef logic [CodeWidth-1:0] code_t;

  // Error candidate of one decoded word, ranked by severity
  typedef struct packed {
    logic valid;
    logic validated;
    logic uncorrectable;
  } severity_t;

  // Read stage
  logic                                               active_q;
  logic           [    PairWidth-1:0]                 beat_count_q;
  logic           [   ScrubWidth-1:0]                 scrub_position_q;
  logic                                               restore_read;
  logic                                               scrub_read;
  logic           [RegIndexWidth-1:0]                 scrub_word;
  logic                                               scrub_slot;

  // Decode stage
  logic                                               decode_valid_q;
  logic                                               decode_restore_q;
  logic           [              1:0]                 decode_port_q;
  logic           [    PairWidth-1:0]                 decode_pair_q;
  logic           [              1:0]                 decode_slot_q;
  logic           [              1:0]                 decode_stale_q;
  code_t          [              1:0]                 decode_code_q;
  srr_word_t      [              1:0]                 decode_info;
  logic           [              1:0][CheckWidth-1:0] decode_check;
  logic           [              1:0][CheckWidth-1:0] decode_syndrome;
  srr_ecc_class_e [              1:0]                 decode_class;
  logic           [              1:0]                 decode_live_checkpoint;
  logic           [              1:0]                 decode_live_log;
  logic           [              1:0]                 restore_word;
  logic           [              1:0]                 scrub_word_valid;
  severity_t      [              1:0]                 severity;
  logic                                               error_port;
  logic                                               last_beat_q;
  srr_addr_t                                          restart_pc_q;
  logic                                               scrub_log_q;

  // Stream sixteen pairs after a start; a new start begins again at pair 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      beat_count_q <= '0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      beat_count_q <= '0;
    end else if (active_q) begin
      active_q     <= beat_count_q != LastPair;
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  // Scrub one slot in every cycle without a restore read
  assign restore_read = active_q;
  assign scrub_read   = !active_q && !start_i && scrub_enable_i;
  assign scrub_word   = scrub_position_q[ScrubWidth-1:1];
  assign scrub_slot   = scrub_position_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_position_q <= '0;
    end else if (scrub_read) begin
      scrub_position_q <= scrub_position_q + 1'b1;
    end
  end

  // Address the file
  for (genvar port = 0; port < 2; port++) begin : g_read
    assign read_pair_o[port] = restore_read ? beat_count_q : scrub_word[RegIndexWidth-1:1];
    assign read_slot_o[port] = restore_read ? select_i[{beat_count_q, 1'(port)}] : scrub_slot;
  end

  // Register the read words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q   <= 1'b0;
      decode_restore_q <= 1'b0;
      decode_port_q    <= '0;
      decode_pair_q    <= '0;
      decode_slot_q    <= '0;
      decode_stale_q   <= '0;
    end else begin
      decode_valid_q   <= !start_i && (restore_read || scrub_read);
      decode_restore_q <= restore_read;
      decode_port_q    <= restore_read ? 2'b11 : {scrub_word[0], !scrub_word[0]};
      decode_pair_q    <= read_pair_o[0];
      decode_slot_q    <= read_slot_o;
      for (int port = 0; port < 2; port++) begin
        decode_stale_q[port] <= slot_write_i[{read_pair_o[port], 1'(port)}][read_slot_o[port]];
      end
    end
  end

  // Mark a scrub read of a dirty log slot for the decode cycle. A double error found there holds
  // off the VP of that cycle, which would turn the slot into the checkpoint before the report
  // arrives. The verdict is part of the mark because the two scrubbers of a lockstep context run
  // at different positions, and together their unqualified marks could hold off every VP.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_log_q <= 1'b0;
    end else begin
      scrub_log_q <= scrub_read && (select_i[scrub_word] != scrub_slot) && dirty_i[scrub_word]
          && !slot_write_i[scrub_word][scrub_slot];
    end
  end

  assign scrub_log_busy_o = scrub_log_q && ((decode_port_q[0] && decode_class[0] == ECC_DOUBLE)
      || (decode_port_q[1] && decode_class[1] == ECC_DOUBLE));

  // The code words are data and need no reset. The self-test word enters ahead of the register,
  // to keep its mux off the decoder path.
  always_ff @(posedge clk_i) begin
    decode_code_q <= selftest_i.enable ? {2{selftest_i.code}} : read_code_i;
  end

  // Decode both words
  for (genvar port = 0; port < 2; port++) begin : g_decode
    srr_hsiao_dec #(
        .InfoWidth (DataWidth),
        .CheckWidth(CheckWidth)
    ) u_dec (
        .info_i     (decode_code_q[port][DataWidth-1:0]),
        .check_i    (decode_code_q[port][CodeWidth-1:DataWidth]),
        .info_o     (decode_info[port]),
        .check_o    (decode_check[port]),
        .syndrome_o (decode_syndrome[port]),
        .ecc_class_o(decode_class[port])
    );

    assign decode_live_checkpoint[port] = select_i[{decode_pair_q, 1'(port)}]
        == decode_slot_q[port];
    assign decode_live_log[port] = !decode_live_checkpoint[port]
        && dirty_i[{decode_pair_q, 1'(port)}];

    assign selftest_result_o[port] = '{
            ecc_class: decode_class[port],
            data_match: decode_info[port] == selftest_i.pattern,
            syndrome: JournalCheckWidth'(decode_syndrome[port])
        };

    assign restore_word[port] = decode_valid_q && decode_restore_q && !start_i;
    assign scrub_word_valid[port] = decode_valid_q && !decode_restore_q && !start_i
        && !selftest_i.enable
        && decode_port_q[port] && !decode_stale_q[port]
        && (decode_live_checkpoint[port] || decode_live_log[port]);

    // Rank the error: a double error in the checkpoint or in the stream escalates, one in a
    // dirty log slot rolls back, and a single error is corrected and logged
    always_comb begin
      severity[port] = '0;
      if (restore_word[port] || scrub_word_valid[port]) begin
        if (decode_class[port] == ECC_DOUBLE) begin
          severity[port].valid         = 1'b1;
          severity[port].validated     = restore_word[port] || decode_live_checkpoint[port];
          severity[port].uncorrectable = severity[port].validated;
        end else if (decode_class[port] == ECC_CORRECTED) begin
          severity[port].valid     = 1'b1;
          severity[port].validated = 1'b1;
        end
      end
    end

    // Write corrections back to the slot they were read from
    assign writeback_valid_o[port] = (restore_word[port] || scrub_word_valid[port])
        && (decode_class[port] == ECC_CORRECTED) && !decode_stale_q[port];
    assign writeback_pair_o[port] = decode_pair_q;
    assign writeback_slot_o[port] = decode_slot_q[port];
    assign writeback_code_o[port] = {decode_check[port], decode_info[port]};

    assign beat_copy_valid_o[port] = restore_word[port] && (decode_class[port] != ECC_DOUBLE);
    assign beat_code_o[port] = {decode_check[port], decode_info[port]};
  end

  assign beat_valid_o = restore_word[0];
  assign beat_pair_o  = decode_pair_q;
  assign beat_value_o = decode_info;

  // Report the worse of the two words
  always_comb begin
    if (severity[1].valid && (!severity[0].valid || severity[1].uncorrectable
                              || (!severity[1].validated && !severity[0].uncorrectable))) begin
      error_port = 1'b1;
    end else begin
      error_port = 1'b0;
    end
  end

  always_comb begin
    error_o = '0;
    error_o.valid = severity[error_port].valid;
    error_o.cause = error_o.valid ? ERR_CHECKPOINT_ECC : ERR_NONE;
    error_o.validated = severity[error_port].validated;
    error_o.uncorrectable = severity[error_port].uncorrectable;
    error_o.addr = AddrWidth'({FileIndex, decode_slot_q[error_port], decode_pair_q, error_port});
    error_o.syndrome = JournalCheckWidth'(decode_syndrome[error_port]);
  end

  // Restart one cycle after the last beat with the checkpoint PC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_beat_q <= 1'b0;
    end else begin
      last_beat_q <= beat_valid_o && (decode_pair_q == LastPair);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pc_q <= '0;
    end else if (beat_valid_o && (decode_pair_q == '0)) begin
      restart_pc_q <= decode_info[0];
    end
  end

  assign restart_o    = last_beat_q && !start_i;
  assign restart_pc_o = restart_pc_q;
  assign active_o     = active_q;

endmodule
