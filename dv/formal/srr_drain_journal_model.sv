// Journal model at the drain interface

module srr_drain_journal_model
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = 4,
    parameter int unsigned MarkWidth    = 4
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  srr_mode_e                                           mode_i,
    input  srr_slot_t         [ NumContexts-1:0]                head_start_i,
    input  logic              [ NumContexts-1:0]                validate_i,
    input  logic              [ NumContexts-1:0][          2:0] validate_count_i,
    input  srr_journal_info_t [JournalDepth-1:0]                entry_i,
    input  logic              [    NumBanks-1:0]                grant_i,
    input  logic              [ NumContexts-1:0]                hold_i,
    input  logic              [    NumBanks-1:0]                read_valid_i,
    input  srr_slot_t         [    NumBanks-1:0]                read_slot_i,
    output logic              [    NumBanks-1:0]                read_grant_o,
    output logic              [    NumBanks-1:0]                read_data_valid_o,
    output srr_journal_code_t [    NumBanks-1:0]                read_code_o,
    input  logic              [ NumContexts-1:0]                free_valid_i,
    input  logic              [ NumContexts-1:0][          2:0] free_count_i,
    output logic              [ NumContexts-1:0]                free_hold_o,
    output srr_tag_t          [JournalDepth-1:0]                tags_o,
    output srr_ring_t         [ NumContexts-1:0]                rings_o,
    output srr_journal_info_t [JournalDepth-1:0]                entries_o,
    output logic              [JournalDepth-1:0]                validated_o,
    output logic              [ NumContexts-1:0][SlotWidth-1:0] position_mask_o
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam int unsigned SequenceWidth = MarkWidth - 1;

  srr_journal_info_t [JournalDepth-1:0]                     entry_q;
  srr_slot_t         [ NumContexts-1:0]                     head_q;
  srr_slot_t         [ NumContexts-1:0]                     head;
  logic              [ NumContexts-1:0][OccupancyWidth-1:0] validated_count_q;
  logic              [ NumContexts-1:0][ SequenceWidth-1:0] sequence_q;
  srr_slot_t                                                position_mask;
  logic              [JournalDepth-1:0]                     slot_ring;
  srr_slot_t         [JournalDepth-1:0]                     slot_position;
  srr_slot_t         [JournalDepth-1:0]                     slot_offset;
  logic              [JournalDepth-1:0]                     slot_new;
  logic              [    NumBanks-1:0]                     read_q;
  logic              [    NumBanks-1:0]                     data_valid_q;
  srr_slot_t         [    NumBanks-1:0]                     read_slot_q;
  srr_journal_code_t [    NumBanks-1:0]                     code_q;

  assign position_mask = (mode_i == MODE_SPLIT) ? SlotWidth'(JournalDepth / NumBanks - 1) :
      SlotWidth'(JournalDepth - 1);

  // Place every slot in its ring
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_slot
    assign slot_ring[slot] = (mode_i == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
    assign slot_position[slot] = (mode_i == MODE_SPLIT) ? SlotWidth'(slot / NumBanks) :
        SlotWidth'(slot);
    assign slot_offset[slot] = (slot_position[slot] - head[slot_ring[slot]]) & position_mask;
    assign validated_o[slot] =
        OccupancyWidth'(slot_offset[slot]) < validated_count_q[slot_ring[slot]];
    assign slot_new[slot] = validate_i[slot_ring[slot]] && !validated_o[slot] &&
        OccupancyWidth'(slot_offset[slot]) <
        validated_count_q[slot_ring[slot]] + OccupancyWidth'(validate_count_i[slot_ring[slot]]);

    // Take free contents at the VP; the low data bits name the ring and the entry's sequence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[slot] <= '0;
      end else if (slot_new[slot]) begin
        entry_q[slot] <= entry_i[slot];
        entry_q[slot].data[MarkWidth-1:0] <= {
          sequence_q[slot_ring[slot]] + SequenceWidth'(slot_offset[slot]) -
              SequenceWidth'(validated_count_q[slot_ring[slot]]),
          slot_ring[slot]
        };
      end
    end

    assign tags_o[slot] = '{
            written: validated_o[slot],
            validated: validated_o[slot],
            device: entry_q[slot].device,
            newer_open: 1'b0,
            newer_validated: 1'b0,
            word_addr: entry_q[slot].word_addr,
            mask: entry_q[slot].mask,
            check: '0
        };
  end

  // Advance the rings by validates and frees. Each ring starts at its own position, so that a
  // short trace already reaches the end of the ring.
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    assign head[ring] = (head_q[ring] + head_start_i[ring]) & position_mask;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[ring] <= '0;
        validated_count_q[ring] <= '0;
        sequence_q[ring] <= '0;
      end else begin
        head_q[ring] <= (head_q[ring] + (free_valid_i[ring] ? SlotWidth'(free_count_i[ring]) : '0))
            & position_mask;
        validated_count_q[ring] <= validated_count_q[ring] +
            (validate_i[ring] ? OccupancyWidth'(validate_count_i[ring]) : '0) -
            (free_valid_i[ring] ? OccupancyWidth'(free_count_i[ring]) : '0);
        if (validate_i[ring]) begin
          sequence_q[ring] <= sequence_q[ring] + SequenceWidth'(validate_count_i[ring]);
        end
      end
    end

    assign rings_o[ring] = '{
            head: head[ring],
            start: (head[ring] + SlotWidth'(validated_count_q[ring])) & position_mask,
            tail: (head[ring] + SlotWidth'(validated_count_q[ring])) & position_mask,
            count: validated_count_q[ring],
            validated_count: validated_count_q[ring]
        };
    assign position_mask_o[ring] = position_mask;
  end

  assign free_hold_o = hold_i;

  // Answer a granted read two cycles later, as the bank does
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign read_grant_o[bank] = read_valid_i[bank] && grant_i[bank];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q[bank] <= 1'b0;
        data_valid_q[bank] <= 1'b0;
        read_slot_q[bank] <= '0;
        code_q[bank] <= '0;
      end else begin
        read_q[bank] <= read_grant_o[bank];
        data_valid_q[bank] <= read_q[bank];
        if (read_grant_o[bank]) begin
          read_slot_q[bank] <= read_slot_i[bank];
        end
        if (read_q[bank]) begin
          code_q[bank] <= '{info: entry_q[read_slot_q[bank][SlotBits-1:0]], check: '0};
        end
      end
    end

    assign read_data_valid_o[bank] = data_valid_q[bank];
    assign read_code_o[bank] = code_q[bank];
  end

  assign entries_o = entry_q;

endmodule
