// Tag checker self-test sequencer

module srr_tag_selftest
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    output logic                                busy_o,
    output logic                                tags_write_o,
    output logic                                tags_clear_o,
    output srr_slot_t                           tags_slot_o,
    output srr_word_addr_t                      tags_word_addr_o,
    output srr_strb_t                           tags_mask_o,
    output logic                                tags_device_o,
    output logic            [TagCheckWidth-1:0] tags_check_flip_o,
    input  srr_error_t      [  NumContexts-1:0] journal_error_i,
    input  logic            [  NumContexts-1:0] tags_validated_error_i,
    output srr_tag_status_t                     status_o
);

  localparam int unsigned NumPatterns = 48;
  localparam int unsigned NumSteps = NumPatterns + 1;
  localparam int unsigned StepWidth = $clog2(NumSteps);
  localparam int unsigned WalkFirst = 1;
  localparam int unsigned AllOnes = WalkFirst + TagInfoWidth;
  localparam int unsigned CheckFlipFirst = AllOnes + 1;
  localparam int unsigned FieldFlip = CheckFlipFirst + TagCheckWidth;
  localparam int unsigned FieldPair = FieldFlip + 1;
  localparam int unsigned CheckPair = FieldPair + 1;
  localparam int unsigned FieldCheckPair = CheckPair + 1;
  localparam int unsigned ClearStep = NumPatterns;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [TagInfoWidth-1:0] tag_info_t;
  typedef logic [TagCheckWidth-1:0] tag_check_t;

  // Verdict pipeline entry
  typedef struct packed {
    logic      valid;
    step_t     step;
    srr_slot_t entry;
  } verdict_stage_t;

  localparam tag_info_t InfoOnes = '1;
  localparam tag_info_t InfoAlternate = tag_info_t'(36'h5_5555_5555);
  localparam int unsigned FieldFlipBit = TagInfoWidth - 1;
  localparam int unsigned FieldPairLow = 0;
  localparam int unsigned FieldPairHigh = 17;
  localparam int unsigned CheckPairLow = 0;
  localparam int unsigned CheckPairHigh = TagCheckWidth - 1;
  localparam int unsigned MixedField = 5;
  localparam int unsigned MixedCheck = 3;

  logic                                running_q;
  logic                                busy_q;
  srr_slot_t                           entry_q;
  step_t                               step_q;
  logic                                last_issue;

  logic                                write_q;
  logic                                clear_q;
  srr_slot_t                           slot_q;
  tag_info_t                           info_q;
  tag_check_t                          flip_q;
  verdict_stage_t                      write_stage_q;
  verdict_stage_t                      check_stage_q;
  verdict_stage_t                      report_stage_q;
  verdict_stage_t                      judge_stage_q;

  logic           [   NumContexts-1:0] validated_error_q;
  logic                                seen_error;
  srr_word_addr_t                      seen_word_addr;
  logic                                cause_wrong;
  logic                                verdict_wrong;
  logic                                verdict_wrong_q;
  logic                                entry_wrong_q;
  logic                                entry_failed;

  logic                                done_q;
  logic                                fail_q;
  srr_slot_t                           first_q;
  logic           [OccupancyWidth-1:0] count_q;

  // Walk the entries and their steps
  assign last_issue = running_q && (step_q == step_t'(ClearStep)) &&
      (entry_q == SlotWidth'(JournalDepth - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      entry_q <= '0;
      step_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      entry_q <= '0;
      step_q <= '0;
    end else if (running_q) begin
      if (step_q == step_t'(ClearStep)) begin
        step_q  <= '0;
        entry_q <= entry_q + 1'b1;
      end else begin
        step_q <= step_q + 1'b1;
      end
      if (last_issue) begin
        running_q <= 1'b0;
      end
    end
  end

  // Register the tag write or clear of each step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      clear_q <= 1'b0;
      slot_q  <= '0;
      info_q  <= '0;
      flip_q  <= '0;
    end else begin
      write_q <= running_q && (step_q != step_t'(ClearStep));
      clear_q <= running_q && (step_q == step_t'(ClearStep));
      if (running_q) begin
        slot_q <= entry_q;
        info_q <= pattern_info(step_q);
        flip_q <= (step_q == step_t'(ClearStep)) ? '0 : pattern_check_flip(step_q);
      end else begin
        flip_q <= '0;
      end
    end
  end

  assign tags_write_o = write_q;
  assign tags_clear_o = clear_q;
  assign tags_slot_o = slot_q;
  assign tags_word_addr_o = info_q[TagInfoWidth-1-:WordAddrWidth];
  assign tags_mask_o = info_q[StrbWidth:1];
  assign tags_device_o = info_q[0];
  assign tags_check_flip_o = flip_q;

  // Follow each step to its verdict. The write lands at the end of the write stage, the tags
  // check it in the next cycle, and the journal's error stage registers the report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_stage_q <= '0;
      check_stage_q <= '0;
      report_stage_q <= '0;
      judge_stage_q <= '0;
      validated_error_q <= '0;
      verdict_wrong_q <= 1'b0;
    end else begin
      write_stage_q <= '{valid: running_q, step: step_q, entry: entry_q};
      check_stage_q <= write_stage_q;
      report_stage_q <= check_stage_q;
      judge_stage_q <= report_stage_q;
      validated_error_q <= tags_validated_error_i;
      verdict_wrong_q <= report_stage_q.valid && verdict_wrong;
    end
  end

  // Compare the reported tag error with the step's expectation
  always_comb begin
    seen_error = 1'b0;
    seen_word_addr = '0;
    cause_wrong = 1'b0;
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (journal_error_i[ring].valid) begin
        seen_error = 1'b1;
        seen_word_addr |= journal_error_i[ring].addr[AddrWidth-1:2];
        cause_wrong |= (journal_error_i[ring].cause != ERR_TAG_PARITY) ||
            journal_error_i[ring].validated;
      end
    end
    verdict_wrong = cause_wrong || (|validated_error_q) ||
        (seen_error != pattern_error(report_stage_q.step));
    if (pattern_error(report_stage_q.step)) begin
      verdict_wrong |= seen_word_addr !=
          pattern_info(report_stage_q.step) [TagInfoWidth-1-:WordAddrWidth];
    end
  end

  // Collect the verdicts of each entry
  assign entry_failed = entry_wrong_q || verdict_wrong_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      fail_q <= 1'b0;
      first_q <= '0;
      count_q <= '0;
      entry_wrong_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      fail_q <= 1'b0;
      first_q <= '0;
      count_q <= '0;
      entry_wrong_q <= 1'b0;
    end else if (judge_stage_q.valid) begin
      entry_wrong_q <= entry_failed;
      if (judge_stage_q.step == step_t'(ClearStep)) begin
        entry_wrong_q <= 1'b0;
        if (entry_failed) begin
          fail_q  <= 1'b1;
          count_q <= count_q + 1'b1;
          if (!fail_q) begin
            first_q <= judge_stage_q.entry;
          end
        end
        if (judge_stage_q.entry == SlotWidth'(JournalDepth - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o   = busy_q;
  assign status_o = '{count: count_q, first: first_q, fail: fail_q, done: done_q, busy: busy_q};

  // Written fields of each step: zeros, a walking one, ones, then the flipped tags
  function automatic tag_info_t pattern_info(step_t step);
    int unsigned index;
    index = int'(step);
    if (index >= WalkFirst && index < AllOnes) begin
      return tag_info_t'(1) << (index - WalkFirst);
    end
    if (index == AllOnes || index == FieldFlip) begin
      return (index == FieldFlip) ? InfoOnes ^ (tag_info_t'(1) << FieldFlipBit) : InfoOnes;
    end
    if (index >= CheckFlipFirst && index < FieldFlip) begin
      return ((index - CheckFlipFirst) % 2 == 0) ? InfoOnes : '0;
    end
    if (index == FieldPair) begin
      return (tag_info_t'(1) << FieldPairLow) | (tag_info_t'(1) << FieldPairHigh);
    end
    if (index == CheckPair) begin
      return InfoAlternate;
    end
    if (index == FieldCheckPair) begin
      return ~InfoAlternate ^ (tag_info_t'(1) << MixedField);
    end
    return '0;
  endfunction

  // Check bits to flip after the encoder, which encodes the written fields. A flipped field bit
  // therefore shows as its column.
  function automatic tag_check_t pattern_check_flip(step_t step);
    int unsigned index;
    index = int'(step);
    if (index >= CheckFlipFirst && index < FieldFlip) begin
      return tag_check_t'(1) << (index - CheckFlipFirst);
    end
    if (index == FieldFlip) begin
      return srr_hsiao_pkg::HsiaoTagColumns[FieldFlipBit];
    end
    if (index == FieldPair) begin
      return srr_hsiao_pkg::HsiaoTagColumns[FieldPairLow] ^
          srr_hsiao_pkg::HsiaoTagColumns[FieldPairHigh];
    end
    if (index == CheckPair) begin
      return (tag_check_t'(1) << CheckPairLow) | (tag_check_t'(1) << CheckPairHigh);
    end
    if (index == FieldCheckPair) begin
      return srr_hsiao_pkg::HsiaoTagColumns[MixedField] ^ (tag_check_t'(1) << MixedCheck);
    end
    return '0;
  endfunction

  function automatic logic pattern_error(step_t step);
    return int'(step) >= CheckFlipFirst && int'(step) < NumPatterns;
  endfunction

endmodule
