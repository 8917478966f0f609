// Store journal assertions

module srr_journal_checker
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input srr_mode_e mode_q,
    input logic mode_change,
    input logic [NumCores-1:0] port_journal_req_valid_i,
    input logic [NumCores-1:0] journal_port_req_ready_o,
    input logic journal_forward_lookup_valid_o,
    input srr_load_lookup_t journal_forward_lookup_o,
    input logic [JournalDepth-1:0] journal_forward_lookup_match_o,
    input logic forward_journal_lookup_ready_i,
    input logic [NumBanks-1:0] forward_journal_read_valid_i,
    input srr_slot_t [NumBanks-1:0] forward_journal_read_slot_i,
    input logic [NumBanks-1:0] journal_forward_read_grant_o,
    input logic [NumBanks-1:0] journal_forward_read_data_valid_o,
    input logic [JournalDepth-1:0] forward_journal_slot_hold_i,
    input logic [NumBanks-1:0] drain_journal_read_valid_i,
    input srr_slot_t [NumBanks-1:0] drain_journal_read_slot_i,
    input logic [NumBanks-1:0] journal_drain_read_grant_o,
    input logic [NumBanks-1:0] journal_drain_read_data_valid_o,
    input logic [NumContexts-1:0] drain_journal_free_valid_i,
    input logic [NumContexts-1:0][2:0] drain_journal_free_count_i,
    input srr_tag_t [JournalDepth-1:0] journal_tags_o,
    input srr_ring_t [NumContexts-1:0] journal_rings_o,
    input logic [NumContexts-1:0] seq_journal_validate_i,
    input logic [NumContexts-1:0] seq_journal_discard_i,
    input logic [NumContexts-1:0] journal_seq_insert_idle_o,
    input logic [NumContexts-1:0] journal_seq_watermark_o,
    input logic [NumContexts-1:0] ring_validate,
    input logic [NumContexts-1:0] ring_discard,
    input logic [NumContexts-1:0] validate_pending_q,
    input logic [NumContexts-1:0] inflight_ring_busy,
    input logic [NumBanks-1:0] bank_insert_read_grant,
    input logic [NumBanks-1:0] bank_insert_write_grant,
    input logic intake_keep,
    input logic intake_store,
    input logic intake_ring,
    input logic inflight_full,
    input logic [InflightDepth-1:0] inflight_valid,
    input logic match_base_wait,
    input srr_inflight_index_t match_base_entry,
    input logic match_valid,
    input logic match_ring,
    input logic match_store_go,
    input logic decide_allocate,
    input logic decide_coalesce,
    // verilator lint_off UNUSEDSIGNAL
    input srr_slot_t allocate_slot,
    // verilator lint_on UNUSEDSIGNAL
    input logic write_land,
    input logic write_allocate,
    input logic write_ring,
    input srr_slot_t write_slot,
    input srr_word_addr_t write_word_addr,
    input logic [NumContexts-1:0][OccupancyWidth-1:0] ring_claimed,
    input srr_slot_t [NumContexts-1:0] ring_allocate_position,
    input logic [NumCores-1:0] core_ring,
    input logic [NumContexts-1:0] tags_unsettled,
    input logic [NumContexts-1:0] repair_busy,
    input logic [NumContexts-1:0] repair_failed,
    input srr_slot_t repair_slot,
    input logic repair_write_valid,
    input srr_slot_t repair_write_slot,
    input srr_error_t [NumContexts-1:0] journal_seq_error_o
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam int unsigned WatermarkDelay = 1;

  logic           [NumContexts-1:0][OccupancyWidth-1:0] ring_size;
  srr_slot_t      [NumContexts-1:0]                     position_mask;
  srr_slot_t      [NumContexts-1:0]                     pending_allocations;
  logic           [NumContexts-1:0]                     ring_active;
  logic           [NumContexts-1:0]                     open_left;
  logic           [NumContexts-1:0]                     discard_owed_q;
  logic                                                 open_duplicate;
  logic           [   NumBanks-1:0]                     bank_grant_count_ok;
  // Only the flags of the repaired entry are checked
  // verilator lint_off UNUSEDSIGNAL
  srr_tag_t                                             repair_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                 repair_allocation_lost_q;
  logic                                                 repair_ring;
  logic                                                 repair_entry_kept;
  logic                                                 repair_landed_q;
  // Only the flags and fields of the landing entry are checked
  // verilator lint_off UNUSEDSIGNAL
  srr_tag_t                                             landing_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                 landing_over_error;
  logic                                                 rewrite_owed_q;
  logic                                                 rewrite_ring_q;
  srr_word_addr_t                                       rewrite_word_addr_q;
  logic           [            4:0]                     rewrite_age_q;
  logic           [NumContexts-1:0]                     open_tag_report;

  // Size each ring for the mode
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    assign ring_size[ring] = (mode_q == MODE_SPLIT) ? OccupancyWidth'(JournalDepth / NumBanks) :
        OccupancyWidth'(JournalDepth);
    assign position_mask[ring] = SlotWidth'(ring_size[ring] - 1'b1);
    assign ring_active[ring] = (mode_q == MODE_SPLIT) || (ring == 0);
    assign pending_allocations[ring] =
        (ring_allocate_position[ring] - journal_rings_o[ring].tail) & position_mask[ring];
  end

  // Check the tag code of one entry
  function automatic logic tag_code_holds(input srr_word_addr_t word_addr, input srr_strb_t mask,
                                          input logic device,
                                          input logic [TagCheckWidth-1:0] check);
    logic [TagCheckWidth-1:0] encoded;
    for (int row = 0; row < int'(TagCheckWidth); row++) begin
      encoded[row] = ^({word_addr, mask, device} & srr_hsiao_pkg::HsiaoTagRows[row]);
    end
    return encoded == check;
  endfunction

  // Find open entries and duplicate open words. An open entry whose tag fails its code is left
  // out, since an upset after a store's decision can flip it onto the store's word, and the
  // rollback then discards both entries.
  always_comb begin
    open_left = '0;
    open_duplicate = 1'b0;
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      logic ring;
      ring = (mode_q == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
      if (journal_tags_o[slot].written && !journal_tags_o[slot].validated) begin
        open_left[ring] = 1'b1;
        if ((ring == write_ring) && (SlotWidth'(slot) != write_slot) &&
            (journal_tags_o[slot].word_addr == write_word_addr) &&
            tag_code_holds(
                journal_tags_o[slot].word_addr,
                journal_tags_o[slot].mask,
                journal_tags_o[slot].device,
                journal_tags_o[slot].check
            )) begin
          open_duplicate = 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_count
    assign bank_grant_count_ok[bank] = $onehot0(
        {
          journal_forward_read_grant_o[bank],
          journal_drain_read_grant_o[bank],
          bank_insert_read_grant[bank],
          bank_insert_write_grant[bank]
        }
    );
  end

  // Intake handshake
  a_ready_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(journal_port_req_ready_o));

  a_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (journal_port_req_ready_o & ~port_journal_req_valid_i) == '0);

  a_store_table_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_keep && intake_store |-> !inflight_full);

  // The in-flight table loads a request into its free entry before the accept is known, so a
  // store may read its base there only while the base entry is valid
  a_base_entry_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    match_base_wait |-> inflight_valid[match_base_entry]);

  // Lookup handshake holds until forwarding takes the load; a tag repair may pause it. The open
  // slot and mask follow the live tags, as the match vector's other classes do in forwarding, and
  // the forwarding checker compares them with the tags.
  logic unused_lookup_open;
  assign unused_lookup_open = ^{journal_forward_lookup_o.open_slot,
                                journal_forward_lookup_o.open_mask};

  a_lookup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    journal_forward_lookup_valid_o && !forward_journal_lookup_ready_i &&
    !seq_journal_discard_i[match_ring]
    |=> (journal_forward_lookup_valid_o || tags_unsettled[match_ring]) && $stable(
      journal_forward_lookup_o.core
  ) && $stable(
      journal_forward_lookup_o.device
  ) && $stable(
      journal_forward_lookup_o.word_addr
  ) && $stable(
      journal_forward_lookup_o.lanes
  ) && $stable(
      journal_forward_lookup_o.inflight_lanes
  ) && $stable(
      journal_forward_lookup_o.inflight_data
  ) && $stable(
      journal_forward_lookup_match_o
  ));

  a_lookup_is_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    journal_forward_lookup_valid_o |-> match_valid);

  // Bank reads and grants
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_grant_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_grant_count_ok[bank]);

    a_forward_slot_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward_journal_read_valid_i[bank] |->
        forward_journal_read_slot_i[bank][0] == 1'(bank) &&
        int'(forward_journal_read_slot_i[bank]) < int'(JournalDepth));

    a_drain_slot_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_journal_read_valid_i[bank] |->
        drain_journal_read_slot_i[bank][0] == 1'(bank) &&
        int'(drain_journal_read_slot_i[bank]) < int'(JournalDepth));

    a_forward_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_forward_read_grant_o[bank] |-> forward_journal_read_valid_i[bank]);

    a_drain_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_drain_read_grant_o[bank] |-> drain_journal_read_valid_i[bank]);

    a_forward_data_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_forward_read_grant_o[bank] |-> ##2 journal_forward_read_data_valid_o[bank]);

    a_forward_data_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_forward_read_data_valid_o[bank] |-> $past(
        journal_forward_read_grant_o[bank], 2
    ));

    a_drain_data_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_drain_read_grant_o[bank] |-> ##2 journal_drain_read_data_valid_o[bank]);

    a_drain_data_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_drain_read_data_valid_o[bank] |-> $past(
        journal_drain_read_grant_o[bank], 2
    ));
  end

  // Ring pointers, counts and reservations
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring_checks
    a_pointers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (journal_rings_o[ring].head & ~position_mask[ring]) == '0 &&
      (journal_rings_o[ring].start & ~position_mask[ring]) == '0 &&
      (journal_rings_o[ring].tail & ~position_mask[ring]) == '0 &&
      journal_rings_o[ring].count <= ring_size[ring] &&
      journal_rings_o[ring].validated_count <= journal_rings_o[ring].count);

    a_inactive_ring_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ring_active[ring] |-> journal_rings_o[ring].count == '0 && ring_claimed[ring] == '0);

    a_claims_cover_entries :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_claimed[ring] >= journal_rings_o[ring].count + OccupancyWidth'(pending_allocations[ring])
      && ring_claimed[ring] <= ring_size[ring]);

    a_coalesce_has_claim :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      match_store_go && decide_coalesce && (match_ring == 1'(ring)) |-> ring_claimed[ring] != '0);

    a_free_validated_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_journal_free_valid_i[ring] |->
        drain_journal_free_count_i[ring] inside {[3'd1 : 3'(DrainBurstMax)]} &&
        OccupancyWidth'(drain_journal_free_count_i[ring]) <=
        journal_rings_o[ring].validated_count);

    a_validate_discard_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(seq_journal_validate_i[ring] && seq_journal_discard_i[ring]) &&
      !(ring_validate[ring] && ring_discard[ring]));

    a_validate_no_decision_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_journal_validate_i[ring] |-> journal_seq_insert_idle_o[ring] &&
        !(intake_keep && intake_store && intake_ring == 1'(ring)));

    a_validate_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_validate[ring] |-> !inflight_ring_busy[ring] &&
        ring_allocate_position[ring] == journal_rings_o[ring].tail);

    // The close waits only for stores already in the table, and no new store joins them
    a_close_waits_for_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni) validate_pending_q[ring] |-> $past(
        inflight_ring_busy[ring]
    ));

    a_close_holds_stores :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      validate_pending_q[ring] && inflight_ring_busy[ring] |->
        !(intake_keep && intake_store && intake_ring == 1'(ring)));

    a_validate_closes_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_validate[ring] |=> !open_left[ring]);

    a_discard_clears_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_discard[ring] |=> !open_left[ring]);

    // Track a discard held back by a waiting close
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        discard_owed_q[ring] <= 1'b0;
      end else begin
        discard_owed_q[ring] <= (seq_journal_discard_i[ring] || discard_owed_q[ring]) &&
            !ring_discard[ring];
      end
    end

    // A discard waits only for the close and returns the claims of its dropped stores
    a_discard_not_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_journal_discard_i[ring] || discard_owed_q[ring]) && !validate_pending_q[ring] |->
        ring_discard[ring]);

    a_discard_returns_claims :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_discard[ring] && !mode_change |=>
        ring_claimed[ring] == journal_rings_o[ring].validated_count);

    // A full ring with an open epoch asks for a VP at any WATERMARK, so the drain can make room
    a_watermark_full_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_active[ring] && journal_rings_o[ring].count == ring_size[ring] &&
        journal_rings_o[ring].validated_count != journal_rings_o[ring].count |->
        ##[0:WatermarkDelay] journal_seq_watermark_o[ring]);
  end

  // The mode changes only with both rings empty, since the pointers restart at zero
  a_mode_change_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mode_change |-> journal_rings_o[0].count == '0 && journal_rings_o[1].count == '0 &&
      ring_claimed[0] == '0 && ring_claimed[1] == '0 && inflight_ring_busy == '0);

  // Allocation takes a free slot that forwarding does not hold
  a_allocate_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    match_store_go && decide_allocate |->
      !journal_tags_o[allocate_slot[SlotBits-1:0]].written &&
      !forward_journal_slot_hold_i[allocate_slot[SlotBits-1:0]]);

  a_land_at_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_land && write_allocate && !ring_discard[write_ring] |->
      !journal_tags_o[write_slot[SlotBits-1:0]].written &&
      !forward_journal_slot_hold_i[write_slot[SlotBits-1:0]] &&
      write_slot == srr_ring_slot(
      mode_q, write_ring, journal_rings_o[write_ring].tail
  ));

  // Compare the word address of a coalesce target only while its tag code holds. An upset of
  // the open tag after the store decided is reported and rolls the epoch back, and the landing
  // writes the fields again.
  // verilator lint_off UNUSEDSIGNAL
  srr_tag_t coalesce_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic [TagCheckWidth-1:0] coalesce_tag_check;

  assign coalesce_tag = journal_tags_o[write_slot[SlotBits-1:0]];

  srr_hsiao_enc #(
      .InfoWidth (TagInfoWidth),
      .CheckWidth(TagCheckWidth)
  ) u_coalesce_tag_enc (
      .info_i ({coalesce_tag.word_addr, coalesce_tag.mask, coalesce_tag.device}),
      .check_o(coalesce_tag_check)
  );

  a_coalesce_into_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_land && !write_allocate && !ring_discard[write_ring] |->
      coalesce_tag.written && !coalesce_tag.validated &&
      (coalesce_tag.word_addr == write_word_addr || coalesce_tag_check != coalesce_tag.check));

  // Tag repair: requests wait, frees wait, and the write goes to the allocation it started on
  for (genvar core = 0; core < NumCores; core++) begin : g_repair_intake
    a_intake_waits_for_repair :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_port_req_ready_o[core] |-> !tags_unsettled[core_ring[core]]);
  end

  a_lookup_waits_for_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    journal_forward_lookup_valid_o |-> !tags_unsettled[match_ring]);

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_repair_free
    a_repair_holds_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      repair_busy[ring] && !repair_failed[ring] |-> !drain_journal_free_valid_i[ring]);
  end

  // A repaired entry is validated, or it belongs to the epoch whose close is pending
  assign repair_tag = journal_tags_o[repair_slot[SlotBits-1:0]];
  assign repair_ring = (mode_q == MODE_SPLIT) ? repair_slot[0] : 1'b0;
  assign repair_entry_kept = repair_tag.written &&
      (repair_tag.validated || validate_pending_q[repair_ring]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_allocation_lost_q <= 1'b0;
    end else if (repair_busy == '0) begin
      repair_allocation_lost_q <= 1'b0;
    end else if (!repair_entry_kept ||
                 (write_land && write_allocate && write_slot == repair_slot)) begin
      repair_allocation_lost_q <= 1'b1;
    end
  end

  a_repair_keeps_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (repair_busy & ~repair_failed) != '0 |-> repair_entry_kept);

  a_repair_writes_own_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    repair_write_valid |-> repair_write_slot == repair_slot && !repair_allocation_lost_q &&
      repair_entry_kept && !write_land);

  // A closing store that lands in the entry after the repair read keeps its own fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_landed_q <= 1'b0;
    end else if (repair_busy == '0) begin
      repair_landed_q <= 1'b0;
    end else if (write_land && write_slot == repair_slot) begin
      repair_landed_q <= 1'b1;
    end
  end

  a_repair_keeps_landed_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_write_valid |-> !repair_landed_q);

  // No tag error is reported as open data while its ring closes
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_close_report
    a_no_open_tag_report_in_close :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      journal_seq_error_o[ring].valid && journal_seq_error_o[ring].cause == ERR_TAG_PARITY &&
        !journal_seq_error_o[ring].validated |->
        !$past(
        validate_pending_q[ring]
    ));
  end

  // Every store that lands over a failing tag of validated data leads to a corrected report of
  // that entry, from the repair or from the landing itself, unless a repair has failed. One such
  // landing is followed at a time.
  assign landing_tag = journal_tags_o[write_slot[SlotBits-1:0]];
  assign landing_over_error = write_land && !ring_discard[write_ring] && landing_tag.written &&
      (landing_tag.validated || validate_pending_q[write_ring]) &&
      !tag_code_holds(
      landing_tag.word_addr, landing_tag.mask, landing_tag.device, landing_tag.check
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_owed_q <= 1'b0;
      rewrite_ring_q <= 1'b0;
      rewrite_word_addr_q <= '0;
      rewrite_age_q <= '0;
    end else if (landing_over_error && !rewrite_owed_q) begin
      rewrite_owed_q <= 1'b1;
      rewrite_ring_q <= write_ring;
      rewrite_word_addr_q <= write_word_addr;
      rewrite_age_q <= '0;
    end else if (rewrite_owed_q && journal_seq_error_o[rewrite_ring_q].valid &&
                 journal_seq_error_o[rewrite_ring_q].cause == ERR_TAG_PARITY &&
                 journal_seq_error_o[rewrite_ring_q].validated &&
                 journal_seq_error_o[rewrite_ring_q].addr == {rewrite_word_addr_q, 2'b00}) begin
      rewrite_owed_q <= 1'b0;
    end else if (rewrite_owed_q && rewrite_age_q != '1) begin
      rewrite_age_q <= rewrite_age_q + 1'b1;
    end
  end

  a_rewrite_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rewrite_owed_q && repair_failed == '0 |-> rewrite_age_q != '1);

  // A discard ends the open tag report of its ring one cycle after it is asked for, also when it
  // waits for a close, so one upset of an open entry is never reported after the abort
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_open_report_end
    assign open_tag_report[ring] = journal_seq_error_o[ring].valid &&
        journal_seq_error_o[ring].cause == ERR_TAG_PARITY && !journal_seq_error_o[ring].validated;

    a_open_tag_report_ends :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_journal_discard_i[ring] && !mode_change |-> ##2 !open_tag_report[ring]);

    a_no_open_tag_report_behind_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_owed_q[ring] |-> !open_tag_report[ring]);
  end

  // At most one open entry per word address in a ring
  a_one_open_per_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_land && write_allocate && !ring_discard[write_ring] |-> !open_duplicate);

endmodule
