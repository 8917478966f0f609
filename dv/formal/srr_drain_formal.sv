// Drain of validated entries

`include "srr_formal_defs.svh"

module srr_drain_formal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = 4,
    parameter bit          SplitMode    = 1'b0
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input srr_mode_e                                 mode_i,
    input srr_slot_t         [ NumContexts-1:0]      head_start_i,
    input logic              [ NumContexts-1:0]      validate_i,
    input logic              [ NumContexts-1:0][2:0] validate_count_i,
    input srr_journal_info_t [JournalDepth-1:0]      entry_i,
    input logic              [    NumBanks-1:0]      grant_i,
    input logic              [ NumContexts-1:0]      hold_i,
    input logic                                      drain_stop_i,
    input logic                                      aw_ready_i,
    input logic                                      w_ready_i,
    input logic                                      b_valid_i,
    input logic              [             1:0]      b_resp_i
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam srr_mode_e Mode = SplitMode ? MODE_SPLIT : MODE_LOCKSTEP;
  localparam int unsigned MarkWidth = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = QueueIndexWidth + 1;
  localparam int unsigned LengthWidth = 3;

  // Write address taken by memory and waiting for its beats
  typedef struct packed {
    srr_word_addr_t         word_addr;
    logic [LengthWidth-1:0] length;
    logic                   device;
  } address_t;

  // Write whose beats are all taken, waiting for its B
  typedef struct packed {
    logic                   ring;
    logic [LengthWidth-1:0] length;
    logic                   device;
  } response_t;

  srr_config_t                               cfg;
  srr_tag_t          [JournalDepth-1:0]      tags;
  srr_ring_t         [ NumContexts-1:0]      rings;
  srr_journal_info_t [JournalDepth-1:0]      entries;
  logic              [JournalDepth-1:0]      validated;
  srr_slot_t         [ NumContexts-1:0]      position_mask;
  logic              [    NumBanks-1:0]      read_valid;
  srr_slot_t         [    NumBanks-1:0]      read_slot;
  logic              [    NumBanks-1:0]      read_grant;
  logic              [    NumBanks-1:0]      read_data_valid;
  srr_journal_code_t [    NumBanks-1:0]      read_code;
  logic              [ NumContexts-1:0]      free_valid;
  logic              [ NumContexts-1:0][2:0] free_count;
  logic              [ NumContexts-1:0]      free_hold;
  logic                                      aw_valid;
  srr_axi_ax_t                               aw;
  logic                                      w_valid;
  srr_axi_w_t                                w;
  logic                                      b_ready;

  srr_journal_info_t [JournalDepth-1:0]      entry;

  always_comb begin
    cfg = '0;
    cfg.mode = mode_i;
  end

  // Keep the proof to the entry bits that a decision of the drain reads. The drain never looks
  // at data beyond the marks, and the low 11 address bits already cross a page.
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_entry
`ifdef FORMAL
    assign entry[slot] = '{
            word_addr: WordAddrWidth'(entry_i[slot].word_addr[PageWordAddrWidth:0]),
            mask: entry_i[slot].mask,
            device: entry_i[slot].device,
            data: '0
        };
`else
    assign entry[slot] = entry_i[slot];
`endif
  end

  srr_drain_journal_model #(
      .JournalDepth(JournalDepth),
      .MarkWidth   (MarkWidth)
  ) u_model (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (mode_i),
      .head_start_i     (head_start_i),
      .validate_i       (validate_i),
      .validate_count_i (validate_count_i),
      .entry_i          (entry),
      .grant_i          (grant_i),
      .hold_i           (hold_i),
      .read_valid_i     (read_valid),
      .read_slot_i      (read_slot),
      .read_grant_o     (read_grant),
      .read_data_valid_o(read_data_valid),
      .read_code_o      (read_code),
      .free_valid_i     (free_valid),
      .free_count_i     (free_count),
      .free_hold_o      (free_hold),
      .tags_o           (tags),
      .rings_o          (rings),
      .entries_o        (entries),
      .validated_o      (validated),
      .position_mask_o  (position_mask)
  );

  srr_drain #(
      .JournalDepth(JournalDepth)
  ) u_drain (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .cfg_i                          (cfg),
      .journal_tags_i                 (tags),
      .journal_rings_i                (rings),
      .drain_journal_read_valid_o     (read_valid),
      .drain_journal_read_slot_o      (read_slot),
      .journal_drain_read_grant_i     (read_grant),
      .journal_drain_read_data_valid_i(read_data_valid),
      .journal_drain_read_code_i      (read_code),
      .drain_journal_free_valid_o     (free_valid),
      .drain_journal_free_count_o     (free_count),
      .journal_drain_free_hold_i      (free_hold),
      .drain_mem_aw_valid_o           (aw_valid),
      .drain_mem_aw_o                 (aw),
      .mem_drain_aw_ready_i           (aw_ready_i),
      .drain_mem_w_valid_o            (w_valid),
      .drain_mem_w_o                  (w),
      .mem_drain_w_ready_i            (w_ready_i),
      .mem_drain_b_valid_i            (b_valid_i),
      .mem_drain_b_i                  ('{id: MemWriteId, resp: b_resp_i}),
      .drain_mem_b_ready_o            (b_ready),
      .seq_drain_stop_i               (drain_stop_i),
      .drain_seq_idle_o               (),
      .drain_seq_error_o              (),
      .apb_drain_selftest_enable_i    (1'b0),
      .apb_drain_selftest_pattern_i   ('0),
      .drain_apb_selftest_o           ()
  );

  logic aw_take;
  logic w_take;
  logic b_take;

  assign aw_take = aw_valid && aw_ready_i;
  assign w_take  = w_valid && w_ready_i;
  assign b_take  = b_valid_i && b_ready;

  // Addresses taken by memory, in order, until their last beat
  address_t          [     QueueDepth-1:0]                     address_q;
  logic              [QueueIndexWidth-1:0]                     address_read_q;
  logic              [QueueCountWidth-1:0]                     address_count_q;
  logic                                                        presented_done_q;
  address_t                                                    presented;
  address_t                                                    burst;
  logic                                                        burst_queued;
  logic                                                        address_push;
  logic                                                        address_pop;

  // Bursts whose beats are all taken, in order, until their B
  response_t         [     QueueDepth-1:0]                     response_q;
  logic              [QueueIndexWidth-1:0]                     response_read_q;
  logic              [QueueCountWidth-1:0]                     response_count_q;
  logic              [QueueCountWidth-1:0]                     writes_done;
  response_t                                                   response_head;

  // Beats of each ring taken by memory and acknowledged, counted from the ring head
  logic              [    NumContexts-1:0][OccupancyWidth-1:0] sent_q;
  logic              [    NumContexts-1:0][OccupancyWidth-1:0] acknowledged_q;
  logic              [    LengthWidth-1:0]                     beat_q;
  logic                                                        burst_ring_q;
  logic                                                        device_outstanding_q;
  logic                                                        address_waited_q;

  // The beat and the entry it must carry
  logic                                                        beat_ring;
  srr_slot_t                                                   beat_position;
  srr_slot_t                                                   beat_slot;
  srr_journal_info_t                                           beat_entry;
  logic                                                        beat_last;

  assign presented = '{
          word_addr: aw.addr[AddrWidth-1:2],
          length: LengthWidth'(aw.len) + LengthWidth'(1),
          device: aw.cache == AxiCacheDevice
      };
  assign burst_queued = address_count_q != '0;
  assign burst = burst_queued ? address_q[address_read_q] : presented;
  assign beat_last = beat_q + LengthWidth'(1) == burst.length;
  assign address_push = aw_take && !presented_done_q;
  assign address_pop = w_take && beat_last && (burst_queued || address_push);

  assign beat_ring = w.data[0];
  assign beat_position = (rings[beat_ring].head + SlotWidth'(sent_q[beat_ring])) &
      position_mask[beat_ring];
  assign beat_slot = srr_ring_slot(mode_i, beat_ring, beat_position);
  assign beat_entry = entries[beat_slot[SlotBits-1:0]];

  assign response_head = response_q[response_read_q];
  assign writes_done = response_count_q - QueueCountWidth'(presented_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_q <= '0;
      address_read_q <= '0;
      address_count_q <= '0;
      presented_done_q <= 1'b0;
    end else begin
      if (address_push) begin
        address_q[address_read_q+QueueIndexWidth'(address_count_q)] <= presented;
      end
      if (address_pop && burst_queued) begin
        address_read_q <= address_read_q + QueueIndexWidth'(1);
      end
      address_count_q <= address_count_q + QueueCountWidth'(address_push) -
          QueueCountWidth'(address_pop);

      // Note a burst that finished its beats before memory took its address
      if (aw_take) begin
        presented_done_q <= 1'b0;
      end else if (w_take && beat_last && !burst_queued) begin
        presented_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
      response_read_q <= '0;
      response_count_q <= '0;
    end else begin
      if (w_take && beat_last) begin
        response_q[response_read_q+QueueIndexWidth'(response_count_q)] <= '{
            ring: beat_ring,
            length: burst.length,
            device: burst.device
        };
      end
      if (b_take) begin
        response_read_q <= response_read_q + QueueIndexWidth'(1);
      end
      response_count_q <= response_count_q + QueueCountWidth'(w_take && beat_last) -
          QueueCountWidth'(b_take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      acknowledged_q <= '0;
      beat_q <= '0;
      burst_ring_q <= 1'b0;
      device_outstanding_q <= 1'b0;
      address_waited_q <= 1'b0;
    end else begin
      address_waited_q <= aw_valid && !aw_take;
      for (int ring = 0; ring < int'(NumContexts); ring++) begin
        sent_q[ring] <= sent_q[ring] + OccupancyWidth'(w_take && beat_ring == 1'(ring)) -
            (free_valid[ring] ? OccupancyWidth'(free_count[ring]) : '0);
        acknowledged_q[ring] <= acknowledged_q[ring] +
            ((b_take && response_head.ring == 1'(ring)) ?
            OccupancyWidth'(response_head.length) : '0) -
            (free_valid[ring] ? OccupancyWidth'(free_count[ring]) : '0);
      end
      if (w_take) begin
        beat_q <= beat_last ? '0 : beat_q + LengthWidth'(1);
        burst_ring_q <= beat_ring;
      end
      if (aw_take && presented.device) begin
        device_outstanding_q <= 1'b1;
      end else if (b_take && response_head.device) begin
        device_outstanding_q <= 1'b0;
      end
    end
  end

  // Lengths of the answered bursts of each ring, oldest first, until their free
  logic [NumContexts-1:0][QueueDepth-1:0][LengthWidth-1:0] answered_q;
  logic [NumContexts-1:0][QueueIndexWidth-1:0] answered_read_q;
  logic [NumContexts-1:0][QueueCountWidth-1:0] answered_count_q;

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_answered
    logic answered_push;

    assign answered_push = b_take && response_head.ring == 1'(ring);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        answered_q[ring] <= '0;
        answered_read_q[ring] <= '0;
        answered_count_q[ring] <= '0;
      end else begin
        if (answered_push) begin
          answered_q[ring][answered_read_q[ring]+QueueIndexWidth'(answered_count_q[ring])] <=
              response_head.length;
        end
        if (free_valid[ring]) begin
          answered_read_q[ring] <= answered_read_q[ring] + QueueIndexWidth'(1);
        end
        answered_count_q[ring] <= answered_count_q[ring] + QueueCountWidth'(answered_push) -
            QueueCountWidth'(free_valid[ring]);
      end
    end
  end

  // Keep to what the journal and memory promise
`ifdef FORMAL
  logic                        b_held_q;
  logic      [            1:0] b_resp_q;
  srr_slot_t [NumContexts-1:0] head_start_q;

  always_ff @(posedge clk_i) begin
    b_held_q <= b_valid_i && !b_ready;
    b_resp_q <= b_resp_i;
    head_start_q <= head_start_i;
  end

  always_comb begin
    // The mode changes only with the journal empty, so each task proves one mode
    assume (mode_i == Mode);

    // The rings start anywhere, and the start changes only in reset
    assume (!rst_ni || head_start_i == head_start_q);

    // A VP validates the landed entries of its ring, which fit in the ring
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      assume (!validate_i[ring] || (validate_count_i[ring] != '0 &&
              rings[ring].validated_count + OccupancyWidth'(validate_count_i[ring]) <=
              OccupancyWidth'(position_mask[ring]) + OccupancyWidth'(1)));
      assume (!validate_i[ring] || ring == 0 || mode_i == MODE_SPLIT);
    end

    // Memory answers a write once its address and last beat are in, and holds B until taken
    assume (!b_valid_i || writes_done != '0);
    assume (!b_held_q || (b_valid_i && b_resp_i == b_resp_q));
  end
`endif

  `SRR_RESET_FIRST(clk_i, rst_ni)

  // Reads only of validated entries of the bank's own slots
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_read
    `SRR_PROVE(drain_read_validated, clk_i, rst_ni && read_grant[bank],
               read_slot[bank][0] == 1'(bank) && read_slot[bank] < SlotWidth'(JournalDepth) &&
               validated[read_slot[bank][SlotBits-1:0]])
  end

  // Every beat is the next validated entry of its ring, with its address, bytes and data
  `SRR_PROVE(drain_beat_validated, clk_i, rst_ni && w_take,
             sent_q[beat_ring] < rings[beat_ring].validated_count)
  `SRR_PROVE(
      drain_beat_in_order, clk_i, rst_ni && w_take,
      w.data == beat_entry.data && w.strb == beat_entry.mask && burst.word_addr + WordAddrWidth'(beat_q) == beat_entry.word_addr)
  `SRR_PROVE(drain_beat_one_ring, clk_i, rst_ni && w_take && beat_q != '0,
             beat_ring == burst_ring_q)
  `SRR_PROVE(drain_beat_last, clk_i, rst_ni && w_valid,
             w.last == (beat_q + LengthWidth'(1) == burst.length))
  `SRR_PROVE(drain_beat_after_address, clk_i, rst_ni && w_valid,
             burst_queued || (address_waited_q && !presented_done_q))
  `SRR_PROVE(drain_device_single, clk_i, rst_ni && w_take,
             burst.device == beat_entry.device && (!burst.device || burst.length == 1))

  // Bursts stay in one page, and a device write is alone in flight
  `SRR_PROVE(drain_burst_in_page, clk_i, rst_ni && aw_valid,
             {1'b0, aw.addr[11:2]} + 11'(aw.len) < 11'd1024 && aw.len < 8'(DrainBurstMax))
  `SRR_PROVE(drain_device_alone, clk_i, rst_ni && aw_valid,
             !device_outstanding_q && (!presented.device || (!burst_queued && writes_done == '0)))
  `SRR_PROVE(
      drain_queues_bounded, clk_i, rst_ni,
      address_count_q <= QueueCountWidth'(QueueDepth) && response_count_q <= QueueCountWidth'(QueueDepth))

  // Entries leave the journal only after their B, so none is lost or written twice
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    `SRR_PROVE(drain_free_acknowledged, clk_i, rst_ni && free_valid[ring],
               free_count[ring] != '0 && OccupancyWidth'(free_count[ring]) <= acknowledged_q[ring])
    `SRR_PROVE(
        drain_free_answered, clk_i, rst_ni && free_valid[ring],
        answered_count_q[ring] != '0 && free_count[ring] == answered_q[ring][answered_read_q[ring]])
    `SRR_PROVE(drain_answered_bounded, clk_i, rst_ni,
               answered_count_q[ring] <= QueueCountWidth'(QueueDepth))
    `SRR_PROVE(drain_counts_ordered, clk_i, rst_ni,
               acknowledged_q[ring] <= sent_q[ring] && sent_q[ring] <= rings[ring].validated_count)
  end

  // Reach the cases the properties are about
  logic error_freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_freed_q <= 1'b0;
    end else if (b_take && b_resp_i[1]) begin
      error_freed_q <= 1'b1;
    end
  end

  `SRR_REACH(drain_first_write, clk_i, rst_ni, w_take)
  `SRR_REACH(
      drain_wrapped_beat, clk_i, rst_ni,
      w_take && OccupancyWidth'(rings[beat_ring].head) + sent_q[beat_ring] > OccupancyWidth'(position_mask[beat_ring]))
  `SRR_REACH(drain_burst, clk_i, rst_ni, w_take && beat_last && beat_q != '0)
  `SRR_REACH(drain_two_in_order, clk_i, rst_ni,
             w_take && beat_last && beat_q == '0 && sent_q[beat_ring] != '0)
  `SRR_REACH(drain_device_write, clk_i, rst_ni, w_take && burst.device)
  `SRR_REACH(drain_slave_error_freed, clk_i, rst_ni, error_freed_q && free_valid != '0)
  `SRR_REACH(drain_burst_freed, clk_i, rst_ni, free_valid[0] && free_count[0] > 3'd1)
  `SRR_REACH(drain_ring_empty, clk_i, rst_ni,
             free_valid[0] && rings[0].validated_count == OccupancyWidth'(free_count[0]))
  `SRR_REACH(drain_free_held, clk_i, rst_ni, free_hold[0] && u_drain.free_valid_q[0])

  if (SplitMode) begin : g_split
    `SRR_REACH(drain_second_ring, clk_i, rst_ni, w_take && beat_ring)
  end

endmodule
