// Journal drain engine

module srr_drain
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned BeatDepth    = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  srr_config_t                               cfg_i,
    input  srr_tag_t          [JournalDepth-1:0]      journal_tags_i,
    input  srr_ring_t         [ NumContexts-1:0]      journal_rings_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic              [    NumBanks-1:0]      drain_journal_read_valid_o,
    output srr_slot_t         [    NumBanks-1:0]      drain_journal_read_slot_o,
    input  logic              [    NumBanks-1:0]      journal_drain_read_grant_i,
    input  logic              [    NumBanks-1:0]      journal_drain_read_data_valid_i,
    input  srr_journal_code_t [    NumBanks-1:0]      journal_drain_read_code_i,
    output logic              [ NumContexts-1:0]      drain_journal_free_valid_o,
    output logic              [ NumContexts-1:0][2:0] drain_journal_free_count_o,
    input  logic              [ NumContexts-1:0]      journal_drain_free_hold_i,
    output logic                                      drain_mem_aw_valid_o,
    output srr_axi_ax_t                               drain_mem_aw_o,
    input  logic                                      mem_drain_aw_ready_i,
    output logic                                      drain_mem_w_valid_o,
    output srr_axi_w_t                                drain_mem_w_o,
    input  logic                                      mem_drain_w_ready_i,
    input  logic                                      mem_drain_b_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  srr_axi_b_t                                mem_drain_b_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      drain_mem_b_ready_o,
    input  logic                                      seq_drain_stop_i,
    output logic              [ NumContexts-1:0]      drain_seq_idle_o,
    output srr_error_t        [ NumContexts-1:0]      drain_seq_error_o,
    input  logic                                      apb_drain_selftest_enable_i,
    input  srr_journal_info_t                         apb_drain_selftest_pattern_i,
    output srr_st_verdict_t   [    NumBanks-1:0]      drain_apb_selftest_o
);

  localparam int unsigned SlotIndexWidth = $clog2(JournalDepth);
  localparam int unsigned BeatIndexWidth = $clog2(BeatDepth);
  localparam int unsigned BurstLengthWidth = $clog2(DrainBurstMax + 1);
  localparam int unsigned TransactionIndexWidth = $clog2(DrainOutstanding);
  localparam int unsigned TransactionPointerWidth = TransactionIndexWidth + 1;
  localparam int unsigned NumErrorSources = NumBanks + 1;
  localparam int unsigned ResponseSource = NumBanks;

  // One write transaction from AW decision to B
  typedef struct packed {
    logic                        ring;
    logic                        device;
    logic [BurstLengthWidth-1:0] length;
    srr_word_addr_t              word_addr;
  } transaction_t;

  // Read in flight between grant and code word
  typedef struct packed {
    logic                      valid;
    logic                      ring;
    logic [BeatIndexWidth-1:0] index;
  } read_pipe_t;

  // Error waiting for its report slot
  typedef struct packed {
    logic       ring;
    srr_error_t error;
  } error_event_t;

  // Lanes
  logic [NumContexts-1:0] lane_enable;
  logic [NumContexts-1:0][NumBanks-1:0] lane_read_valid;
  srr_slot_t [NumContexts-1:0][NumBanks-1:0] lane_read_slot;
  logic [NumContexts-1:0][NumBanks-1:0] lane_read_accept;
  logic [NumContexts-1:0][NumBanks-1:0][BeatIndexWidth-1:0] lane_read_index;
  logic [NumContexts-1:0][NumBanks-1:0] decode_lane_write;
  logic [NumContexts-1:0] lane_issue_ready;
  logic [NumContexts-1:0][BurstLengthWidth-1:0] lane_issue_length;
  logic [NumContexts-1:0] lane_issue_device;
  srr_word_addr_t [NumContexts-1:0] lane_issue_word_addr;
  logic [NumContexts-1:0] issue_lane_take;
  srr_word_t [NumContexts-1:0] lane_w_data;
  srr_strb_t [NumContexts-1:0] lane_w_strb;
  logic [NumContexts-1:0] w_lane_take;

  // Banks
  logic [NumBanks-1:0] bank_read_valid;
  srr_slot_t [NumBanks-1:0] bank_read_slot;
  srr_word_addr_t [NumBanks-1:0] bank_tag_word_addr;
  logic [NumBanks-1:0] bank_tag_device;
  read_pipe_t [NumBanks-1:0] read_pipe_grant_q;
  read_pipe_t [NumBanks-1:0] read_pipe_code_q;
  logic [NumBanks-1:0] decode_accept;
  logic [NumBanks-1:0][BeatIndexWidth-1:0] decode_index;
  srr_journal_info_t [NumBanks-1:0] decode_info;
  logic [NumBanks-1:0][JournalCheckWidth-1:0] decode_syndrome;
  // Corrected check bits are never written back from the drain
  // verilator lint_off UNUSEDSIGNAL
  logic [NumBanks-1:0][JournalCheckWidth-1:0] decode_check;
  // verilator lint_on UNUSEDSIGNAL
  srr_ecc_class_e [NumBanks-1:0] decode_class;
  logic [NumBanks-1:0] decode_changed;
  logic [NumBanks-1:0] decode_single;
  logic [NumBanks-1:0] decode_double_bank;
  logic decode_double;
  logic containment_q;

  // Write transactions
  transaction_t transaction_q[DrainOutstanding];
  logic [TransactionPointerWidth-1:0] transaction_write_q;
  logic [TransactionPointerWidth-1:0] transaction_w_q;
  logic [TransactionPointerWidth-1:0] transaction_b_q;
  logic [TransactionPointerWidth-1:0] outstanding;
  logic table_empty;
  logic table_full;
  logic device_pending;
  logic w_ring;
  logic [BurstLengthWidth-1:0] w_length;
  transaction_t b_transaction;

  // AW
  logic aw_valid_q;
  srr_axi_ax_t aw_q;
  logic aw_slot_free;
  logic issue_allowed;
  logic issue;
  logic issue_ring;
  logic prefer_ring_q;
  transaction_t issue_transaction;

  // W
  logic w_valid_q;
  srr_axi_w_t w_q;
  logic [BurstLengthWidth-1:0] w_beat_q;
  logic w_pending;
  logic w_load;
  logic w_hold;
  logic w_last;

  // B and frees
  logic b_ready_q;
  logic b_accept;
  logic b_error;
  logic [NumContexts-1:0] free_valid_q;
  logic [NumContexts-1:0][BurstLengthWidth-1:0] free_count_q;
  logic [NumContexts-1:0] free_held;
  logic [NumContexts-1:0] free_take;

  // Error reports
  error_event_t [NumErrorSources-1:0] error_event;
  error_event_t [NumErrorSources-1:0] error_pending_q;
  logic [NumErrorSources-1:0] error_taken;
  srr_error_t [NumContexts-1:0] error_report_d;
  srr_error_t [NumContexts-1:0] error_report_q;

  // Rank error causes, lower is more urgent
  function automatic logic [1:0] error_rank(srr_error_cause_e cause);
    case (cause)
      ERR_JOURNAL_DOUBLE: return 2'd0;
      ERR_DRAIN_RESPONSE: return 2'd1;
      default:            return 2'd2;
    endcase
  endfunction

  // Ring lanes; lockstep uses ring 0 over both banks
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_lane
    assign lane_enable[ring] = (ring == 0) || (cfg_i.mode == MODE_SPLIT);

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_write
      assign decode_lane_write[ring][bank] = decode_accept[bank] &&
          (read_pipe_code_q[bank].ring == 1'(ring));
    end

    srr_drain_lane #(
        .JournalDepth(JournalDepth),
        .BeatDepth   (BeatDepth),
        .Ring        (ring)
    ) u_lane (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .mode_i                      (cfg_i.mode),
        .enable_i                    (lane_enable[ring]),
        .ring_i                      (journal_rings_i[ring]),
        .free_valid_i                (free_take[ring]),
        .free_count_i                (free_count_q[ring]),
        .lane_journal_read_valid_o   (lane_read_valid[ring]),
        .lane_journal_read_slot_o    (lane_read_slot[ring]),
        .journal_lane_read_grant_i   (journal_drain_read_grant_i),
        .journal_lane_tag_word_addr_i(bank_tag_word_addr),
        .journal_lane_tag_device_i   (bank_tag_device),
        .lane_pipe_read_accept_o     (lane_read_accept[ring]),
        .lane_pipe_read_index_o      (lane_read_index[ring]),
        .decode_lane_write_i         (decode_lane_write[ring]),
        .decode_lane_index_i         (decode_index),
        .decode_lane_info_i          (decode_info),
        .decode_lane_changed_i       (decode_changed),
        .lane_issue_ready_o          (lane_issue_ready[ring]),
        .lane_issue_length_o         (lane_issue_length[ring]),
        .lane_issue_device_o         (lane_issue_device[ring]),
        .lane_issue_word_addr_o      (lane_issue_word_addr[ring]),
        .issue_lane_take_i           (issue_lane_take[ring]),
        .lane_w_data_o               (lane_w_data[ring]),
        .lane_w_strb_o               (lane_w_strb[ring]),
        .w_lane_take_i               (w_lane_take[ring])
    );
  end

  // Bank reads; each bank serves exactly one lane in either mode
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [SlotIndexWidth-2:0] row;

    // Steer by mode, not by request, to keep the slot off the request path
    assign bank_read_valid[bank] = lane_read_valid[0][bank] || lane_read_valid[1][bank];
    assign bank_read_slot[bank] = (cfg_i.mode == MODE_SPLIT && bank == 1) ?
        lane_read_slot[1][bank] : lane_read_slot[0][bank];

    // Select the tag of the requested slot among this bank's slots only
    assign row = bank_read_slot[bank][SlotIndexWidth-1:1];
    assign bank_tag_word_addr[bank] = journal_tags_i[{row, 1'(bank)}].word_addr;
    assign bank_tag_device[bank] = journal_tags_i[{row, 1'(bank)}].device;

    // Follow each accepted read to its code word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_pipe_grant_q[bank] <= '0;
        read_pipe_code_q[bank]  <= '0;
      end else begin
        read_pipe_grant_q[bank].valid <= lane_read_accept[0][bank] || lane_read_accept[1][bank];
        read_pipe_grant_q[bank].ring <= lane_read_accept[1][bank];
        read_pipe_grant_q[bank].index <= lane_read_accept[1][bank] ? lane_read_index[1][bank] :
            lane_read_index[0][bank];
        read_pipe_code_q[bank] <= read_pipe_grant_q[bank];
      end
    end

    // Decode the code word
    srr_hsiao_dec #(
        .InfoWidth (JournalInfoWidth),
        .CheckWidth(JournalCheckWidth)
    ) u_decoder (
        .info_i     (journal_drain_read_code_i[bank].info),
        .check_i    (journal_drain_read_code_i[bank].check),
        .info_o     (decode_info[bank]),
        .check_o    (decode_check[bank]),
        .syndrome_o (decode_syndrome[bank]),
        .ecc_class_o(decode_class[bank])
    );

    assign decode_accept[bank] = journal_drain_read_data_valid_i[bank] &&
        read_pipe_code_q[bank].valid;

    assign drain_apb_selftest_o[bank] = '{
            ecc_class: decode_class[bank],
            data_match: decode_info[bank] == apb_drain_selftest_pattern_i,
            syndrome: decode_syndrome[bank]
        };
    assign decode_index[bank] = read_pipe_code_q[bank].index;
    assign decode_changed[bank] =
        (decode_info[bank].word_addr != journal_drain_read_code_i[bank].info.word_addr) ||
        (decode_info[bank].device != journal_drain_read_code_i[bank].info.device);
    assign decode_single[bank] = decode_accept[bank] && !apb_drain_selftest_enable_i &&
        (decode_class[bank] == ECC_CORRECTED);
    assign decode_double_bank[bank] = decode_accept[bank] && !apb_drain_selftest_enable_i &&
        (decode_class[bank] == ECC_DOUBLE);

    // Report a corrected or uncorrectable beat
    always_comb begin
      error_event[bank] = '0;
      error_event[bank].ring = read_pipe_code_q[bank].ring;
      error_event[bank].error.valid = decode_single[bank] || decode_double_bank[bank];
      error_event[bank].error.cause         = decode_double_bank[bank] ? ERR_JOURNAL_DOUBLE :
          ERR_JOURNAL_SINGLE;
      error_event[bank].error.validated = 1'b1;
      error_event[bank].error.uncorrectable = decode_double_bank[bank];
      error_event[bank].error.addr = {decode_info[bank].word_addr, 2'b00};
      error_event[bank].error.syndrome = decode_syndrome[bank];
    end
  end

  assign drain_journal_read_valid_o = bank_read_valid;
  assign drain_journal_read_slot_o = bank_read_slot;

  // Stop every new AW once a validated entry fails to decode
  assign decode_double = |decode_double_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      containment_q <= 1'b0;
    end else if (decode_double) begin
      containment_q <= 1'b1;
    end
  end

  // Transaction table state
  assign outstanding = transaction_write_q - transaction_b_q;
  assign table_empty = outstanding == '0;
  assign table_full = outstanding == TransactionPointerWidth'(DrainOutstanding);
  assign w_ring = transaction_q[transaction_w_q[TransactionIndexWidth-1:0]].ring;
  assign w_length = transaction_q[transaction_w_q[TransactionIndexWidth-1:0]].length;
  assign b_transaction = transaction_q[transaction_b_q[TransactionIndexWidth-1:0]];

  // A device write waits for an empty table and holds back everything behind it
  assign device_pending = !table_empty && b_transaction.device;
  assign aw_slot_free = !aw_valid_q || mem_drain_aw_ready_i;
  assign issue_allowed = aw_slot_free && !table_full && !device_pending && !seq_drain_stop_i &&
      !containment_q && !decode_double;

  // Serve the rings round robin; a waiting device write keeps its turn
  assign issue_ring = lane_issue_ready[prefer_ring_q] ? prefer_ring_q : !prefer_ring_q;
  assign issue = issue_allowed && lane_issue_ready[issue_ring] &&
      (!lane_issue_device[issue_ring] || table_empty);

  always_comb begin
    issue_lane_take = '0;
    issue_lane_take[issue_ring] = issue;
  end

  assign issue_transaction = '{
          ring: issue_ring,
          device: lane_issue_device[issue_ring],
          length: lane_issue_length[issue_ring],
          word_addr: lane_issue_word_addr[issue_ring]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_ring_q <= 1'b0;
    end else if (issue) begin
      prefer_ring_q <= !issue_ring;
    end
  end

  // Record the transaction
  always_ff @(posedge clk_i) begin
    if (issue) begin
      transaction_q[transaction_write_q[TransactionIndexWidth-1:0]] <= issue_transaction;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transaction_write_q <= '0;
    end else if (issue) begin
      transaction_write_q <= transaction_write_q + TransactionPointerWidth'(1);
    end
  end

  // Present the AW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
    end else if (mem_drain_aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q <= '0;
    end else if (issue) begin
      aw_q.id    <= MemWriteId;
      aw_q.addr  <= {issue_transaction.word_addr, 2'b00};
      aw_q.len   <= 8'(issue_transaction.length - BurstLengthWidth'(1));
      aw_q.size  <= AxiSizeWord;
      aw_q.burst <= AxiBurstIncr;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= issue_transaction.device ? AxiCacheDevice : AxiCacheNormal;
      aw_q.prot  <= 3'b000;
    end
  end

  assign drain_mem_aw_valid_o = aw_valid_q;
  assign drain_mem_aw_o = aw_q;

  // Send W beats in AW order
  assign w_pending = transaction_w_q != transaction_write_q;

  // Keep the beats of an AW that the stop holds back off the port as well
  assign w_hold = seq_drain_stop_i && aw_valid_q
      && (transaction_w_q == transaction_write_q - TransactionPointerWidth'(1));
  assign w_load = w_pending && !w_hold && (!w_valid_q || mem_drain_w_ready_i);
  assign w_last = w_beat_q == w_length - BurstLengthWidth'(1);

  always_comb begin
    w_lane_take = '0;
    w_lane_take[w_ring] = w_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q        <= '0;
      transaction_w_q <= '0;
    end else if (w_load) begin
      w_beat_q <= w_last ? '0 : w_beat_q + BurstLengthWidth'(1);
      if (w_last) begin
        transaction_w_q <= transaction_w_q + TransactionPointerWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
    end else if (mem_drain_w_ready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q <= '0;
    end else if (w_load) begin
      w_q.data <= lane_w_data[w_ring];
      w_q.strb <= lane_w_strb[w_ring];
      w_q.last <= w_last;
    end
  end

  assign drain_mem_w_valid_o = w_valid_q;
  assign drain_mem_w_o = w_q;

  // Accept every B; the journal takes every free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  // Take no B while a free waits for the journal, so at most one free per ring is pending
  assign drain_mem_b_ready_o = b_ready_q && !(|free_held);
  assign b_accept = mem_drain_b_valid_i && drain_mem_b_ready_o;
  assign b_error = b_accept && mem_drain_b_i.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transaction_b_q <= '0;
    end else if (b_accept) begin
      transaction_b_q <= transaction_b_q + TransactionPointerWidth'(1);
    end
  end

  // Free the transaction's entries at the head of its ring. The journal holds a free while it
  // repairs a tag of the ring, and the free then waits here.
  assign free_held = free_valid_q & journal_drain_free_hold_i;
  assign free_take = free_valid_q & ~journal_drain_free_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= '0;
      free_count_q <= '0;
    end else begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        if (!free_held[ring]) begin
          free_valid_q[ring] <= b_accept && (b_transaction.ring == 1'(ring));
          if (b_accept && (b_transaction.ring == 1'(ring))) begin
            free_count_q[ring] <= b_transaction.length;
          end
        end
      end
    end
  end

  assign drain_journal_free_valid_o = free_take;
  assign drain_journal_free_count_o = free_count_q;

  // Report a failed write with the transaction's address
  always_comb begin
    error_event[ResponseSource]                     = '0;
    error_event[ResponseSource].ring                = b_transaction.ring;
    error_event[ResponseSource].error.valid         = b_error;
    error_event[ResponseSource].error.cause         = ERR_DRAIN_RESPONSE;
    error_event[ResponseSource].error.validated     = 1'b1;
    error_event[ResponseSource].error.uncorrectable = 1'b0;
    error_event[ResponseSource].error.addr          = {b_transaction.word_addr, 2'b00};
  end

  // Pick one report per context and cycle, the most urgent first
  always_comb begin
    logic [1:0] best_rank;
    logic       found;
    int         best_source;
    error_taken    = '0;
    error_report_d = '0;
    for (int ring = 0; ring < NumContexts; ring++) begin
      found       = 1'b0;
      best_rank   = 2'd3;
      best_source = 0;
      for (int source = 0; source < NumErrorSources; source++) begin
        if (error_pending_q[source].error.valid && (error_pending_q[source].ring == 1'(ring)) &&
            (error_rank(
                error_pending_q[source].error.cause
            ) < best_rank)) begin
          found       = 1'b1;
          best_rank   = error_rank(error_pending_q[source].error.cause);
          best_source = source;
        end
      end
      if (found) begin
        error_taken[best_source] = 1'b1;
        error_report_d[ring]     = error_pending_q[best_source].error;
      end
    end
  end

  // Hold each source's event until reported; a more urgent event replaces a waiting one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= '0;
    end else begin
      for (int source = 0; source < NumErrorSources; source++) begin
        if (error_event[source].error.valid &&
            (!error_pending_q[source].error.valid || error_taken[source] ||
             (error_rank(
                error_event[source].error.cause
            ) < error_rank(
                error_pending_q[source].error.cause
            )))) begin
          error_pending_q[source] <= error_event[source];
        end else if (error_taken[source]) begin
          error_pending_q[source].error.valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_report_q <= '0;
    end else begin
      error_report_q <= error_report_d;
    end
  end

  assign drain_seq_error_o = error_report_q;

  // Validated count includes every entry still waiting for its B
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_idle
    assign drain_seq_idle_o[ring] = journal_rings_i[ring].validated_count == '0;
  end

endmodule
