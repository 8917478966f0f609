// Drain order assertions

module srr_drain_order_checker
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned BeatWidth    = $clog2(srr_pkg::DrainBurstMax + 1)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input srr_mode_e                              mode_i,
    input srr_tag_t       [JournalDepth-1:0]      tags_i,
    input srr_ring_t      [ NumContexts-1:0]      rings_i,
    input logic                                   w_load_i,
    input logic                                   w_ring_i,
    input srr_word_addr_t                         w_first_addr_i,
    input logic           [   BeatWidth-1:0]      w_beat_i,
    input srr_strb_t                              w_strb_i,
    input logic           [ NumContexts-1:0]      free_valid_i,
    input logic           [ NumContexts-1:0][2:0] free_count_i
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);

  // Beats handed to the W channel per ring whose entries are not yet freed
  logic      [  NumContexts-1:0][OccupancyWidth-1:0] sent_q;
  srr_slot_t                                         position_mask;
  srr_slot_t                                         beat_position;
  srr_slot_t                                         beat_slot;
  // Only the fields of the entry behind the beat are compared
  // verilator lint_off UNUSEDSIGNAL
  srr_tag_t                                          beat_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic      [TagCheckWidth-1:0]                     beat_tag_check;
  logic                                              beat_tag_intact;

  assign position_mask = (mode_i == MODE_SPLIT) ? SlotWidth'(JournalDepth / NumBanks - 1) :
      SlotWidth'(JournalDepth - 1);
  assign beat_position = (rings_i[w_ring_i].head + SlotWidth'(sent_q[w_ring_i])) & position_mask;
  assign beat_slot = srr_ring_slot(mode_i, w_ring_i, beat_position);
  assign beat_tag = tags_i[beat_slot[SlotBits-1:0]];

  // Compare the fields only while the tag code holds; an upset tag is repaired or escalates
  srr_hsiao_enc #(
      .InfoWidth (TagInfoWidth),
      .CheckWidth(TagCheckWidth)
  ) u_beat_tag_enc (
      .info_i ({beat_tag.word_addr, beat_tag.mask, beat_tag.device}),
      .check_o(beat_tag_check)
  );

  assign beat_tag_intact = beat_tag_check == beat_tag.check;

  // Count the beats sent ahead of each ring's head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int ring = 0; ring < int'(NumContexts); ring++) begin
        sent_q[ring] <= sent_q[ring] + OccupancyWidth'(w_load_i && w_ring_i == 1'(ring)) -
            (free_valid_i[ring] ? OccupancyWidth'(free_count_i[ring]) : '0);
      end
    end
  end

  // Every beat is the next validated entry of its ring, so each drains once and in ring order
  a_drain_beat_validated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_load_i |-> sent_q[w_ring_i] < rings_i[w_ring_i].validated_count &&
      beat_tag.written && beat_tag.validated);

  a_drain_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_load_i && beat_tag_intact |->
      w_first_addr_i + WordAddrWidth'(w_beat_i) == beat_tag.word_addr &&
      w_strb_i == beat_tag.mask);

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    a_drain_free_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[ring] |-> OccupancyWidth'(free_count_i[ring]) <= sent_q[ring]);
  end

endmodule
