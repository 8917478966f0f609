// Drain engine checker

module srr_drain_checker
  import srr_pkg::*;
(
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input srr_ring_t   [           NumContexts-1:0]                     journal_rings_i,
    input logic        [              NumBanks-1:0]                     read_valid_i,
    input srr_slot_t   [              NumBanks-1:0]                     read_slot_i,
    input logic        [              NumBanks-1:0]                     read_grant_i,
    input logic        [              NumBanks-1:0]                     read_data_valid_i,
    input logic        [              NumBanks-1:0]                     read_pipe_valid_i,
    input logic        [           NumContexts-1:0]                     free_valid_i,
    input logic        [           NumContexts-1:0][               2:0] free_count_i,
    input logic        [           NumContexts-1:0]                     free_hold_i,
    input logic                                                         aw_valid_i,
    input srr_axi_ax_t                                                  aw_i,
    input logic                                                         aw_ready_i,
    input logic                                                         w_valid_i,
    input srr_axi_w_t                                                   w_i,
    input logic                                                         w_ready_i,
    input logic                                                         b_valid_i,
    input srr_axi_b_t                                                   b_i,
    input logic                                                         b_ready_i,
    input logic                                                         stop_i,
    input logic                                                         decode_double_i,
    input logic                                                         issue_i,
    input logic                                                         issue_device_i,
    input logic                                                         issue_ring_i,
    input logic        [           NumContexts-1:0]                     lane_ready_i,
    input logic        [$clog2(DrainOutstanding):0]                     outstanding_i,
    input logic                                                         b_ring_i,
    input logic        [                       2:0]                     b_length_i,
    input logic        [           NumContexts-1:0][OccupancyWidth-1:0] fetched_i
);

  localparam int unsigned LengthDepth = 16;
  localparam int unsigned LengthPointerWidth = $clog2(LengthDepth);

  logic                                          aw_handshake;
  logic                                          w_handshake;
  logic                                          b_handshake;
  logic                                          aw_valid_prev_q;
  logic                                          aw_handshake_prev_q;
  logic                                          aw_new;
  logic                                          stop_prev_q;
  logic                                          double_seen_q;
  logic                                          device_in_flight_q;
  logic                                          turn_owed_q;
  logic                                          turn_ring_q;

  logic [                 7:0]                   aw_length_q         [LengthDepth];
  logic [                 7:0]                   w_length_q          [LengthDepth];
  logic [LengthPointerWidth:0]                   aw_length_write_q;
  logic [LengthPointerWidth:0]                   w_length_write_q;
  logic [LengthPointerWidth:0]                   length_read_q;
  logic [                 7:0]                   w_beats_q;
  logic                                          length_pair;
  logic                                          length_match;

  logic [     NumContexts-1:0][OccupancyWidth:0] completed_q;
  logic [     NumContexts-1:0]                   free_owed_q;
  logic [     NumContexts-1:0][             2:0] free_owed_count_q;

  assign aw_handshake = aw_valid_i && aw_ready_i;
  assign w_handshake  = w_valid_i && w_ready_i;
  assign b_handshake  = b_valid_i && b_ready_i;

  // Track AW rises, the stop input and decode failures
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_prev_q     <= 1'b0;
      aw_handshake_prev_q <= 1'b0;
      stop_prev_q         <= 1'b0;
      double_seen_q       <= 1'b0;
    end else begin
      aw_valid_prev_q     <= aw_valid_i;
      aw_handshake_prev_q <= aw_handshake;
      stop_prev_q         <= stop_i;
      double_seen_q       <= double_seen_q || decode_double_i;
    end
  end

  assign aw_new = aw_valid_i && (!aw_valid_prev_q || aw_handshake_prev_q);

  // Track a device write until its B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_in_flight_q <= 1'b0;
    end else if (issue_i && issue_device_i) begin
      device_in_flight_q <= 1'b1;
    end else if (b_handshake) begin
      device_in_flight_q <= 1'b0;
    end
  end

  // A ring passed over while ready gets the next issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_owed_q <= 1'b0;
      turn_ring_q <= 1'b0;
    end else if (issue_i) begin
      turn_owed_q <= lane_ready_i[!issue_ring_i];
      turn_ring_q <= !issue_ring_i;
    end
  end

  // Pair burst lengths of AW and W in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_length_write_q <= '0;
      w_length_write_q  <= '0;
      length_read_q     <= '0;
      w_beats_q         <= '0;
    end else begin
      if (aw_handshake) begin
        aw_length_q[aw_length_write_q[LengthPointerWidth-1:0]] <= aw_i.len;
        aw_length_write_q <= aw_length_write_q + 1'b1;
      end
      if (w_handshake) begin
        if (w_i.last) begin
          w_length_q[w_length_write_q[LengthPointerWidth-1:0]] <= w_beats_q;
          w_length_write_q <= w_length_write_q + 1'b1;
          w_beats_q <= '0;
        end else begin
          w_beats_q <= w_beats_q + 1'b1;
        end
      end
      if (length_pair) begin
        length_read_q <= length_read_q + 1'b1;
      end
    end
  end

  assign length_pair = (aw_length_write_q != length_read_q) && (w_length_write_q != length_read_q);
  assign length_match = aw_length_q[length_read_q[LengthPointerWidth-1:0]] ==
      w_length_q[length_read_q[LengthPointerWidth-1:0]];

  // Count completed entries per ring that are not yet freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
    end else begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        completed_q[ring] <= completed_q[ring] +
            ((b_handshake && b_ring_i == 1'(ring)) ? (OccupancyWidth + 1)'(b_length_i) : '0) -
            (free_valid_i[ring] ? (OccupancyWidth + 1)'(free_count_i[ring]) : '0);
      end
    end
  end

  // Remember the free each B owes until the journal takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_owed_q <= '0;
      free_owed_count_q <= '0;
    end else begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        if (b_handshake && b_ring_i == 1'(ring)) begin
          free_owed_q[ring] <= 1'b1;
          free_owed_count_q[ring] <= b_length_i;
        end else if (free_valid_i[ring]) begin
          free_owed_q[ring] <= 1'b0;
        end
      end
    end
  end

  // AXI handshakes
  assert_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_i && !aw_ready_i |=> aw_valid_i && $stable(
      aw_i
  ));

  assert_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_i && !w_ready_i |=> w_valid_i && $stable(
      w_i
  ));

  assert_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && !b_ready_i |=> b_valid_i && $stable(
      b_i
  ));

  assert_w_beats_match_aw_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_pair |-> length_match);

  assert_w_burst_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_handshake |-> w_beats_q < 8'(DrainBurstMax));

  assert_aw_burst_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_i |-> aw_i.len < 8'(DrainBurstMax) && aw_i.burst == AxiBurstIncr &&
                   aw_i.id == MemWriteId && aw_i.addr[1:0] == 2'b00);

  assert_aw_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_i |-> 13'(aw_i.addr[11:2]) + 13'(aw_i.len) < 13'(1 << PageWordAddrWidth));

  // Outstanding writes
  assert_outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_i <= ($clog2(
      DrainOutstanding
  ) + 1)'(DrainOutstanding));

  assert_b_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_handshake |-> outstanding_i != '0);

  // Containment and stop
  assert_no_aw_after_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_new |-> !double_seen_q);

  assert_no_aw_while_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_new |-> !stop_prev_q);

  // Device writes
  assert_device_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i && issue_device_i |-> outstanding_i == '0);

  assert_nothing_behind_device :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !device_in_flight_q);

  assert_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i && turn_owed_q |-> issue_ring_i == turn_ring_q);

  // Frees
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    assert_free_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[ring] |-> free_count_i[ring] != 3'd0 &&
                             free_count_i[ring] <= 3'(DrainBurstMax));

    assert_free_completed_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[ring] |-> (OccupancyWidth + 1)'(free_count_i[ring]) <= completed_q[ring]);

    assert_free_oldest_transaction :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i[ring] |-> free_owed_q[ring] && free_owed_count_q[ring] == free_count_i[ring]);

    assert_free_not_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_hold_i[ring] |-> !free_valid_i[ring]);

    assert_free_waits_only_while_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_owed_q[ring] && !free_hold_i[ring] |-> free_valid_i[ring]);

    assert_one_free_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_handshake && b_ring_i == 1'(ring) |-> !free_owed_q[ring] || free_valid_i[ring]);

    assert_reads_validated_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetched_i[ring] <= journal_rings_i[ring].validated_count);
  end

  // Journal reads
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assert_read_slot_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i[bank] |-> read_slot_i[bank][0] == 1'(bank));

    assert_grant_only_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_grant_i[bank] |-> read_valid_i[bank]);

    assert_code_word_arrives :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pipe_valid_i[bank] |-> read_data_valid_i[bank]);
  end

endmodule
