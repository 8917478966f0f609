// Journal tag repair

module srr_journal_repair
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  srr_mode_e                                               mode_i,
    input  logic            [JournalDepth-1:0]                      candidate_i,
    input  srr_tag_t        [JournalDepth-1:0]                      tags_i,
    output logic            [    NumBanks-1:0]                      read_valid_o,
    output srr_slot_t                                               read_slot_o,
    input  logic            [    NumBanks-1:0]                      read_grant_i,
    input  logic            [    NumBanks-1:0][JournalRamWidth-1:0] ram_rdata_i,
    input  logic                                                    write_block_i,
    input  srr_slot_t                                               land_slot_i,
    input  srr_word_addr_t                                          land_word_addr_i,
    output logic                                                    land_hold_o,
    output logic                                                    write_valid_o,
    output srr_slot_t                                               write_slot_o,
    output srr_word_addr_t                                          write_word_addr_o,
    output srr_strb_t                                               write_mask_o,
    output logic                                                    write_device_o,
    output logic            [ NumContexts-1:0]                      busy_o,
    output logic            [ NumContexts-1:0]                      failed_o,
    output logic                                                    report_valid_o,
    output logic                                                    report_ring_o,
    output srr_error_t                                              report_o,
    input  logic                                                    report_taken_i,
    input  srr_st_journal_t                                         selftest_i,
    output srr_st_verdict_t                                         selftest_verdict_o
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);

  typedef enum logic [2:0] {
    REPAIR_IDLE    = 3'd0,
    REPAIR_READ    = 3'd1,
    REPAIR_CAPTURE = 3'd2,
    REPAIR_DECODE  = 3'd3,
    REPAIR_FAILED  = 3'd4
  } repair_state_e;

  repair_state_e                             state_q;
  repair_state_e                             state_d;
  srr_slot_t                                 slot_q;
  logic                                      landed_q;
  logic                                      slot_ring;
  logic                                      slot_bank;
  srr_journal_code_t                         code_q;
  logic                                      report_valid_q;
  logic                                      report_ring_q;
  srr_error_t                                report_q;
  logic                                      rewrite_q;
  logic                                      rewrite_ring_q;
  srr_word_addr_t                            rewrite_word_addr_q;
  logic                                      rewrite_seen;
  logic                                      rewrite_report;
  logic                                      owned;
  srr_slot_t                                 owned_slot;

  logic                                      pick_valid;
  srr_slot_t                                 pick_slot;
  // The flags and the corrected data are not written back
  // verilator lint_off UNUSEDSIGNAL
  srr_tag_t                                  slot_tag;
  srr_journal_info_t                         corrected_info;
  logic              [JournalCheckWidth-1:0] corrected_check;
  logic              [JournalCheckWidth-1:0] syndrome;
  // verilator lint_on UNUSEDSIGNAL
  srr_ecc_class_e                            ecc_class;
  logic                                      decode_done;

  // Pick the lowest entry that needs a repair
  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int slot = int'(JournalDepth) - 1; slot >= 0; slot--) begin
      if (candidate_i[slot]) begin
        pick_valid = 1'b1;
        pick_slot  = SlotWidth'(slot);
      end
    end
  end

  assign slot_tag  = tags_i[slot_q[SlotBits-1:0]];
  assign slot_bank = slot_q[0];
  assign slot_ring = (mode_i == MODE_SPLIT) ? slot_q[0] : 1'b0;

  // Read the entry's word, decode it with the flop fields, write the fields back
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      REPAIR_IDLE: begin
        if (pick_valid && !report_valid_q && !rewrite_q) begin
          state_d = REPAIR_READ;
        end
      end
      REPAIR_READ: begin
        if (read_grant_i[slot_bank]) begin
          state_d = REPAIR_CAPTURE;
        end
      end
      REPAIR_CAPTURE: state_d = REPAIR_DECODE;
      REPAIR_DECODE: begin
        if (ecc_class == ECC_DOUBLE) begin
          state_d = REPAIR_FAILED;
        end else if (!write_block_i) begin
          state_d = REPAIR_IDLE;
        end
      end
      default: state_d = REPAIR_FAILED;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= REPAIR_IDLE;
      slot_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == REPAIR_IDLE && state_d == REPAIR_READ) begin
        slot_q <= pick_slot;
      end
    end
  end

  // Note a store that lands in the entry after the read. Only an entry of the closing epoch can
  // take one, and its landing has written fields and check bits that the decode of the older word
  // must not overwrite.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= 1'b0;
    end else if (state_q == REPAIR_IDLE) begin
      landed_q <= 1'b0;
    end else if ((state_q == REPAIR_CAPTURE || state_q == REPAIR_DECODE) && write_block_i &&
                 land_slot_i == slot_q) begin
      landed_q <= 1'b1;
    end
  end

  // Note a closing store that lands in a failing entry which the repair neither works on nor
  // starts on in this cycle. The landing writes correct fields and check bits, so the entry needs
  // no repair, but the upset must still be logged as a corrected tag error.
  assign owned = (state_q != REPAIR_IDLE) || (state_d == REPAIR_READ);
  assign owned_slot = (state_q == REPAIR_IDLE) ? pick_slot : slot_q;
  assign rewrite_seen = write_block_i && candidate_i[land_slot_i[SlotBits-1:0]] &&
      !(owned && owned_slot == land_slot_i) && state_q != REPAIR_FAILED;
  assign rewrite_report = rewrite_q && state_q == REPAIR_IDLE && !report_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_q <= 1'b0;
      rewrite_ring_q <= 1'b0;
      rewrite_word_addr_q <= '0;
    end else if (rewrite_seen) begin
      rewrite_q <= 1'b1;
      rewrite_ring_q <= (mode_i == MODE_SPLIT) ? land_slot_i[0] : 1'b0;
      rewrite_word_addr_q <= land_word_addr_i;
    end else if (rewrite_report) begin
      rewrite_q <= 1'b0;
    end
  end

  // Hold every insert landing until the noted rewrite has been reported, so that a second one
  // cannot overwrite the note. A failed repair escalates and reports nothing more.
  assign land_hold_o = rewrite_q && state_q != REPAIR_FAILED;

  // Capture the macro output in the cycle after the grant, with the fields beside it. The
  // self-test word is loaded into the same register, so no mux sits between it and the decoder,
  // whose output feeds the tag encoder of the write-back.
  always_ff @(posedge clk_i) begin
    if (selftest_i.enable) begin
      code_q <= selftest_i.code;
    end else if (state_q == REPAIR_CAPTURE) begin
      code_q.info.word_addr <= slot_tag.word_addr;
      code_q.info.mask <= slot_tag.mask;
      code_q.info.device <= slot_tag.device;
      code_q.info.data <= ram_rdata_i[slot_bank][JournalRamWidth-1-:DataWidth];
      code_q.check <= ram_rdata_i[slot_bank][JournalCheckWidth-1:0];
    end
  end

  srr_hsiao_dec #(
      .InfoWidth (JournalInfoWidth),
      .CheckWidth(JournalCheckWidth)
  ) u_repair_dec (
      .info_i     (code_q.info),
      .check_i    (code_q.check),
      .info_o     (corrected_info),
      .check_o    (corrected_check),
      .syndrome_o (syndrome),
      .ecc_class_o(ecc_class)
  );

  assign selftest_verdict_o = '{
          ecc_class: ecc_class,
          data_match: corrected_info == selftest_i.pattern,
          syndrome: syndrome
      };

  // Keep the outcome until the journal reports it
  assign decode_done = (state_q == REPAIR_DECODE) && (state_d != REPAIR_DECODE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_ring_q  <= 1'b0;
      report_q       <= '0;
    end else if (decode_done) begin
      report_valid_q <= 1'b1;
      report_ring_q <= slot_ring;
      report_q.valid <= 1'b1;
      report_q.cause <= ERR_TAG_PARITY;
      report_q.validated <= 1'b1;
      report_q.uncorrectable <= ecc_class == ECC_DOUBLE;
      report_q.addr          <= (ecc_class == ECC_DOUBLE) ? {code_q.info.word_addr, 2'b00} :
          {corrected_info.word_addr, 2'b00};
      report_q.syndrome <= '0;
    end else if (rewrite_report) begin
      report_valid_q <= 1'b1;
      report_ring_q <= rewrite_ring_q;
      report_q.valid <= 1'b1;
      report_q.cause <= ERR_TAG_PARITY;
      report_q.validated <= 1'b1;
      report_q.uncorrectable <= 1'b0;
      report_q.addr <= {rewrite_word_addr_q, 2'b00};
      report_q.syndrome <= '0;
    end else if (report_taken_i) begin
      report_valid_q <= 1'b0;
    end
  end

  // Drive outputs
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_read
    assign read_valid_o[bank] = (state_q == REPAIR_READ) && (slot_bank == 1'(bank));
  end
  assign read_slot_o = slot_q;

  assign write_valid_o = (state_q == REPAIR_DECODE) && (ecc_class != ECC_DOUBLE) && !write_block_i &&
      !landed_q;
  assign write_slot_o = slot_q;
  assign write_word_addr_o = corrected_info.word_addr;
  assign write_mask_o = corrected_info.mask;
  assign write_device_o = corrected_info.device;

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_busy
    assign busy_o[ring]   = (state_q != REPAIR_IDLE) && (slot_ring == 1'(ring));
    assign failed_o[ring] = (state_q == REPAIR_FAILED) && (slot_ring == 1'(ring));
  end

  assign report_valid_o = report_valid_q;
  assign report_ring_o  = report_ring_q;
  assign report_o       = report_q;

endmodule
