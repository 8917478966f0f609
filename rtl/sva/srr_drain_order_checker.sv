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
    input logic                                   w_last_i,
    input srr_strb_t                              w_strb_i,
    input logic                                   b_accept_i,
    input logic           [ NumContexts-1:0]      free_valid_i,
    input logic           [ NumContexts-1:0][2:0] free_count_i
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam int unsigned BurstDepth = DrainOutstanding;
  localparam int unsigned BurstIndexWidth = $clog2(BurstDepth);
  localparam int unsigned BurstCountWidth = BurstIndexWidth + 1;

  // Burst handed to the W channel and not yet answered
  typedef struct packed {
    logic                 ring;
    logic [BeatWidth-1:0] length;
  } burst_t;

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

  // Bursts in W order, which is AW order and so the order of their B responses on one ID
  burst_t [     BurstDepth-1:0]                                     burst_q;
  logic   [BurstIndexWidth-1:0]                                     burst_read_q;
  logic   [BurstCountWidth-1:0]                                     burst_count_q;
  logic   [      BeatWidth-1:0]                                     burst_beats_q;
  logic                                                             burst_push;
  burst_t                                                           burst_head;

  // Lengths of answered bursts per ring, oldest first, until the free that returns them
  logic   [    NumContexts-1:0][     BurstDepth-1:0][BeatWidth-1:0] answered_q;
  logic   [    NumContexts-1:0][BurstIndexWidth-1:0]                answered_read_q;
  logic   [    NumContexts-1:0][BurstCountWidth-1:0]                answered_count_q;
  logic   [    NumContexts-1:0]                                     answered_push;

  assign burst_push = w_load_i && w_last_i;
  assign burst_head = burst_q[burst_read_q];

  // Count the beats of each burst as they are handed over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_beats_q <= '0;
    end else if (w_load_i) begin
      burst_beats_q <= w_last_i ? '0 : burst_beats_q + BeatWidth'(1);
    end
  end

  // Queue each burst at its last beat and retire it at its B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q       <= '0;
      burst_read_q  <= '0;
      burst_count_q <= '0;
    end else begin
      if (burst_push) begin
        burst_q[burst_read_q+BurstIndexWidth'(burst_count_q)] <= '{
            ring: w_ring_i,
            length: burst_beats_q + BeatWidth'(1)
        };
      end
      if (b_accept_i) begin
        burst_read_q <= burst_read_q + BurstIndexWidth'(1);
      end
      burst_count_q <= burst_count_q + BurstCountWidth'(burst_push) - BurstCountWidth'(b_accept_i);
    end
  end

  // Move the answered burst to its ring until the journal frees its entries
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_answered
    assign answered_push[ring] = b_accept_i && burst_head.ring == 1'(ring);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        answered_q[ring]       <= '0;
        answered_read_q[ring]  <= '0;
        answered_count_q[ring] <= '0;
      end else begin
        if (answered_push[ring]) begin
          answered_q[ring][answered_read_q[ring]+BurstIndexWidth'(answered_count_q[ring])] <=
              burst_head.length;
        end
        if (free_valid_i[ring]) begin
          answered_read_q[ring] <= answered_read_q[ring] + BurstIndexWidth'(1);
        end
        answered_count_q[ring] <= answered_count_q[ring] +
            BurstCountWidth'(answered_push[ring]) - BurstCountWidth'(free_valid_i[ring]);
      end
    end
  end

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

    // A free returns exactly the entries of the oldest answered burst of its ring
    a_drain_free_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[ring] |-> answered_count_q[ring] != '0 &&
        BeatWidth'(free_count_i[ring]) == answered_q[ring][answered_read_q[ring]]);

    a_drain_answered_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      answered_count_q[ring] <= BurstCountWidth'(BurstDepth));
  end

  // Every B answers a burst whose beats are all handed over
  a_drain_response_after_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_accept_i |-> burst_count_q != '0);

  a_drain_bursts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_count_q <= BurstCountWidth'(BurstDepth));

endmodule
