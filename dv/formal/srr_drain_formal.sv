// Drain of validated stores

`include "srr_formal_defs.svh"

module srr_drain_formal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input srr_mode_e                           mode_i,
    input logic      [OccupancyWidth-1:0]      watermark_i,
    input logic      [      NumCores-1:0]      req_valid_i,
    input logic      [               1:0]      device_word_i,
    input logic      [      NumCores-1:0]      req_word_i,
    input srr_strb_t [      NumCores-1:0]      req_strb_i,
    input logic      [      NumCores-1:0]      reserve_i,
    input logic      [      NumCores-1:0][1:0] req_token_i,
    input logic                                drain_stop_i,
    input logic                                aw_ready_i,
    input logic                                w_ready_i,
    input logic                                b_valid_i,
    input logic      [               1:0]      b_resp_i,
    input logic      [   NumContexts-1:0]      validate_i,
    input logic      [   NumContexts-1:0]      discard_i
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam int unsigned OwedWidth = $clog2(PortQueueDepth + 1);
  localparam int unsigned WriteCountWidth = 5;
  localparam logic [1:0] TokenNone = 2'd0;
  localparam logic [1:0] TokenFirst = 2'd1;
  localparam logic [1:0] TokenSecond = 2'd2;

  typedef enum logic [1:0] {
    TRACK_NONE,
    TRACK_OPEN,
    TRACK_VALIDATED,
    TRACK_DISCARDED
  } track_e;

  srr_config_t                                         cfg;
  srr_mem_req_t      [    NumCores-1:0]                port_req;
  logic              [    NumCores-1:0]                port_ready;
  logic              [    NumCores-1:0]                store_space;
  logic              [    NumCores-1:0]                core_ring;
  logic              [    NumCores-1:0]                dispatch_store;
  logic              [    NumCores-1:0][OwedWidth-1:0] owed_q;
  logic              [    NumCores-1:0]                device_held_q;
  logic              [    NumCores-1:0]                dispatch_device;
  srr_tag_t          [JournalDepth-1:0]                tags;
  srr_ring_t         [ NumContexts-1:0]                rings;
  logic              [ NumContexts-1:0]                free_hold;
  logic              [ NumContexts-1:0]                insert_idle;
  logic              [ NumContexts-1:0]                decode_busy;
  logic              [ NumContexts-1:0]                ports_idle;
  logic              [ NumContexts-1:0]                ring_active;
  logic              [ NumContexts-1:0]                squash_q;
  logic              [ NumContexts-1:0]                journal_empty;
  logic              [    NumBanks-1:0]                drain_read_valid;
  srr_slot_t         [    NumBanks-1:0]                drain_read_slot;
  logic              [    NumBanks-1:0]                drain_read_grant;
  logic              [    NumBanks-1:0]                drain_read_data_valid;
  srr_journal_code_t [    NumBanks-1:0]                drain_read_code;
  logic              [ NumContexts-1:0]                free_valid;
  logic              [ NumContexts-1:0][          2:0] free_count;
  logic                                                aw_valid;
  srr_axi_ax_t                                         aw;
  logic                                                w_valid;
  srr_axi_w_t                                          w;
  logic                                                b_ready;

  // Word addresses 0 and 1 are enough for two stores to meet. Forwarding stays idle, since the
  // journal proof covers loads, and data bytes are zero except in the two marked stores.
  for (genvar core = 0; core < NumCores; core++) begin : g_request
    assign port_req[core] = '{
            write: 1'b1,
            device: device_word_i[req_word_i[core]],
            word_addr: WordAddrWidth'(req_word_i[core]),
            data: {StrbWidth{6'd0, req_token_i[core]}},
            strb: req_strb_i[core]
        };
    assign core_ring[core] = (mode_i == MODE_SPLIT) ? 1'(core) : 1'b0;
    assign dispatch_store[core] = req_valid_i[core] && port_ready[core];
    assign dispatch_device[core] = dispatch_store[core] && device_word_i[req_word_i[core]];
  end

  always_comb begin
    cfg = '0;
    cfg.mode = mode_i;
    cfg.watermark = watermark_i;
  end

  srr_journal #(
      .JournalDepth(JournalDepth)
  ) u_journal (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_ni),
      .cfg_i                            (cfg),
      .port_journal_req_valid_i         (req_valid_i),
      .port_journal_req_i               (port_req),
      .journal_port_req_ready_o         (port_ready),
      .journal_port_store_space_o       (store_space),
      .port_journal_store_reserve_i     (reserve_i),
      .journal_forward_lookup_valid_o   (),
      .journal_forward_lookup_o         (),
      .journal_forward_lookup_match_o   (),
      .journal_forward_closing_o        (),
      .forward_journal_lookup_ready_i   (1'b1),
      .forward_journal_read_valid_i     ('0),
      .forward_journal_read_slot_i      ('0),
      .journal_forward_read_grant_o     (),
      .journal_forward_read_data_valid_o(),
      .journal_forward_read_code_o      (),
      .forward_journal_slot_hold_i      ('0),
      .drain_journal_read_valid_i       (drain_read_valid),
      .drain_journal_read_slot_i        (drain_read_slot),
      .journal_drain_read_grant_o       (drain_read_grant),
      .journal_drain_read_data_valid_o  (drain_read_data_valid),
      .journal_drain_read_code_o        (drain_read_code),
      .drain_journal_free_valid_i       (free_valid),
      .drain_journal_free_count_i       (free_count),
      .journal_drain_free_hold_o        (free_hold),
      .journal_tags_o                   (tags),
      .journal_rings_o                  (rings),
      .seq_journal_validate_i           (validate_i),
      .seq_journal_discard_i            (discard_i),
      .journal_seq_insert_idle_o        (insert_idle),
      .journal_seq_decode_busy_o        (decode_busy),
      .journal_seq_watermark_o          (),
      .journal_seq_empty_o              (journal_empty),
      .journal_seq_error_o              (),
      .apb_journal_selftest_i           ('0),
      .journal_apb_selftest_merge_o     (),
      .journal_apb_selftest_repair_o    (),
      .apb_journal_tag_start_i          (1'b0),
      .journal_apb_tag_status_o         (),
      .journal_apb_occupancy_o          ()
  );

  srr_drain #(
      .JournalDepth(JournalDepth)
  ) u_drain (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .cfg_i                          (cfg),
      .journal_tags_i                 (tags),
      .journal_rings_i                (rings),
      .drain_journal_read_valid_o     (drain_read_valid),
      .drain_journal_read_slot_o      (drain_read_slot),
      .journal_drain_read_grant_i     (drain_read_grant),
      .journal_drain_read_data_valid_i(drain_read_data_valid),
      .journal_drain_read_code_i      (drain_read_code),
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

  // Count the stores each port has reserved and not yet handed to the journal. A squash of the
  // context empties the port queue in the discard cycle.
  for (genvar core = 0; core < NumCores; core++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[core] <= '0;
      end else if (discard_i[core_ring[core]]) begin
        owed_q[core] <= '0;
      end else begin
        owed_q[core] <= owed_q[core] + OwedWidth'(reserve_i[core]) -
            OwedWidth'(dispatch_store[core]);
      end
    end

    // Hold stores behind an open device store until its VP or discard
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        device_held_q[core] <= 1'b0;
      end else if (validate_i[core_ring[core]] || discard_i[core_ring[core]]) begin
        device_held_q[core] <= 1'b0;
      end else if (dispatch_device[core]) begin
        device_held_q[core] <= 1'b1;
      end
    end
  end

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_context
    assign ring_active[ring] = (mode_i == MODE_SPLIT) || (ring == 0);

    // Keep the ports of a discarded ring squashed until the journal has applied the discard.
    // The squash of a rollback lasts until the restart, far longer.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        squash_q[ring] <= 1'b0;
      end else begin
        squash_q[ring] <= discard_i[ring] || (squash_q[ring] && u_journal.discard_pending_q[ring]);
      end
    end
    assign ports_idle[ring] = (core_ring[0] != 1'(ring) || owed_q[0] == '0) &&
        (core_ring[1] != 1'(ring) || owed_q[1] == '0);
  end


  // Count writes from AW and last beat to B
  logic                       aw_take;
  logic                       w_take;
  logic                       b_take;
  logic [WriteCountWidth-1:0] aw_count_q;
  logic [WriteCountWidth-1:0] last_count_q;
  logic [WriteCountWidth-1:0] b_count_q;
  logic [WriteCountWidth-1:0] writes_done;
  logic                       b_held_q;
  logic [                1:0] b_resp_q;

  assign aw_take = aw_valid && aw_ready_i;
  assign w_take = w_valid && w_ready_i;
  assign b_take = b_valid_i && b_ready;
  assign writes_done = ((aw_count_q < last_count_q) ? aw_count_q : last_count_q) - b_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      last_count_q <= '0;
      b_count_q <= '0;
      b_held_q <= 1'b0;
      b_resp_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + WriteCountWidth'(aw_take);
      last_count_q <= last_count_q + WriteCountWidth'(w_take && w.last);
      b_count_q <= b_count_q + WriteCountWidth'(b_take);
      b_held_q <= b_valid_i && !b_ready;
      b_resp_q <= b_resp_i;
    end
  end

  // Follow the two marked stores from the port to memory
  logic      [NumCores-1:0] dispatch_first;
  logic      [NumCores-1:0] dispatch_second;
  track_e                   first_state_q;
  track_e                   second_state_q;
  logic                     first_ring_q;
  logic                     first_word_q;
  logic                     first_device_q;
  srr_strb_t                first_lanes_q;
  srr_strb_t                second_lanes_q;
  logic                     second_word_q;
  logic                     second_device_q;
  logic                     second_allocated_q;
  logic                     first_seen_q;
  logic                     second_seen_q;
  srr_strb_t                first_hit;
  srr_strb_t                second_hit;
  srr_strb_t                first_overwrite;
  srr_strb_t                second_overwrite;
  logic                     first_ring_discard;
  logic                     first_ring_validate;

  for (genvar core = 0; core < NumCores; core++) begin : g_mark
    assign dispatch_first[core]  = dispatch_store[core] && req_token_i[core] == TokenFirst;
    assign dispatch_second[core] = dispatch_store[core] && req_token_i[core] == TokenSecond;
  end

  // Find the lanes of a marked store that a later store of its word and epoch replaces
  always_comb begin
    first_overwrite  = '0;
    second_overwrite = '0;
    for (int core = 0; core < int'(NumCores); core++) begin
      if (dispatch_store[core] && core_ring[core] == first_ring_q &&
          !device_word_i[req_word_i[core]]) begin
        if (req_word_i[core] == first_word_q && req_token_i[core] != TokenFirst) begin
          first_overwrite |= req_strb_i[core];
        end
        if (req_word_i[core] == second_word_q && req_token_i[core] != TokenSecond) begin
          second_overwrite |= req_strb_i[core];
        end
      end
    end
  end

  // Find the marked bytes in every beat that memory takes
  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_lane
    assign first_hit[lane]  = w_take && w.strb[lane] && w.data[lane*8+:8] == 8'(TokenFirst);
    assign second_hit[lane] = w_take && w.strb[lane] && w.data[lane*8+:8] == 8'(TokenSecond);
  end

  assign first_ring_discard  = discard_i[first_ring_q];
  assign first_ring_validate = validate_i[first_ring_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_state_q <= TRACK_NONE;
      second_state_q <= TRACK_NONE;
      first_ring_q <= 1'b0;
      first_word_q <= 1'b0;
      first_device_q <= 1'b0;
      first_lanes_q <= '0;
      second_word_q <= 1'b0;
      second_device_q <= 1'b0;
      second_lanes_q <= '0;
      second_allocated_q <= 1'b0;
      first_seen_q <= 1'b0;
      second_seen_q <= 1'b0;
    end else begin
      if (|dispatch_first) begin
        first_state_q  <= discard_i[core_ring[dispatch_first[1]]] ? TRACK_DISCARDED : TRACK_OPEN;
        first_ring_q   <= core_ring[dispatch_first[1]];
        first_word_q   <= req_word_i[dispatch_first[1]];
        first_device_q <= device_word_i[req_word_i[dispatch_first[1]]];
        first_lanes_q  <= req_strb_i[dispatch_first[1]];
      end else if (first_state_q == TRACK_OPEN) begin
        if (first_ring_discard) begin
          first_state_q <= TRACK_DISCARDED;
        end else if (first_ring_validate) begin
          first_state_q <= TRACK_VALIDATED;
        end else if (!first_device_q) begin
          first_lanes_q <= first_lanes_q & ~first_overwrite;
        end
      end

      if (|dispatch_second) begin
        second_state_q  <= first_ring_discard ? TRACK_DISCARDED : TRACK_OPEN;
        second_word_q   <= req_word_i[dispatch_second[1]];
        second_device_q <= device_word_i[req_word_i[dispatch_second[1]]];
        second_lanes_q  <= req_strb_i[dispatch_second[1]];
      end else if (second_state_q == TRACK_OPEN) begin
        if (first_ring_discard) begin
          second_state_q <= TRACK_DISCARDED;
        end else if (first_ring_validate) begin
          second_state_q <= TRACK_VALIDATED;
        end else if (!second_device_q) begin
          second_lanes_q <= second_lanes_q & ~second_overwrite;
        end
      end

      // Note whether the second store took an entry of its own
      if (u_journal.match_store_go && u_journal.match_q.data[7:0] == 8'(TokenSecond)) begin
        second_allocated_q <= u_journal.decide_allocate;
      end

      if (|first_hit) begin
        first_seen_q <= 1'b1;
      end
      if (|second_hit) begin
        second_seen_q <= 1'b1;
      end
    end
  end

  // Keep to what the ports, the sequencer and memory promise
`ifdef FORMAL
  logic mode_first_q = 1'b1;
  srr_mode_e mode_held_q;

  logic [1:0] device_word_held_q;

  always_ff @(posedge clk_i) begin
    mode_first_q <= 1'b0;
    mode_held_q <= mode_i;
    device_word_held_q <= device_word_i;
  end

  // The mode and the device regions change only in the configuration window, with the journal
  // empty, so they are held for the whole trace
  always_comb begin
    if (!mode_first_q) begin
      assume (mode_i == mode_held_q);
      assume (device_word_i == device_word_held_q);
    end
    for (int core = 0; core < int'(NumCores); core++) begin
      // A port reserves with space only, keeps its queue depth and is silent while squashed
      assume (!reserve_i[core] || (store_space[core] && !discard_i[core_ring[core]] &&
                                   !squash_q[core_ring[core]] &&
                                   owed_q[core] != OwedWidth'(PortQueueDepth)));
      assume (!req_valid_i[core] || !squash_q[core_ring[core]]);
      assume (!req_valid_i[core] || owed_q[core] != '0);
      // No store is accepted behind an open device store
      assume (!(req_valid_i[core] && device_word_i[req_word_i[core]]) ||
              (owed_q[core] == OwedWidth'(1) && !reserve_i[core]));
      assume (!reserve_i[core] || !device_held_q[core]);
      // In lockstep core 1's requests are compared, not served
      assume (mode_i == MODE_SPLIT || core == 0 || (!req_valid_i[core] && !reserve_i[core]));
    end
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      // A VP needs every store decided and no open decode, and never meets a discard
      assume (!validate_i[ring] || (ports_idle[ring] && insert_idle[ring] &&
                                    !decode_busy[ring] && !discard_i[ring] && !squash_q[ring]));
      assume (ring_active[ring] || (!validate_i[ring] && !discard_i[ring]));
    end

    // Memory answers a write once its AW and last beat are in, and holds B until it is taken
    assume (!b_valid_i || writes_done != '0);
    assume (!b_held_q || (b_valid_i && b_resp_i == b_resp_q));

    // Two marked stores, the second after the first, both in one ring
    for (int core = 0; core < int'(NumCores); core++) begin
      assume (req_token_i[core] != 2'd3);
      assume (req_token_i[core] == TokenNone || req_valid_i[core]);
      assume (req_token_i[core] != TokenFirst || first_state_q == TRACK_NONE);
      assume (req_token_i[core] != TokenSecond ||
              (first_state_q != TRACK_NONE && second_state_q == TRACK_NONE &&
               core_ring[core] == first_ring_q));
    end
    assume (!(req_token_i[0] != TokenNone && req_token_i[1] != TokenNone));
  end
`endif

  `SRR_RESET_FIRST(clk_i, rst_ni)

  // Only validated bytes reach memory, each marked store at most once and with its newest bytes
  `SRR_PROVE(drain_first_validated, clk_i, rst_ni && |first_hit, first_state_q == TRACK_VALIDATED)
  `SRR_PROVE(drain_second_validated, clk_i, rst_ni && |second_hit,
             second_state_q == TRACK_VALIDATED)
  `SRR_PROVE(drain_first_once, clk_i, rst_ni && |first_hit, !first_seen_q)
  `SRR_PROVE(drain_second_once, clk_i, rst_ni && |second_hit, !second_seen_q)
  `SRR_PROVE(drain_first_bytes, clk_i, rst_ni && |first_hit, first_hit == first_lanes_q)
  `SRR_PROVE(drain_second_bytes, clk_i, rst_ni && |second_hit, second_hit == second_lanes_q)

  // A validated store has reached memory by the time its ring reads empty
  `SRR_PROVE(
      drain_first_not_lost, clk_i,
      rst_ni && first_state_q == TRACK_VALIDATED && first_lanes_q != '0 && journal_empty[first_ring_q],
      first_seen_q)
  `SRR_PROVE(
      drain_second_not_lost, clk_i,
      rst_ni && second_state_q == TRACK_VALIDATED && second_lanes_q != '0 && journal_empty[first_ring_q],
      second_seen_q)

  // An entry allocated after the first store's drains after it
  `SRR_PROVE(
      drain_ring_order, clk_i,
      rst_ni && |second_hit && second_allocated_q && first_state_q == TRACK_VALIDATED && first_lanes_q != '0,
      first_seen_q || |first_hit)

  `SRR_REACH(drain_first_written, clk_i, rst_ni, |first_hit)
  `SRR_REACH(drain_first_freed, clk_i, rst_ni,
             first_seen_q && journal_empty[first_ring_q] && first_state_q == TRACK_VALIDATED)
  `SRR_REACH(drain_both_in_order, clk_i, rst_ni, |second_hit && first_seen_q && second_allocated_q)
  `SRR_REACH(drain_slave_error, clk_i, rst_ni, b_take && b_resp_i == AxiRespSlverr && first_seen_q)

endmodule
