// Drain ring lane

module srr_drain_lane
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned BeatDepth    = 8,
    parameter int unsigned Ring         = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input srr_mode_e mode_i,
    input logic enable_i,
    // verilator lint_off UNUSEDSIGNAL
    input srr_ring_t ring_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic free_valid_i,
    input logic [$clog2(DrainBurstMax+1)-1:0] free_count_i,
    output logic [NumBanks-1:0] lane_journal_read_valid_o,
    output srr_slot_t [NumBanks-1:0] lane_journal_read_slot_o,
    input logic [NumBanks-1:0] journal_lane_read_grant_i,
    input srr_word_addr_t [NumBanks-1:0] journal_lane_tag_word_addr_i,
    input logic [NumBanks-1:0] journal_lane_tag_device_i,
    output logic [NumBanks-1:0] lane_pipe_read_accept_o,
    output logic [NumBanks-1:0][$clog2(BeatDepth)-1:0] lane_pipe_read_index_o,
    input logic [NumBanks-1:0] decode_lane_write_i,
    input logic [NumBanks-1:0][$clog2(BeatDepth)-1:0] decode_lane_index_i,
    input srr_journal_info_t [NumBanks-1:0] decode_lane_info_i,
    input logic [NumBanks-1:0] decode_lane_changed_i,
    output logic lane_issue_ready_o,
    output logic [$clog2(DrainBurstMax+1)-1:0] lane_issue_length_o,
    output logic lane_issue_device_o,
    output srr_word_addr_t lane_issue_word_addr_o,
    input logic issue_lane_take_i,
    output srr_word_t lane_w_data_o,
    output srr_strb_t lane_w_strb_o,
    input logic w_lane_take_i
);

  localparam int unsigned BeatIndexWidth = $clog2(BeatDepth);
  localparam int unsigned BeatPointerWidth = BeatIndexWidth + 1;
  localparam int unsigned BurstLengthWidth = $clog2(DrainBurstMax + 1);
  localparam int unsigned FetchCountWidth = 2;
  localparam logic [BurstLengthWidth-1:0] BurstLengthMax = BurstLengthWidth'(DrainBurstMax);
  localparam logic [BeatPointerWidth-1:0] BeatCapacity = BeatPointerWidth'(BeatDepth);
  localparam srr_slot_t LockstepPositionMask = SlotWidth'(JournalDepth - 1);
  localparam srr_slot_t SplitPositionMask = SlotWidth'(JournalDepth / 2 - 1);
  localparam logic RingBit = 1'(Ring);

  // Read requests, one register per bank
  logic              [        NumBanks-1:0]                read_valid_q;
  srr_slot_t         [        NumBanks-1:0]                read_slot_q;
  logic              [        NumBanks-1:0]                read_valid_d;
  srr_slot_t         [        NumBanks-1:0]                read_slot_d;
  logic                                                    first_bank_q;
  logic                                                    second_bank;

  // Entries read and not yet freed
  logic              [  OccupancyWidth-1:0]                fetched_q;
  logic              [  OccupancyWidth-1:0]                available;
  logic              [  OccupancyWidth-1:0]                available_after;
  logic              [ FetchCountWidth-1:0]                fetch_count;
  logic                                                    fetch_first;
  logic                                                    fetch_second;
  logic                                                    nothing_more;
  logic                                                    want_first;
  logic                                                    want_second;

  // Next positions
  srr_slot_t                                               position_mask;
  srr_slot_t                                               position_next;
  srr_slot_t                                               position_after;
  srr_slot_t                                               slot_first_next;
  srr_slot_t                                               slot_second_next;

  // Burst planning from the tag flops
  logic                                                    plan_first_q;
  logic                                                    plan_second_q;
  logic                                                    plan_nothing_more_q;
  logic              [  BeatIndexWidth-1:0]                plan_index_q;
  logic              [  BeatIndexWidth-1:0]                plan_second_index;
  srr_word_addr_t                                          plan_first_addr_q;
  srr_word_addr_t                                          plan_second_addr_q;
  logic                                                    plan_first_device_q;
  logic                                                    plan_second_device_q;
  srr_word_addr_t                                          plan_first_next_q;
  srr_word_addr_t                                          plan_second_next_q;
  logic                                                    first_same_page;
  logic                                                    second_same_page;
  logic                                                    first_continues;
  logic                                                    second_continues;
  logic              [BurstLengthWidth-1:0]                first_length;
  logic              [BurstLengthWidth-1:0]                second_length;
  logic                                                    first_open;
  logic                                                    second_open;
  logic                                                    first_last;
  logic                                                    second_last;
  logic                                                    close_previous;
  logic                                                    run_open_q;
  logic              [BurstLengthWidth-1:0]                run_length_q;
  srr_word_addr_t                                          run_next_addr_q;
  logic                                                    run_same_page_q;

  // Beat buffer
  srr_journal_info_t                                       beat_q               [BeatDepth];
  logic              [        NumBanks-1:0][BeatDepth-1:0] decode_write;
  logic              [       BeatDepth-1:0]                beat_filled_q;
  logic              [       BeatDepth-1:0]                beat_last_q;
  logic              [       BeatDepth-1:0]                beat_changed_q;
  logic              [BeatPointerWidth-1:0]                write_pointer_q;
  logic              [BeatPointerWidth-1:0]                issue_pointer_q;
  logic              [BeatPointerWidth-1:0]                w_pointer_q;
  logic              [BeatPointerWidth-1:0]                occupied;
  logic              [BeatPointerWidth-1:0]                free_entries;
  logic              [BeatPointerWidth-1:0]                issue_pending;
  logic              [  BeatIndexWidth-1:0]                first_index;
  logic              [  BeatIndexWidth-1:0]                second_index;
  logic              [  BeatIndexWidth-1:0]                previous_index;
  logic              [  BeatIndexWidth-1:0]                issue_index;
  logic              [  BeatIndexWidth-1:0]                w_index;

  // Take the reads the journal granted, in ring order
  assign second_bank = !first_bank_q;
  assign fetch_first = read_valid_q[first_bank_q] && journal_lane_read_grant_i[first_bank_q];
  assign fetch_second = fetch_first && read_valid_q[second_bank] &&
      journal_lane_read_grant_i[second_bank];
  assign fetch_count = FetchCountWidth'(fetch_first) + FetchCountWidth'(fetch_second);

  // Count what is left to read
  assign available = ring_i.validated_count - fetched_q;
  assign available_after = available - OccupancyWidth'(fetch_count);
  assign nothing_more = available_after == '0;

  // The entry the write channel takes this cycle counts as free; without it a lockstep ring
  // cannot keep one beat per cycle in eight entries
  assign occupied = write_pointer_q - w_pointer_q;
  assign free_entries = BeatCapacity - occupied + BeatPointerWidth'(w_lane_take_i);

  // Request the next entries for the following cycle
  assign position_mask = (mode_i == MODE_LOCKSTEP) ? LockstepPositionMask : SplitPositionMask;
  assign position_next = (ring_i.head + SlotWidth'(fetched_q) + SlotWidth'(fetch_count)) &
      position_mask;
  assign position_after = (position_next + SlotWidth'(1)) & position_mask;
  assign slot_first_next = srr_ring_slot(mode_i, RingBit, position_next);
  assign slot_second_next = srr_ring_slot(mode_i, RingBit, position_after);

  assign want_first = enable_i && (available > OccupancyWidth'(fetch_count)) &&
      (free_entries > BeatPointerWidth'(fetch_count));
  assign want_second = want_first && (Ring == 0) && (mode_i == MODE_LOCKSTEP) &&
      (available > OccupancyWidth'(fetch_count) + OccupancyWidth'(1)) &&
      (free_entries > BeatPointerWidth'(fetch_count) + BeatPointerWidth'(1));

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (slot_first_next[0] == 1'(bank)) begin
        read_valid_d[bank] = want_first;
        read_slot_d[bank]  = slot_first_next;
      end else begin
        read_valid_d[bank] = want_second;
        read_slot_d[bank]  = slot_second_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      read_slot_q  <= '0;
      first_bank_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_d;
      read_slot_q  <= read_slot_d;
      first_bank_q <= slot_first_next[0];
    end
  end

  assign lane_journal_read_valid_o = read_valid_q;
  assign lane_journal_read_slot_o  = read_slot_q;

  // Track reads against frees
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
    end else if (fetch_first || free_valid_i) begin
      fetched_q <= fetched_q + OccupancyWidth'(fetch_count) -
          (free_valid_i ? OccupancyWidth'(free_count_i) : '0);
    end
  end

  // Allocate buffer entries at the grant
  assign first_index  = write_pointer_q[BeatIndexWidth-1:0];
  assign second_index = first_index + BeatIndexWidth'(1);

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (1'(bank) == first_bank_q) begin
        lane_pipe_read_accept_o[bank] = fetch_first;
        lane_pipe_read_index_o[bank]  = first_index;
      end else begin
        lane_pipe_read_accept_o[bank] = fetch_second;
        lane_pipe_read_index_o[bank]  = second_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
    end else if (fetch_first) begin
      write_pointer_q <= write_pointer_q + BeatPointerWidth'(fetch_count);
    end
  end

  // Register the tags seen at the grant, and the word after each; the code word carries the same
  // fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_first_q        <= 1'b0;
      plan_second_q       <= 1'b0;
      plan_nothing_more_q <= 1'b0;
      plan_index_q        <= '0;
    end else begin
      plan_first_q        <= fetch_first;
      plan_second_q       <= fetch_second;
      plan_nothing_more_q <= nothing_more;
      plan_index_q        <= first_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_first_addr_q    <= '0;
      plan_first_device_q  <= 1'b0;
      plan_second_addr_q   <= '0;
      plan_second_device_q <= 1'b0;
      plan_first_next_q    <= '0;
      plan_second_next_q   <= '0;
    end else if (fetch_first) begin
      plan_first_addr_q    <= journal_lane_tag_word_addr_i[first_bank_q];
      plan_first_device_q  <= journal_lane_tag_device_i[first_bank_q];
      plan_second_addr_q   <= journal_lane_tag_word_addr_i[second_bank];
      plan_second_device_q <= journal_lane_tag_device_i[second_bank];
      plan_first_next_q    <= journal_lane_tag_word_addr_i[first_bank_q] + WordAddrWidth'(1);
      plan_second_next_q   <= journal_lane_tag_word_addr_i[second_bank] + WordAddrWidth'(1);
    end
  end

  // Plan bursts one cycle after the grant, ahead of the decode
  assign first_same_page = plan_first_next_q[PageWordAddrWidth-1:0] != '0;
  assign second_same_page = plan_second_next_q[PageWordAddrWidth-1:0] != '0;

  assign first_continues = run_open_q && !plan_first_device_q &&
      (plan_first_addr_q == run_next_addr_q) && run_same_page_q;
  assign first_length = first_continues ? run_length_q + BurstLengthWidth'(1) :
      BurstLengthWidth'(1);
  assign first_open = !plan_first_device_q && (first_length != BurstLengthMax);
  assign second_continues = first_open && !plan_second_device_q &&
      (plan_second_addr_q == plan_first_next_q) && first_same_page;
  assign second_length = second_continues ? first_length + BurstLengthWidth'(1) :
      BurstLengthWidth'(1);
  assign second_open = !plan_second_device_q && (second_length != BurstLengthMax);

  // Close a burst when the next entry breaks it or nothing more is validated. A burst left open
  // always has a validated entry after it, because the validated count only grows.
  assign close_previous = run_open_q && plan_first_q && !first_continues;
  assign first_last = !first_open || (plan_second_q ? !second_continues : plan_nothing_more_q);
  assign second_last = !second_open || plan_nothing_more_q;
  assign plan_second_index = plan_index_q + BeatIndexWidth'(1);
  assign previous_index = plan_index_q - BeatIndexWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_open_q      <= 1'b0;
      run_length_q    <= '0;
      run_next_addr_q <= '0;
      run_same_page_q <= 1'b0;
    end else if (plan_second_q) begin
      run_open_q      <= second_open && !plan_nothing_more_q;
      run_length_q    <= second_length;
      run_next_addr_q <= plan_second_next_q;
      run_same_page_q <= second_same_page;
    end else if (plan_first_q) begin
      run_open_q      <= first_open && !plan_nothing_more_q;
      run_length_q    <= first_length;
      run_next_addr_q <= plan_first_next_q;
      run_same_page_q <= first_same_page;
    end
  end

  // The last flags land before the beats decode, two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_last_q <= '0;
    end else begin
      for (int entry = 0; entry < BeatDepth; entry++) begin
        if (plan_first_q && plan_index_q == BeatIndexWidth'(entry)) begin
          beat_last_q[entry] <= first_last;
        end else if (plan_second_q && plan_second_index == BeatIndexWidth'(entry)) begin
          beat_last_q[entry] <= second_last;
        end else if (close_previous && previous_index == BeatIndexWidth'(entry)) begin
          beat_last_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Store decoded beats; a split lane reads its own bank only
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int entry = 0; entry < BeatDepth; entry++) begin
        decode_write[bank][entry] = decode_lane_write_i[bank] && (Ring == 0 || bank == Ring) &&
            (decode_lane_index_i[bank] == BeatIndexWidth'(entry));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_filled_q  <= '0;
      beat_changed_q <= '0;
    end else begin
      for (int entry = 0; entry < BeatDepth; entry++) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (decode_write[bank][entry]) begin
            beat_filled_q[entry]  <= 1'b1;
            beat_changed_q[entry] <= decode_lane_changed_i[bank];
          end
        end
        if (w_lane_take_i && w_index == BeatIndexWidth'(entry)) begin
          beat_filled_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Write the wide beat fields through a clock gate per entry. They need no reset, since filled
  // qualifies them.
  for (genvar entry = 0; entry < BeatDepth; entry++) begin : g_beat
    logic              beat_clock;
    logic              beat_write;
    srr_journal_info_t beat_data;

    assign beat_write = decode_write[0][entry] || decode_write[1][entry];
    assign beat_data = (Ring != 0 || decode_write[1][entry]) ? decode_lane_info_i[1] :
        decode_lane_info_i[0];

    srr_clock_gate u_clock_gate (
        .clk_i        (clk_i),
        .enable_i     (beat_write),
        .test_enable_i(1'b0),
        .clk_o        (beat_clock)
    );

    srr_journal_info_t beat_field_q;

    always_ff @(posedge beat_clock) begin
      beat_field_q <= beat_data;
    end

    assign beat_q[entry] = beat_field_q;
  end

  // Find the next transaction; a corrected address or device bit ends the burst around that beat
  assign issue_index   = issue_pointer_q[BeatIndexWidth-1:0];
  assign issue_pending = write_pointer_q - issue_pointer_q;

  always_comb begin
    logic [BeatIndexWidth-1:0] index;
    logic [BeatIndexWidth-1:0] index_next;
    logic                      present;
    logic                      present_next;
    logic                      done;
    lane_issue_ready_o  = 1'b0;
    lane_issue_length_o = BurstLengthWidth'(1);
    done                = 1'b0;
    for (int beat = 0; beat < DrainBurstMax; beat++) begin
      index        = issue_index + BeatIndexWidth'(beat);
      index_next   = index + BeatIndexWidth'(1);
      present      = (issue_pending > BeatPointerWidth'(beat)) && beat_filled_q[index];
      present_next = (issue_pending > BeatPointerWidth'(beat + 1)) && beat_filled_q[index_next];
      if (!done) begin
        if (!present) begin
          done = 1'b1;
        end else if (beat_last_q[index] || beat_q[index].device || beat_changed_q[index] ||
                     beat == DrainBurstMax - 1) begin
          lane_issue_ready_o  = 1'b1;
          lane_issue_length_o = BurstLengthWidth'(beat + 1);
          done                = 1'b1;
        end else if (!present_next) begin
          done = 1'b1;
        end else if (beat_changed_q[index_next]) begin
          lane_issue_ready_o  = 1'b1;
          lane_issue_length_o = BurstLengthWidth'(beat + 1);
          done                = 1'b1;
        end
      end
    end
  end

  assign lane_issue_device_o = beat_q[issue_index].device;
  assign lane_issue_word_addr_o = beat_q[issue_index].word_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_pointer_q <= '0;
    end else if (issue_lane_take_i) begin
      issue_pointer_q <= issue_pointer_q + BeatPointerWidth'(lane_issue_length_o);
    end
  end

  // Hand beats to the write channel
  assign w_index = w_pointer_q[BeatIndexWidth-1:0];
  assign lane_w_data_o = beat_q[w_index].data;
  assign lane_w_strb_o = beat_q[w_index].mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_pointer_q <= '0;
    end else if (w_lane_take_i) begin
      w_pointer_q <= w_pointer_q + BeatPointerWidth'(1);
    end
  end

endmodule
