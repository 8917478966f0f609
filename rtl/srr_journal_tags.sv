// Journal tag array

module srr_journal_tags
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  srr_mode_e                              mode_i,
    input  logic                                   clear_i,
    input  srr_word_addr_t                         compare_word_addr_i,
    input  logic                                   compare_ring_i,
    output logic           [JournalDepth-1:0]      compare_match_o,
    input  logic                                   land_valid_i,
    input  logic                                   land_allocate_i,
    input  srr_slot_t                              land_slot_i,
    input  srr_word_addr_t                         land_word_addr_i,
    input  srr_strb_t                              land_mask_i,
    input  logic                                   land_device_i,
    input  srr_tag_check_t                         land_check_flip_i,
    input  logic                                   repair_valid_i,
    input  srr_slot_t                              repair_slot_i,
    input  srr_word_addr_t                         repair_word_addr_i,
    input  srr_strb_t                              repair_mask_i,
    input  logic                                   repair_device_i,
    input  logic           [JournalDepth-1:0]      newer_open_set_i,
    input  logic           [ NumContexts-1:0]      validate_i,
    input  logic           [    NumBanks-1:0]      bank_closing_i,
    input  logic           [ NumContexts-1:0]      discard_i,
    input  logic           [ NumContexts-1:0]      free_valid_i,
    input  logic           [ NumContexts-1:0][2:0] free_count_i,
    input  srr_ring_t      [ NumContexts-1:0]      rings_i,
    output srr_tag_t       [JournalDepth-1:0]      tags_o,
    output logic           [ NumContexts-1:0]      check_open_error_o,
    output logic           [ NumContexts-1:0]      check_any_entry_error_o,
    output srr_word_addr_t [ NumContexts-1:0]      check_word_addr_o,
    output logic           [JournalDepth-1:0]      repair_candidate_o,
    output logic           [ NumContexts-1:0]      state_error_o
);

  localparam int unsigned RingDepthSplit = JournalDepth / NumBanks;
  localparam int unsigned Rows = JournalDepth / NumBanks;

  logic           [ JournalDepth-1:0]                    written_q;
  logic           [ JournalDepth-1:0]                    validated_q;
  logic           [ JournalDepth-1:0]                    newer_open_q;
  logic           [ JournalDepth-1:0]                    newer_validated_q;
  srr_word_addr_t [ JournalDepth-1:0]                    word_addr_q;
  srr_strb_t      [ JournalDepth-1:0]                    mask_q;
  logic           [ JournalDepth-1:0]                    device_q;
  logic           [ JournalDepth-1:0][TagCheckWidth-1:0] check_q;

  logic           [ JournalDepth-1:0]                    slot_ring;
  logic           [ JournalDepth-1:0]                    land_here;
  logic           [ JournalDepth-1:0]                    freed;
  logic           [ JournalDepth-1:0]                    check_error;
  logic           [ JournalDepth-1:0]                    state_mismatch;
  logic           [ JournalDepth-1:0]                    repair_here;
  srr_word_addr_t                                        field_word_addr;
  srr_strb_t                                             field_mask;
  logic                                                  field_device;
  logic           [TagCheckWidth-1:0]                    field_check;
  logic           [TagCheckWidth-1:0]                    field_check_written;

  srr_slot_t      [  NumContexts-1:0]                    position_mask;
  logic           [  NumContexts-1:0][ JournalDepth-1:0] occupied_range;
  logic           [  NumContexts-1:0][ JournalDepth-1:0] validated_range;
  logic           [  NumContexts-1:0][ JournalDepth-1:0] freed_range;
  logic           [ JournalDepth-1:0]                    slot_occupied;
  logic           [ JournalDepth-1:0]                    slot_validated;

  logic           [     NumBanks-1:0]                    bank_state_error;

  // Share one field write between the insert landing and the tag repair, which never write
  // in the same cycle
  assign field_word_addr = repair_valid_i ? repair_word_addr_i : land_word_addr_i;
  assign field_mask = repair_valid_i ? repair_mask_i : land_mask_i;
  assign field_device = repair_valid_i ? repair_device_i : land_device_i;

  srr_hsiao_enc #(
      .InfoWidth (TagInfoWidth),
      .CheckWidth(TagCheckWidth)
  ) u_field_enc (
      .info_i ({field_word_addr, field_mask, field_device}),
      .check_o(field_check)
  );

  // Flip check bits of a self-test tag, zero otherwise
  assign field_check_written = field_check ^ land_check_flip_i;

  // Place every slot in its ring
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_place
    assign slot_ring[slot] = (mode_i == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
  end

  // Decode the pointers of each ring into position ranges, shared by all slots of the ring
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_range
    localparam int unsigned Positions = (ring == 0) ? JournalDepth : RingDepthSplit;

    srr_ring_t pointers;
    logic [2:0] free_amount;
    srr_slot_t free_end;
    logic occupied_wraps;
    logic validated_wraps;
    logic free_wraps;

    assign pointers = rings_i[ring];
    assign position_mask[ring] = (mode_i == MODE_SPLIT) ? SlotWidth'(RingDepthSplit - 1) :
        SlotWidth'(JournalDepth - 1);

    // Clamp the free count to one burst, as the drain never frees more
    assign free_amount = (free_count_i[ring] > 3'(DrainBurstMax)) ? 3'(DrainBurstMax) :
        free_count_i[ring];
    assign free_end = (pointers.head + SlotWidth'(free_amount)) & position_mask[ring];
    assign occupied_wraps = !(pointers.head < pointers.tail);
    assign validated_wraps = !(pointers.head < pointers.start);
    assign free_wraps = !(pointers.head < free_end);

    for (genvar position = 0; position < JournalDepth; position++) begin : g_position
      if (position < Positions) begin : g_used
        logic after_head;
        logic before_tail;
        logic before_start;
        logic before_free_end;

        // The compares of the last position are constant, which synthesis folds
        // verilator lint_off CMPCONST
        assign after_head = SlotWidth'(position) >= pointers.head;
        assign before_tail = SlotWidth'(position) < pointers.tail;
        assign before_start = SlotWidth'(position) < pointers.start;
        assign before_free_end = SlotWidth'(position) < free_end;
        // verilator lint_on CMPCONST

        assign occupied_range[ring][position] = (pointers.count != '0) &&
            (occupied_wraps ? (after_head || before_tail) : (after_head && before_tail));
        assign validated_range[ring][position] = (pointers.validated_count != '0) &&
            (validated_wraps ? (after_head || before_start) : (after_head && before_start));
        assign freed_range[ring][position] = free_valid_i[ring] && (free_amount != '0) &&
            (free_wraps ? (after_head || before_free_end) : (after_head && before_free_end));
      end else begin : g_unused
        assign occupied_range[ring][position]  = 1'b0;
        assign validated_range[ring][position] = 1'b0;
        assign freed_range[ring][position]     = 1'b0;
      end
    end
  end

  // Look up each slot at its ring position
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_lookup
    localparam int unsigned SplitRing = slot % NumBanks;
    localparam int unsigned SplitPosition = slot / NumBanks;

    assign freed[slot] = (mode_i == MODE_SPLIT) ? freed_range[SplitRing][SplitPosition] :
        freed_range[0][slot];
    assign slot_occupied[slot] = (mode_i == MODE_SPLIT) ?
        occupied_range[SplitRing][SplitPosition] : occupied_range[0][slot];
    assign slot_validated[slot] = (mode_i == MODE_SPLIT) ?
        validated_range[SplitRing][SplitPosition] : validated_range[0][slot];
  end

  // Update the flags of every entry
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_flags
    logic ring;
    logic written_d;
    logic validated_d;
    logic newer_open_d;
    logic newer_validated_d;

    assign ring = slot_ring[slot];
    assign land_here[slot] = land_valid_i && !discard_i[ring] && (land_slot_i == SlotWidth'(slot));
    assign repair_here[slot] = repair_valid_i && (repair_slot_i == SlotWidth'(slot));

    always_comb begin
      written_d = written_q[slot];
      validated_d = validated_q[slot];
      newer_open_d = newer_open_q[slot];
      newer_validated_d = newer_validated_q[slot];

      if (newer_open_set_i[slot]) begin
        newer_open_d = 1'b1;
      end
      if (validate_i[ring]) begin
        validated_d = written_q[slot];
        newer_validated_d = newer_validated_q[slot] | newer_open_q[slot];
        newer_open_d = 1'b0;
      end
      if (discard_i[ring]) begin
        written_d = written_q[slot] & validated_q[slot];
        newer_open_d = 1'b0;
      end
      if (land_here[slot] && land_allocate_i) begin
        written_d = 1'b1;
        validated_d = 1'b0;
        newer_open_d = 1'b0;
        newer_validated_d = 1'b0;
      end
      if (freed[slot] || clear_i) begin
        written_d = 1'b0;
        validated_d = 1'b0;
        newer_open_d = 1'b0;
        newer_validated_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q[slot] <= 1'b0;
        validated_q[slot] <= 1'b0;
        newer_open_q[slot] <= 1'b0;
        newer_validated_q[slot] <= 1'b0;
      end else begin
        written_q[slot] <= written_d;
        validated_q[slot] <= validated_d;
        newer_open_q[slot] <= newer_open_d;
        newer_validated_q[slot] <= newer_validated_d;
      end
    end
  end

  // Write the address fields through a clock gate per entry
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_fields
    logic                               field_clk;
    srr_word_addr_t                     word_addr_field_q;
    srr_strb_t                          mask_field_q;
    logic                               device_field_q;
    logic           [TagCheckWidth-1:0] check_field_q;

    srr_clock_gate u_clock_gate (
        .clk_i        (clk_i),
        .enable_i     (land_here[slot] || repair_here[slot]),
        .test_enable_i(1'b0),
        .clk_o        (field_clk)
    );

    always_ff @(posedge field_clk) begin
      word_addr_field_q <= field_word_addr;
      mask_field_q <= field_mask;
      device_field_q <= field_device;
      check_field_q <= field_check_written;
    end

    assign word_addr_q[slot] = word_addr_field_q;
    assign mask_q[slot] = mask_field_q;
    assign device_q[slot] = device_field_q;
    assign check_q[slot] = check_field_q;
  end

  // Compare the request against every entry of its ring
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_compare
    assign compare_match_o[slot] = written_q[slot] && (slot_ring[slot] == compare_ring_i) &&
        (word_addr_q[slot] == compare_word_addr_i);
  end

  // Check the tag code of every written entry. Any nonzero syndrome is an error, since the repair
  // corrects from the SRAM word's code and not from this one.
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_check
    logic [TagCheckWidth-1:0] stored_encoded;
    logic                     entry_error;

    srr_hsiao_enc #(
        .InfoWidth (TagInfoWidth),
        .CheckWidth(TagCheckWidth)
    ) u_check_enc (
        .info_i ({word_addr_q[slot], mask_q[slot], device_q[slot]}),
        .check_o(stored_encoded)
    );

    assign entry_error = written_q[slot] && (stored_encoded != check_q[slot]);
    assign check_error[slot] = entry_error;

    // Repair a validated or closing entry unless its free takes it away at this edge
    assign repair_candidate_o[slot] = check_error[slot] &&
        (validated_q[slot] || bank_closing_i[slot%NumBanks]) && !freed[slot] && !clear_i;
  end

  // Check written and validated against the pointer ranges
  assign state_mismatch = (written_q ^ slot_occupied) | (validated_q ^ slot_validated);

  // Reduce the tag checks per ring
  srr_journal_tag_reduce #(
      .JournalDepth(JournalDepth)
  ) u_reduce (
      .mode_i                 (mode_i),
      .check_error_i          (check_error),
      .validated_i            (validated_q),
      .word_addr_i            (word_addr_q),
      .bank_closing_i         (bank_closing_i),
      .check_open_error_o     (check_open_error_o),
      .check_any_entry_error_o(check_any_entry_error_o),
      .check_word_addr_o      (check_word_addr_o)
  );

  // Reduce the state mismatches per bank, then per ring
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_state_reduce
    logic [Rows-1:0] bank_state_mismatch;

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign bank_state_mismatch[row] = state_mismatch[row*NumBanks+bank];
    end

    assign bank_state_error[bank] = |bank_state_mismatch;
  end

  assign state_error_o = (mode_i == MODE_SPLIT) ? bank_state_error : {1'b0, |bank_state_error};

  // Present the live tags
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_tags
    assign tags_o[slot] = '{
            written: written_q[slot],
            validated: validated_q[slot],
            device: device_q[slot],
            newer_open: newer_open_q[slot],
            newer_validated: newer_validated_q[slot],
            word_addr: word_addr_q[slot],
            mask: mask_q[slot],
            check: check_q[slot]
        };
  end

endmodule
