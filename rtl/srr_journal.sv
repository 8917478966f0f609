// Store journal

module srr_journal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  srr_config_t                                 cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              [      NumCores-1:0]      port_journal_req_valid_i,
    input  srr_mem_req_t      [      NumCores-1:0]      port_journal_req_i,
    output logic              [      NumCores-1:0]      journal_port_req_ready_o,
    output logic              [      NumCores-1:0]      journal_port_store_space_o,
    input  logic              [      NumCores-1:0]      port_journal_store_reserve_i,
    output logic                                        journal_forward_lookup_valid_o,
    output srr_load_lookup_t                            journal_forward_lookup_o,
    output logic              [  JournalDepth-1:0]      journal_forward_lookup_match_o,
    output logic              [      NumBanks-1:0]      journal_forward_closing_o,
    input  logic                                        forward_journal_lookup_ready_i,
    input  logic              [      NumBanks-1:0]      forward_journal_read_valid_i,
    input  srr_slot_t         [      NumBanks-1:0]      forward_journal_read_slot_i,
    output logic              [      NumBanks-1:0]      journal_forward_read_grant_o,
    output logic              [      NumBanks-1:0]      journal_forward_read_data_valid_o,
    output srr_journal_code_t [      NumBanks-1:0]      journal_forward_read_code_o,
    input  logic              [  JournalDepth-1:0]      forward_journal_slot_hold_i,
    input  logic              [      NumBanks-1:0]      drain_journal_read_valid_i,
    input  srr_slot_t         [      NumBanks-1:0]      drain_journal_read_slot_i,
    output logic              [      NumBanks-1:0]      journal_drain_read_grant_o,
    output logic              [      NumBanks-1:0]      journal_drain_read_data_valid_o,
    output srr_journal_code_t [      NumBanks-1:0]      journal_drain_read_code_o,
    input  logic              [   NumContexts-1:0]      drain_journal_free_valid_i,
    input  logic              [   NumContexts-1:0][2:0] drain_journal_free_count_i,
    output logic              [   NumContexts-1:0]      journal_drain_free_hold_o,
    output srr_tag_t          [  JournalDepth-1:0]      journal_tags_o,
    output srr_ring_t         [   NumContexts-1:0]      journal_rings_o,
    input  logic              [   NumContexts-1:0]      seq_journal_validate_i,
    input  logic              [   NumContexts-1:0]      seq_journal_discard_i,
    output logic              [   NumContexts-1:0]      journal_seq_insert_idle_o,
    output logic              [   NumContexts-1:0]      journal_seq_decode_busy_o,
    output logic              [   NumContexts-1:0]      journal_seq_watermark_o,
    output logic              [   NumContexts-1:0]      journal_seq_empty_o,
    output srr_error_t        [   NumContexts-1:0]      journal_seq_error_o,
    input  srr_st_journal_t                             apb_journal_selftest_i,
    output srr_st_verdict_t                             journal_apb_selftest_merge_o,
    output srr_st_verdict_t                             journal_apb_selftest_repair_o,
    input  logic                                        apb_journal_tag_start_i,
    output srr_tag_status_t                             journal_apb_tag_status_o,
    output logic              [OccupancyWidth-1:0]      journal_apb_occupancy_o
);

  localparam int unsigned Rows = JournalDepth / NumBanks;

  srr_mode_e                                                        mode_q;
  logic                                                             mode_change;

  // Intake
  logic                [         NumCores-1:0]                      core_ring;
  logic                [         NumCores-1:0]                      eligible;
  logic                [         NumCores-1:0]                      pick;
  logic                                                             pick_core;
  logic                                                             round_robin_q;
  logic                                                             intake_accept;
  logic                                                             intake_keep;
  srr_mem_req_t                                                     intake_req;
  logic                                                             intake_ring;
  logic                [      NumContexts-1:0]                      intake_hold;

  // Epoch close
  logic                [      NumContexts-1:0]                      validate_request;
  logic                [      NumContexts-1:0]                      validate_pending_q;
  logic                [      NumContexts-1:0]                      discard_pending_q;
  logic                [      NumContexts-1:0]                      ring_validate;
  logic                [      NumContexts-1:0]                      ring_discard;
  logic                [         NumBanks-1:0]                      bank_closing;

  // Match stage
  srr_match_stage_t                                                 match_q;
  logic                [     JournalDepth-1:0]                      match_vector_q;
  logic                [     JournalDepth-1:0]                      compare_match;
  logic                                                             match_accept;
  logic                                                             match_drop;
  logic                                                             match_load_move;
  logic                                                             match_store_move;
  logic                                                             match_store_go;

  // In-flight table
  logic                                                             inflight_store_hit;
  srr_inflight_index_t                                              inflight_store_index;
  logic                                                             inflight_store_final;
  srr_slot_t                                                        inflight_store_slot;
  srr_word_t                                                        inflight_store_data;
  srr_strb_t                                                        inflight_store_mask;
  srr_strb_t                                                        inflight_load_lanes;
  srr_word_t                                                        inflight_load_data;
  srr_inflight_index_t                                              inflight_allocate_index;
  logic                                                             inflight_full;
  logic                                                             inflight_read_final;
  srr_slot_t                                                        inflight_read_slot;
  srr_word_t                                                        inflight_read_data;
  srr_strb_t                                                        inflight_read_mask;
  logic                [      NumContexts-1:0]                      inflight_ring_busy;

  // Store decision
  srr_slot_t                                                        open_slot;
  srr_strb_t                                                        open_mask;
  logic                                                             decide_allocate;
  logic                                                             decide_read;
  logic                                                             decision_ready;
  srr_word_t                                                        decide_data;
  srr_strb_t                                                        decide_mask;
  srr_slot_t                                                        decide_slot;
  logic                [     JournalDepth-1:0]                      newer_open_set;

  // Insert stages
  logic                                                             select_accept;
  srr_slot_t                                                        insert_read_slot;
  logic                                                             write_load;
  srr_insert_stage_t                                                write_next;
  logic                                                             merge_finalize;
  srr_inflight_index_t                                              merge_finalize_index;
  srr_word_t                                                        merge_finalize_data;
  srr_strb_t                                                        merge_finalize_mask;
  logic                [      NumContexts-1:0]                      insert_decode_busy;
  srr_error_t          [      NumContexts-1:0]                      merge_error;

  // Write stage. It carries no read flag or strobes forward.
  // verilator lint_off UNUSEDSIGNAL
  srr_insert_stage_t                                                write_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                             write_drop;
  logic                                                             write_grant;
  logic                                                             write_accept;
  logic                                                             write_land;
  logic                [JournalCheckWidth-1:0]                      write_check;
  logic                [  JournalRamWidth-1:0]                      write_data;

  // Banks
  logic                [         NumBanks-1:0]                      bank_insert_read_valid;
  logic                [         NumBanks-1:0]                      bank_insert_read_grant;
  logic                [         NumBanks-1:0]                      bank_insert_write_valid;
  logic                [         NumBanks-1:0]                      bank_insert_write_grant;
  logic                [         NumBanks-1:0][JournalRamWidth-1:0] bank_rdata;
  srr_journal_code_t   [         NumBanks-1:0]                      bank_read_code;
  srr_tag_t            [         NumBanks-1:0][           Rows-1:0] bank_tags;

  // Rings and tags
  srr_tag_t            [     JournalDepth-1:0]                      tags;
  srr_ring_t           [      NumContexts-1:0]                      rings;
  srr_slot_t           [      NumContexts-1:0]                      ring_allocate_position;
  logic                [      NumContexts-1:0][ OccupancyWidth-1:0] ring_claimed;
  logic                [      NumContexts-1:0]                      ring_space;
  logic                [      NumContexts-1:0]                      ring_watermark;
  logic                [      NumContexts-1:0]                      ring_pointer_error;
  logic                [      NumContexts-1:0][                1:0] ring_reserve_count;
  logic                [      NumContexts-1:0]                      ring_allocate;
  logic                [      NumContexts-1:0]                      ring_coalesce;
  logic                [      NumContexts-1:0]                      ring_coalesce_q;
  logic                [      NumContexts-1:0]                      ring_land;
  logic                [   OccupancyWidth-1:0]                      watermark_threshold;
  logic                [      NumContexts-1:0]                      tag_check_open_error;
  logic                [      NumContexts-1:0]                      tag_check_error;
  logic                [      NumContexts-1:0]                      tag_check_validated_error;
  srr_word_addr_t      [      NumContexts-1:0]                      tag_check_word_addr;
  logic                [      NumContexts-1:0]                      state_error;

  // Tag repair
  logic                [     JournalDepth-1:0]                      repair_candidate;
  logic                [         NumBanks-1:0]                      repair_read_valid;
  srr_slot_t                                                        repair_read_slot;
  logic                [         NumBanks-1:0]                      repair_read_grant;
  logic                                                             repair_write_valid;
  srr_slot_t                                                        repair_write_slot;
  srr_word_addr_t                                                   repair_write_word_addr;
  srr_strb_t                                                        repair_write_mask;
  logic                                                             repair_write_device;
  logic                [      NumContexts-1:0]                      repair_busy;
  logic                [      NumContexts-1:0]                      repair_failed;
  logic                                                             repair_report_valid;
  logic                                                             repair_report_ring;
  srr_error_t                                                       repair_report;
  logic                                                             repair_report_taken;
  logic                                                             repair_land_hold;
  logic                [      NumContexts-1:0]                      tags_unsettled;
  logic                                                             lookup_hold;

  // Errors
  srr_error_t          [      NumContexts-1:0]                      error_q;

  // Tag checker self-test
  logic                                                             tag_selftest_busy;
  logic                                                             tag_selftest_write;
  logic                                                             tag_selftest_clear;
  srr_slot_t                                                        tag_selftest_slot;
  srr_word_addr_t                                                   tag_selftest_word_addr;
  srr_strb_t                                                        tag_selftest_mask;
  logic                                                             tag_selftest_device;
  logic                [    TagCheckWidth-1:0]                      tag_selftest_check_flip;
  logic                                                             tags_land_valid;
  logic                                                             tags_land_allocate;
  srr_slot_t                                                        tags_land_slot;
  srr_word_addr_t                                                   tags_land_word_addr;
  srr_strb_t                                                        tags_land_mask;
  logic                                                             tags_land_device;

  // Follow the mode. The rings restart at position zero after a change, which the drain
  // handshake makes only with the journal empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_LOCKSTEP;
    end else begin
      mode_q <= cfg_i.mode;
    end
  end

  assign mode_change = cfg_i.mode != mode_q;

  // Map each core onto its ring
  for (genvar core = 0; core < NumCores; core++) begin : g_core_ring
    assign core_ring[core] = (mode_q == MODE_SPLIT) ? 1'(core) : 1'b0;
  end

  // Close an epoch once the stores it holds in the insert pipeline have landed. The VP needs no
  // store of its context in the match stage or reading, so only stores that have made their
  // decision are left, and stores of the next epoch wait at the intake until the close.
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_close
    assign validate_request[ring] = seq_journal_validate_i[ring] || validate_pending_q[ring];
    assign ring_validate[ring] = validate_request[ring] && !inflight_ring_busy[ring];
    assign intake_hold[ring] = validate_pending_q[ring] && inflight_ring_busy[ring];

    // Apply a discard that meets a waiting close in the cycle after the close. Its epoch then
    // has no entry left, but the claims of its stores dropped at the port must still return.
    assign ring_discard[ring] = (seq_journal_discard_i[ring] || discard_pending_q[ring]) &&
        !validate_pending_q[ring];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        validate_pending_q[ring] <= 1'b0;
        discard_pending_q[ring]  <= 1'b0;
      end else begin
        validate_pending_q[ring] <= validate_request[ring] && inflight_ring_busy[ring];
        discard_pending_q[ring]  <= (seq_journal_discard_i[ring] || discard_pending_q[ring]) &&
            validate_pending_q[ring];
      end
    end
  end

  // Give every bank the closing bit of the ring that owns it
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_closing
    assign bank_closing[bank] = (mode_q == MODE_SPLIT) ? validate_pending_q[bank] :
        validate_pending_q[0];
  end

  // Pick one request per cycle in round robin. A ring whose validated tags wait for a repair
  // takes no request, because the address compare would run against a flipped tag.
  for (genvar core = 0; core < NumCores; core++) begin : g_eligible
    assign eligible[core] = port_journal_req_valid_i[core] &&
        (!port_journal_req_i[core].write || (!inflight_full && !intake_hold[core_ring[core]])) &&
        !tags_unsettled[core_ring[core]];
  end

  always_comb begin
    pick = '0;
    if (eligible[round_robin_q]) begin
      pick[round_robin_q] = 1'b1;
    end else if (eligible[!round_robin_q]) begin
      pick[!round_robin_q] = 1'b1;
    end
  end

  assign pick_core = pick[1];
  assign intake_req = port_journal_req_i[pick_core];
  assign intake_ring = core_ring[pick_core];
  assign intake_accept = (|pick) && match_accept;
  assign intake_keep = intake_accept && !seq_journal_discard_i[intake_ring];
  assign journal_port_req_ready_o = pick & {NumCores{match_accept}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_robin_q <= 1'b0;
    end else if (intake_accept) begin
      round_robin_q <= !pick_core;
    end
  end

  // Give the self-test the tag errors of entries outside the open epoch. No epoch closes while
  // a run is busy, so these are the errors of validated entries.
  assign tag_check_validated_error = tag_check_error & ~tag_check_open_error;

  // Test the tag checkers through the tag write path while the journal is empty
  srr_tag_selftest #(
      .JournalDepth(JournalDepth)
  ) u_tag_selftest (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (apb_journal_tag_start_i),
      .busy_o                (tag_selftest_busy),
      .tags_write_o          (tag_selftest_write),
      .tags_clear_o          (tag_selftest_clear),
      .tags_slot_o           (tag_selftest_slot),
      .tags_word_addr_o      (tag_selftest_word_addr),
      .tags_mask_o           (tag_selftest_mask),
      .tags_device_o         (tag_selftest_device),
      .tags_check_flip_o     (tag_selftest_check_flip),
      .journal_error_i       (error_q),
      .tags_validated_error_i(tag_check_validated_error),
      .status_o              (journal_apb_tag_status_o)
  );

  assign tags_land_valid = write_land || tag_selftest_write;
  assign tags_land_allocate = write_q.allocate || tag_selftest_write;
  assign tags_land_slot = tag_selftest_write ? tag_selftest_slot : write_q.slot;
  assign tags_land_word_addr = tag_selftest_write ? tag_selftest_word_addr : write_q.info.word_addr;
  assign tags_land_mask = tag_selftest_write ? tag_selftest_mask : write_q.info.mask;
  assign tags_land_device = tag_selftest_write ? tag_selftest_device : write_q.info.device;

  // Compare against the tags and the in-flight stores
  srr_journal_tags #(
      .JournalDepth(JournalDepth)
  ) u_tags (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .mode_i                 (mode_q),
      .clear_i                (mode_change || tag_selftest_clear),
      .compare_word_addr_i    (intake_req.word_addr),
      .compare_ring_i         (intake_ring),
      .compare_match_o        (compare_match),
      .land_valid_i           (tags_land_valid),
      .land_allocate_i        (tags_land_allocate),
      .land_slot_i            (tags_land_slot),
      .land_word_addr_i       (tags_land_word_addr),
      .land_mask_i            (tags_land_mask),
      .land_device_i          (tags_land_device),
      .land_check_flip_i      (tag_selftest_check_flip),
      .repair_valid_i         (repair_write_valid),
      .repair_slot_i          (repair_write_slot),
      .repair_word_addr_i     (repair_write_word_addr),
      .repair_mask_i          (repair_write_mask),
      .repair_device_i        (repair_write_device),
      .newer_open_set_i       (newer_open_set),
      .validate_i             (ring_validate),
      .bank_closing_i         (bank_closing),
      .discard_i              (ring_discard),
      .free_valid_i           (drain_journal_free_valid_i),
      .free_count_i           (drain_journal_free_count_i),
      .rings_i                (rings),
      .tags_o                 (tags),
      .check_open_error_o     (tag_check_open_error),
      .check_any_entry_error_o(tag_check_error),
      .check_word_addr_o      (tag_check_word_addr),
      .repair_candidate_o     (repair_candidate),
      .state_error_o          (state_error)
  );

  srr_journal_inflight #(
      .Depth(InflightDepth)
  ) u_inflight (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .compare_word_addr_i (intake_req.word_addr),
      .compare_ring_i      (intake_ring),
      .compare_device_i    (intake_req.device),
      .store_hit_o         (inflight_store_hit),
      .store_index_o       (inflight_store_index),
      .store_final_o       (inflight_store_final),
      .store_slot_o        (inflight_store_slot),
      .store_data_o        (inflight_store_data),
      .store_mask_o        (inflight_store_mask),
      .load_lanes_o        (inflight_load_lanes),
      .load_data_o         (inflight_load_data),
      .allocate_i          (intake_keep && intake_req.write),
      .allocate_ring_i     (intake_ring),
      .allocate_device_i   (intake_req.device),
      .allocate_word_addr_i(intake_req.word_addr),
      .allocate_strb_i     (intake_req.strb),
      .allocate_data_i     (intake_req.data),
      .allocate_index_o    (inflight_allocate_index),
      .full_o              (inflight_full),
      .decide_i            (match_store_go),
      .decide_index_i      (match_q.entry),
      .decide_slot_i       (decide_slot),
      .decide_final_i      (!decide_read),
      .decide_data_i       (decide_data),
      .decide_mask_i       (decide_mask),
      .finalize_i          (merge_finalize),
      .finalize_index_i    (merge_finalize_index),
      .finalize_data_i     (merge_finalize_data),
      .finalize_mask_i     (merge_finalize_mask),
      .release_i           (write_land),
      .release_index_i     (write_q.entry),
      .discard_i           (ring_discard),
      .read_index_i        (match_q.base_entry),
      .read_final_o        (inflight_read_final),
      .read_slot_o         (inflight_read_slot),
      .read_data_o         (inflight_read_data),
      .read_mask_o         (inflight_read_mask),
      .ring_busy_o         (inflight_ring_busy)
  );

  // Load the match stage. A load waits here while its ring has a tag to repair, since
  // forwarding selects its lanes from the live tags.
  assign lookup_hold = tags_unsettled[match_q.ring];
  assign match_drop = match_q.valid && seq_journal_discard_i[match_q.ring];
  assign match_load_move = match_q.valid && !match_q.write && !lookup_hold &&
      forward_journal_lookup_ready_i;
  assign match_store_move = match_q.valid && match_q.write && decision_ready && select_accept;
  assign match_store_go = match_store_move && !match_drop;
  assign match_accept = !match_q.valid || match_load_move || match_store_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      match_vector_q <= '0;
    end else if (intake_keep) begin
      match_q.valid <= 1'b1;
      match_q.write <= intake_req.write;
      match_q.device <= intake_req.device;
      match_q.core <= pick_core;
      match_q.ring <= intake_ring;
      match_q.word_addr <= intake_req.word_addr;
      match_q.data <= intake_req.data;
      match_q.strb <= intake_req.strb;
      match_q.entry <= inflight_allocate_index;
      match_q.base_hit <= intake_req.write && inflight_store_hit;
      match_q.base_final <= inflight_store_final;
      match_q.base_entry <= inflight_store_index;
      match_q.base_slot <= inflight_store_slot;
      match_q.base_data <= intake_req.write ? inflight_store_data : inflight_load_data;
      match_q.base_mask <= intake_req.write ? inflight_store_mask : inflight_load_lanes;
      match_vector_q <= compare_match;
    end else if (match_load_move || match_store_move || match_drop) begin
      match_q.valid <= 1'b0;
    end else if (match_q.valid && match_q.base_hit && !match_q.base_final &&
                 inflight_read_final) begin
      // Keep the base once final, since its entry may land before this store moves on
      match_q.base_final <= 1'b1;
      match_q.base_slot  <= inflight_read_slot;
      match_q.base_data  <= inflight_read_data;
      match_q.base_mask  <= inflight_read_mask;
    end
  end

  // Hand loads to forwarding
  assign journal_forward_lookup_valid_o = match_q.valid && !match_q.write && !lookup_hold;
  assign journal_forward_lookup_o = '{
          core: match_q.core,
          device: match_q.device,
          word_addr: match_q.word_addr,
          lanes: match_q.strb,
          inflight_lanes: match_q.base_mask,
          inflight_data: match_q.base_data,
          open_slot: open_slot,
          open_mask: open_mask
      };
  assign journal_forward_lookup_match_o = match_vector_q;

  // Let forwarding class reads granted in the close as validated
  assign journal_forward_closing_o = bank_closing;

  // Decide each store and run the select, read and merge stages
  srr_journal_insert #(
      .JournalDepth(JournalDepth)
  ) u_insert (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .mode_i               (mode_q),
      .match_i              (match_q),
      .match_vector_i       (match_vector_q),
      .match_go_i           (match_store_go),
      .tags_i               (tags),
      .inflight_read_final_i(inflight_read_final),
      .inflight_read_slot_i (inflight_read_slot),
      .inflight_read_data_i (inflight_read_data),
      .inflight_read_mask_i (inflight_read_mask),
      .allocate_position_i  (ring_allocate_position),
      .slot_hold_i          (forward_journal_slot_hold_i),
      .open_slot_o          (open_slot),
      .open_mask_o          (open_mask),
      .decision_ready_o     (decision_ready),
      .decide_allocate_o    (decide_allocate),
      .decide_read_o        (decide_read),
      .decide_slot_o        (decide_slot),
      .decide_data_o        (decide_data),
      .decide_mask_o        (decide_mask),
      .newer_open_set_o     (newer_open_set),
      .select_accept_o      (select_accept),
      .discard_i            (ring_discard),
      .read_valid_o         (bank_insert_read_valid),
      .read_slot_o          (insert_read_slot),
      .read_grant_i         (bank_insert_read_grant),
      .ram_rdata_i          (bank_rdata),
      .write_accept_i       (write_accept),
      .write_load_o         (write_load),
      .write_next_o         (write_next),
      .finalize_o           (merge_finalize),
      .finalize_index_o     (merge_finalize_index),
      .finalize_data_o      (merge_finalize_data),
      .finalize_mask_o      (merge_finalize_mask),
      .decode_busy_o        (insert_decode_busy),
      .merge_error_o        (merge_error),
      .selftest_i           (apb_journal_selftest_i),
      .selftest_merge_o     (journal_apb_selftest_merge_o)
  );

  // Load the write stage from the merge or the select stage
  assign write_drop   = write_q.valid && ring_discard[write_q.ring];
  assign write_grant  = bank_insert_write_grant[write_q.slot[0]];
  assign write_land   = write_q.valid && write_grant;
  assign write_accept = !write_q.valid || write_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else if (write_load) begin
      write_q <= write_next;
    end else if (write_grant || write_drop) begin
      write_q.valid <= 1'b0;
    end
  end

  // Encode the word for the macro
  srr_hsiao_enc #(
      .InfoWidth (JournalInfoWidth),
      .CheckWidth(JournalCheckWidth)
  ) u_write_enc (
      .info_i (write_q.info),
      .check_o(write_check)
  );

  assign write_data = {write_q.info.data, write_check};

  // Connect the banks
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign bank_insert_write_valid[bank] = write_q.valid && (write_q.slot[0] == 1'(bank)) &&
        !repair_land_hold;

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign bank_tags[bank][row] = tags[row*NumBanks+bank];
    end

    srr_journal_bank #(
        .JournalDepth(JournalDepth)
    ) u_bank (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .forward_read_valid_i     (forward_journal_read_valid_i[bank]),
        .forward_read_slot_i      (forward_journal_read_slot_i[bank]),
        .forward_read_grant_o     (journal_forward_read_grant_o[bank]),
        .drain_read_valid_i       (drain_journal_read_valid_i[bank]),
        .drain_read_slot_i        (drain_journal_read_slot_i[bank]),
        .drain_read_grant_o       (journal_drain_read_grant_o[bank]),
        .insert_read_valid_i      (bank_insert_read_valid[bank]),
        .insert_read_slot_i       (insert_read_slot),
        .insert_read_grant_o      (bank_insert_read_grant[bank]),
        .insert_write_valid_i     (bank_insert_write_valid[bank]),
        .insert_write_slot_i      (write_q.slot),
        .insert_write_data_i      (write_data),
        .insert_write_grant_o     (bank_insert_write_grant[bank]),
        .repair_read_valid_i      (repair_read_valid[bank]),
        .repair_read_slot_i       (repair_read_slot),
        .repair_read_grant_o      (repair_read_grant[bank]),
        .tags_i                   (bank_tags[bank]),
        .selftest_enable_i        (apb_journal_selftest_i.enable),
        .selftest_code_i          (apb_journal_selftest_i.code),
        .forward_read_data_valid_o(journal_forward_read_data_valid_o[bank]),
        .drain_read_data_valid_o  (journal_drain_read_data_valid_o[bank]),
        .read_code_o              (bank_read_code[bank]),
        .ram_rdata_o              (bank_rdata[bank])
    );

    assign journal_forward_read_code_o[bank] = bank_read_code[bank];
    assign journal_drain_read_code_o[bank]   = bank_read_code[bank];
  end

  // Repair tags of validated entries
  srr_journal_repair #(
      .JournalDepth(JournalDepth)
  ) u_repair (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_q),
      .candidate_i       (repair_candidate),
      .tags_i            (tags),
      .read_valid_o      (repair_read_valid),
      .read_slot_o       (repair_read_slot),
      .read_grant_i      (repair_read_grant),
      .ram_rdata_i       (bank_rdata),
      .write_block_i     (write_land),
      .land_slot_i       (write_q.slot),
      .land_word_addr_i  (write_q.info.word_addr),
      .land_hold_o       (repair_land_hold),
      .write_valid_o     (repair_write_valid),
      .write_slot_o      (repair_write_slot),
      .write_word_addr_o (repair_write_word_addr),
      .write_mask_o      (repair_write_mask),
      .write_device_o    (repair_write_device),
      .busy_o            (repair_busy),
      .failed_o          (repair_failed),
      .report_valid_o    (repair_report_valid),
      .report_ring_o     (repair_report_ring),
      .report_o          (repair_report),
      .report_taken_i    (repair_report_taken),
      .selftest_i        (apb_journal_selftest_i),
      .selftest_verdict_o(journal_apb_selftest_repair_o)
  );

  // Hold requests from the cycle a tag fails its check until its repair ends or its rollback
  // discards it, and hold the drain's frees of the ring while the repair runs. The hold does not
  // wait for the class of the entry, which depends on the VP of the cycle.
  assign tags_unsettled = repair_busy | tag_check_error;

  // Release the frees once a repair has failed. The failed repair writes nothing and the context
  // escalates, while the drain must go on taking the B of every write that memory has accepted.
  assign journal_drain_free_hold_o = repair_busy & ~repair_failed;

  // Keep the ring pointers
  assign watermark_threshold = (mode_q == MODE_SPLIT) ? (cfg_i.watermark >> 1) : cfg_i.watermark;

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    always_comb begin
      ring_reserve_count[ring] = '0;
      for (int core = 0; core < int'(NumCores); core++) begin
        if (port_journal_store_reserve_i[core] && (core_ring[core] == 1'(ring))) begin
          ring_reserve_count[ring] += 2'd1;
        end
      end
    end

    assign ring_allocate[ring] = match_store_go && decide_allocate && (match_q.ring == 1'(ring));
    assign ring_coalesce[ring] = match_store_go && !decide_allocate && (match_q.ring == 1'(ring));

    // Return the claim of a coalesced store a cycle late, which keeps the select decision out
    // of the space count; the space output is only low for one extra cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_coalesce_q[ring] <= 1'b0;
      end else begin
        ring_coalesce_q[ring] <= ring_coalesce[ring];
      end
    end
    assign ring_land[ring] = write_land && write_q.allocate && (write_q.ring == 1'(ring));

    srr_journal_ring #(
        .JournalDepth(JournalDepth)
    ) u_ring (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .mode_i             (mode_q),
        .clear_i            (mode_change),
        .reserve_count_i    (ring_reserve_count[ring]),
        .allocate_i         (ring_allocate[ring]),
        .coalesce_i         (ring_coalesce_q[ring]),
        .land_i             (ring_land[ring]),
        .free_valid_i       (drain_journal_free_valid_i[ring]),
        .free_count_i       (drain_journal_free_count_i[ring]),
        .validate_i         (ring_validate[ring]),
        .discard_i          (ring_discard[ring]),
        .watermark_i        (watermark_threshold),
        .ring_o             (rings[ring]),
        .allocate_position_o(ring_allocate_position[ring]),
        .claimed_o          (ring_claimed[ring]),
        .space_o            (ring_space[ring]),
        .watermark_o        (ring_watermark[ring]),
        .pointer_error_o    (ring_pointer_error[ring])
    );
  end

  // Rank the errors and report the status of each context
  srr_journal_status u_status (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .state_error_i        (state_error),
      .pointer_error_i      (ring_pointer_error),
      .tag_selftest_busy_i  (tag_selftest_busy),
      .selftest_enable_i    (apb_journal_selftest_i.enable),
      .repair_report_valid_i(repair_report_valid),
      .repair_report_ring_i (repair_report_ring),
      .repair_report_i      (repair_report),
      .repair_report_taken_o(repair_report_taken),
      .merge_error_i        (merge_error),
      .tag_open_error_i     (tag_check_open_error),
      .tag_word_addr_i      (tag_check_word_addr),
      .rings_i              (rings),
      .claimed_i            (ring_claimed),
      .space_i              (ring_space),
      .watermark_i          (ring_watermark),
      .inflight_busy_i      (inflight_ring_busy),
      .validate_pending_i   (validate_pending_q),
      .insert_decode_busy_i (insert_decode_busy),
      .match_valid_i        (match_q.valid),
      .match_write_i        (match_q.write),
      .match_ring_i         (match_q.ring),
      .core_ring_i          (core_ring),
      .error_o              (error_q),
      .store_space_o        (journal_port_store_space_o),
      .insert_idle_o        (journal_seq_insert_idle_o),
      .decode_busy_o        (journal_seq_decode_busy_o),
      .watermark_o          (journal_seq_watermark_o),
      .empty_o              (journal_seq_empty_o),
      .seq_error_o          (journal_seq_error_o),
      .occupancy_o          (journal_apb_occupancy_o)
  );

  assign journal_tags_o  = tags;
  assign journal_rings_o = rings;

endmodule
