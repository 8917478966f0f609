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
    input  logic                                   repair_valid_i,
    input  srr_slot_t                              repair_slot_i,
    input  srr_word_addr_t                         repair_word_addr_i,
    input  srr_strb_t                              repair_mask_i,
    input  logic                                   repair_device_i,
    input  logic           [JournalDepth-1:0]      newer_open_set_i,
    input  logic           [ NumContexts-1:0]      validate_i,
    input  logic           [ NumContexts-1:0]      discard_i,
    input  logic           [ NumContexts-1:0]      free_valid_i,
    input  logic           [ NumContexts-1:0][2:0] free_count_i,
    input  srr_ring_t      [ NumContexts-1:0]      rings_i,
    output srr_tag_t       [JournalDepth-1:0]      tags_o,
    output logic           [ NumContexts-1:0]      parity_open_error_o,
    output logic           [ NumContexts-1:0]      parity_validated_error_o,
    output srr_word_addr_t [ NumContexts-1:0]      parity_word_addr_o,
    output logic           [JournalDepth-1:0]      repair_candidate_o,
    output logic           [ NumContexts-1:0]      state_error_o
);

  localparam int unsigned RingDepthSplit = JournalDepth / NumBanks;

  logic           [JournalDepth-1:0]                    written_q;
  logic           [JournalDepth-1:0]                    validated_q;
  logic           [JournalDepth-1:0]                    newer_open_q;
  logic           [JournalDepth-1:0]                    newer_validated_q;
  srr_word_addr_t [JournalDepth-1:0]                    word_addr_q;
  srr_strb_t      [JournalDepth-1:0]                    mask_q;
  logic           [JournalDepth-1:0]                    device_q;
  logic           [JournalDepth-1:0]                    parity_q;

  logic           [JournalDepth-1:0]                    slot_ring;
  srr_slot_t      [JournalDepth-1:0]                    slot_position;
  logic           [JournalDepth-1:0]                    land_here;
  logic           [JournalDepth-1:0]                    freed;
  logic           [JournalDepth-1:0]                    parity_error;
  logic           [JournalDepth-1:0]                    state_mismatch;
  logic           [JournalDepth-1:0]                    repair_here;
  srr_word_addr_t                                       field_word_addr;
  srr_strb_t                                            field_mask;
  logic                                                 field_device;
  logic                                                 field_parity;

  srr_slot_t      [ NumContexts-1:0]                    position_mask;
  srr_slot_t      [ NumContexts-1:0][DrainBurstMax-1:0] free_position;

  // Share one field write between the insert landing and the tag repair, which never write
  // in the same cycle
  assign field_word_addr = repair_valid_i ? repair_word_addr_i : land_word_addr_i;
  assign field_mask = repair_valid_i ? repair_mask_i : land_mask_i;
  assign field_device = repair_valid_i ? repair_device_i : land_device_i;
  assign field_parity = srr_tag_parity(field_word_addr, field_mask, field_device);

  // Place every slot in its ring
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_place
    assign slot_ring[slot] = (mode_i == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
    assign slot_position[slot] = (mode_i == MODE_SPLIT) ? SlotWidth'(slot / NumBanks) :
        SlotWidth'(slot);
  end

  // Name the positions freed at this edge
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_free_position
    assign position_mask[ring] = (mode_i == MODE_SPLIT) ? SlotWidth'(RingDepthSplit - 1) :
        SlotWidth'(JournalDepth - 1);
    for (genvar offset = 0; offset < DrainBurstMax; offset++) begin : g_offset
      assign free_position[ring][offset] =
          (rings_i[ring].head + SlotWidth'(offset)) & position_mask[ring];
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      freed[slot] = 1'b0;
      for (int offset = 0; offset < int'(DrainBurstMax); offset++) begin
        if (free_valid_i[slot_ring[slot]] && (3'(offset) < free_count_i[slot_ring[slot]]) &&
            (free_position[slot_ring[slot]][offset] == slot_position[slot])) begin
          freed[slot] = 1'b1;
        end
      end
    end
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
    logic           field_clk;
    srr_word_addr_t word_addr_field_q;
    srr_strb_t      mask_field_q;
    logic           device_field_q;
    logic           parity_field_q;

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
      parity_field_q <= field_parity;
    end

    assign word_addr_q[slot] = word_addr_field_q;
    assign mask_q[slot] = mask_field_q;
    assign device_q[slot] = device_field_q;
    assign parity_q[slot] = parity_field_q;
  end

  // Compare the request against every entry of its ring
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_compare
    assign compare_match_o[slot] = written_q[slot] && (slot_ring[slot] == compare_ring_i) &&
        (word_addr_q[slot] == compare_word_addr_i);
  end

  // Check the tag parity of every written entry
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_parity
    assign parity_error[slot] = written_q[slot] && (parity_q[slot] != srr_tag_parity(
        word_addr_q[slot], mask_q[slot], device_q[slot]
    ));

    // Repair a validated entry unless its free takes it away at this edge
    assign repair_candidate_o[slot] = parity_error[slot] && validated_q[slot] && !freed[slot] &&
        !clear_i;
  end

  // Check written and validated against the pointer ranges
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_state
    srr_ring_t ring;
    srr_slot_t position;
    logic      after_head;
    logic      before_tail;
    logic      before_start;
    logic      occupied;
    logic      validated;

    assign ring = rings_i[slot_ring[slot]];
    assign position = slot_position[slot];
    assign after_head = position >= ring.head;
    assign before_tail = position < ring.tail;
    assign before_start = position < ring.start;

    always_comb begin
      if (ring.count == '0) begin
        occupied = 1'b0;
      end else if (ring.head < ring.tail) begin
        occupied = after_head & before_tail;
      end else begin
        occupied = after_head | before_tail;
      end

      if (ring.validated_count == '0) begin
        validated = 1'b0;
      end else if (ring.head < ring.start) begin
        validated = after_head & before_start;
      end else begin
        validated = after_head | before_start;
      end
    end

    assign state_mismatch[slot] = (written_q[slot] != occupied) || (validated_q[slot] != validated);
  end

  // Reduce the checks per ring with OR trees. Several failing entries OR their addresses
  // together, while one upset names its entry.
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_reduce
    logic [JournalDepth-1:0] member;
    logic [JournalDepth-1:0] parity_hit;

    for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_member
      assign member[slot] = slot_ring[slot] == 1'(ring);
    end

    assign parity_hit = parity_error & member;
    assign parity_open_error_o[ring] = |(parity_hit & ~validated_q);
    assign parity_validated_error_o[ring] = |(parity_hit & validated_q);
    assign state_error_o[ring] = |(state_mismatch & member);

    for (genvar bit_index = 0; bit_index < WordAddrWidth; bit_index++) begin : g_address
      logic [JournalDepth-1:0] address_bit;
      for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_slot
        assign address_bit[slot] = word_addr_q[slot][bit_index];
      end
      assign parity_word_addr_o[ring][bit_index] = |(parity_hit & address_bit);
    end
  end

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
            parity: parity_q[slot]
        };
  end

endmodule
