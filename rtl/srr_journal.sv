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
    output logic              [   NumContexts-1:0]      journal_forward_closing_o,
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

  localparam int unsigned IndexWidth = $clog2(InflightDepth);
  localparam int unsigned Rows = JournalDepth / NumBanks;
  localparam int unsigned SlotBits = $clog2(JournalDepth);

  typedef logic [IndexWidth-1:0] inflight_index_t;

  // Request held in the match stage. For a load the base fields carry the in-flight bytes, for a
  // store the contents of the newest in-flight store to the same word.
  typedef struct packed {
    logic            valid;
    logic            write;
    logic            device;
    logic            core;
    logic            ring;
    srr_word_addr_t  word_addr;
    srr_word_t       data;
    srr_strb_t       strb;
    inflight_index_t entry;
    logic            base_hit;
    logic            base_final;
    inflight_index_t base_entry;
    srr_slot_t       base_slot;
    srr_word_t       base_data;
    srr_strb_t       base_mask;
  } match_stage_t;

  // Store past the select stage. A store that still has to read keeps its own bytes in
  // info.data until the merge.
  typedef struct packed {
    logic              valid;
    logic              ring;
    logic              allocate;
    logic              read;
    inflight_index_t   entry;
    srr_slot_t         slot;
    srr_journal_info_t info;
    srr_strb_t         strb;
  } insert_stage_t;

  srr_mode_e                                                      mode_q;
  logic                                                           mode_change;

  // Intake
  logic              [         NumCores-1:0]                      core_ring;
  logic              [         NumCores-1:0]                      eligible;
  logic              [         NumCores-1:0]                      pick;
  logic                                                           pick_core;
  logic                                                           round_robin_q;
  logic                                                           intake_accept;
  logic                                                           intake_keep;
  srr_mem_req_t                                                   intake_req;
  logic                                                           intake_ring;
  logic              [      NumContexts-1:0]                      intake_hold;

  // Epoch close
  logic              [      NumContexts-1:0]                      validate_request;
  logic              [      NumContexts-1:0]                      validate_pending_q;
  logic              [      NumContexts-1:0]                      discard_pending_q;
  logic              [      NumContexts-1:0]                      ring_validate;
  logic              [      NumContexts-1:0]                      ring_discard;

  // Match stage
  match_stage_t                                                   match_q;
  logic              [     JournalDepth-1:0]                      match_vector_q;
  logic              [     JournalDepth-1:0]                      compare_match;
  logic                                                           match_accept;
  logic                                                           match_drop;
  logic                                                           match_load_move;
  logic                                                           match_store_move;
  logic                                                           match_store_go;

  // In-flight table
  logic                                                           inflight_store_hit;
  inflight_index_t                                                inflight_store_index;
  logic                                                           inflight_store_final;
  srr_slot_t                                                      inflight_store_slot;
  srr_word_t                                                      inflight_store_data;
  srr_strb_t                                                      inflight_store_mask;
  srr_strb_t                                                      inflight_load_lanes;
  srr_word_t                                                      inflight_load_data;
  inflight_index_t                                                inflight_allocate_index;
  logic                                                           inflight_full;
  logic                                                           inflight_read_final;
  srr_slot_t                                                      inflight_read_slot;
  srr_word_t                                                      inflight_read_data;
  srr_strb_t                                                      inflight_read_mask;
  logic              [      NumContexts-1:0]                      inflight_ring_busy;

  // Select decision
  logic              [     JournalDepth-1:0]                      open_vector;
  logic                                                           open_hit;
  srr_slot_t                                                      open_slot;
  srr_strb_t                                                      open_mask;
  logic                                                           base_ready;
  srr_slot_t                                                      base_slot;
  srr_word_t                                                      base_data;
  srr_strb_t                                                      base_mask;
  logic                                                           use_base;
  logic                                                           use_open;
  logic                                                           decide_allocate;
  logic                                                           decide_read;
  srr_slot_t                                                      allocate_slot;
  logic                                                           decision_ready;
  srr_word_t                                                      decide_data;
  srr_strb_t                                                      decide_mask;
  srr_slot_t                                                      decide_slot;
  logic              [     JournalDepth-1:0]                      newer_open_set;

  // Insert pipeline
  insert_stage_t                                                  select_q;
  insert_stage_t                                                  read_q;
  logic                                                           read_captured_q;
  logic              [  JournalRamWidth-1:0]                      read_code_q;
  insert_stage_t                                                  merge_q;
  logic              [  JournalRamWidth-1:0]                      merge_code_q;
  // The write stage carries no read flag or strobes forward
  // verilator lint_off UNUSEDSIGNAL
  insert_stage_t                                                  write_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                           select_drop;
  logic                                                           read_drop;
  logic                                                           merge_drop;
  logic                                                           write_drop;
  logic                                                           read_path_free;
  logic                                                           insert_read_request;
  logic                                                           select_read_grant;
  logic                                                           select_move_read;
  logic                                                           select_move_write;
  logic                                                           select_move;
  logic                                                           select_accept;
  logic                                                           read_move;
  logic                                                           merge_move;
  logic                                                           merge_accept;
  logic                                                           write_grant;
  logic                                                           write_accept;
  logic                                                           write_land;

  // Merge
  srr_journal_info_t                                              merge_stored_info;
  // verilator lint_off UNUSEDSIGNAL
  srr_journal_info_t                                              merge_corrected_info;
  logic              [JournalCheckWidth-1:0]                      merge_corrected_check;
  // verilator lint_on UNUSEDSIGNAL
  logic              [JournalCheckWidth-1:0]                      merge_syndrome;
  srr_ecc_class_e                                                 merge_ecc_class;
  srr_journal_info_t                                              merge_info;
  logic              [  JournalRamWidth-1:0]                      read_code;
  srr_journal_info_t                                              merge_decode_info;
  logic              [JournalCheckWidth-1:0]                      merge_decode_check;
  logic              [JournalCheckWidth-1:0]                      write_check;
  logic              [  JournalRamWidth-1:0]                      write_data;

  // Banks
  logic              [         NumBanks-1:0]                      bank_insert_read_valid;
  logic              [         NumBanks-1:0]                      bank_insert_read_grant;
  logic              [         NumBanks-1:0]                      bank_insert_write_valid;
  logic              [         NumBanks-1:0]                      bank_insert_write_grant;
  logic              [         NumBanks-1:0][JournalRamWidth-1:0] bank_rdata;
  srr_journal_code_t [         NumBanks-1:0]                      bank_read_code;
  srr_tag_t          [         NumBanks-1:0][           Rows-1:0] bank_tags;

  // Rings and tags
  srr_tag_t          [     JournalDepth-1:0]                      tags;
  srr_ring_t         [      NumContexts-1:0]                      rings;
  srr_slot_t         [      NumContexts-1:0]                      ring_allocate_position;
  logic              [      NumContexts-1:0][ OccupancyWidth-1:0] ring_claimed;
  logic              [      NumContexts-1:0]                      ring_space;
  logic              [      NumContexts-1:0]                      ring_watermark;
  logic              [      NumContexts-1:0]                      ring_pointer_error;
  logic              [      NumContexts-1:0][                1:0] ring_reserve_count;
  logic              [      NumContexts-1:0]                      ring_allocate;
  logic              [      NumContexts-1:0]                      ring_coalesce;
  logic              [      NumContexts-1:0]                      ring_coalesce_q;
  logic              [      NumContexts-1:0]                      ring_land;
  logic              [   OccupancyWidth-1:0]                      watermark_threshold;
  logic              [      NumContexts-1:0]                      tag_check_open_error;
  logic              [      NumContexts-1:0]                      tag_check_error;
  logic              [      NumContexts-1:0]                      tag_check_validated_error;
  srr_word_addr_t    [      NumContexts-1:0]                      tag_check_word_addr;
  logic              [      NumContexts-1:0]                      state_error;
  logic              [      NumContexts-1:0]                      state_error_q;

  // Tag repair
  logic              [     JournalDepth-1:0]                      repair_candidate;
  logic              [         NumBanks-1:0]                      repair_read_valid;
  srr_slot_t                                                      repair_read_slot;
  logic              [         NumBanks-1:0]                      repair_read_grant;
  logic                                                           repair_write_valid;
  srr_slot_t                                                      repair_write_slot;
  srr_word_addr_t                                                 repair_write_word_addr;
  srr_strb_t                                                      repair_write_mask;
  logic                                                           repair_write_device;
  logic              [      NumContexts-1:0]                      repair_busy;
  logic              [      NumContexts-1:0]                      repair_failed;
  logic                                                           repair_report_valid;
  logic                                                           repair_report_ring;
  srr_error_t                                                     repair_report;
  logic                                                           repair_report_taken;
  logic              [      NumContexts-1:0]                      tags_unsettled;
  logic                                                           lookup_hold;

  // Errors and status
  srr_error_t        [      NumContexts-1:0]                      error_q;
  srr_error_t        [      NumContexts-1:0]                      error_d;
  logic                                                           error_masked;

  // Tag checker self-test
  logic                                                           tag_selftest_busy;
  logic                                                           tag_selftest_write;
  logic                                                           tag_selftest_clear;
  srr_slot_t                                                      tag_selftest_slot;
  srr_word_addr_t                                                 tag_selftest_word_addr;
  srr_strb_t                                                      tag_selftest_mask;
  logic                                                           tag_selftest_device;
  logic              [    TagCheckWidth-1:0]                      tag_selftest_check_flip;
  logic                                                           tags_land_valid;
  logic                                                           tags_land_allocate;
  srr_slot_t                                                      tags_land_slot;
  srr_word_addr_t                                                 tags_land_word_addr;
  srr_strb_t                                                      tags_land_mask;
  logic                                                           tags_land_device;
  logic              [   OccupancyWidth-1:0]                      occupancy_q;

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
      .closing_i              (validate_pending_q),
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
      .finalize_i          (merge_move && !merge_drop),
      .finalize_index_i    (merge_q.entry),
      .finalize_data_i     (merge_info.data),
      .finalize_mask_i     (merge_info.mask),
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
  assign journal_forward_closing_o = validate_pending_q;

  // Select the open entry of a store
  assign open_vector = match_vector_q & ~get_validated(tags) & get_written(tags);

  // Encode with one OR tree per output bit
  for (genvar bit_index = 0; bit_index < SlotWidth; bit_index++) begin : g_open_slot
    logic [JournalDepth-1:0] slot_has_bit;
    for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_slot
      assign slot_has_bit[slot] = 1'((slot >> bit_index) % 2);
    end
    assign open_slot[bit_index] = |(open_vector & slot_has_bit);
  end

  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_open_mask
    logic [JournalDepth-1:0] lane_written;
    for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_slot
      assign lane_written[slot] = tags[slot].mask[lane];
    end
    assign open_mask[lane] = |(open_vector & lane_written);
  end

  assign open_hit = |open_vector;

  // Take the base from the newest in-flight store once its merge is final
  assign base_ready = match_q.base_final || inflight_read_final;
  assign base_slot = match_q.base_final ? match_q.base_slot : inflight_read_slot;
  assign base_data = match_q.base_final ? match_q.base_data : inflight_read_data;
  assign base_mask = match_q.base_final ? match_q.base_mask : inflight_read_mask;

  // Decide between coalescing and allocation
  assign use_base = !match_q.device && match_q.base_hit;
  assign use_open = !match_q.device && !match_q.base_hit && open_hit;
  assign decide_allocate = !use_base && !use_open;
  assign decide_read = use_open && (|(open_mask & ~match_q.strb));
  assign allocate_slot = srr_ring_slot(mode_q, match_q.ring, ring_allocate_position[match_q.ring]);

  always_comb begin
    if (decide_allocate) begin
      decision_ready = !forward_journal_slot_hold_i[allocate_slot[SlotBits-1:0]];
    end else if (use_base) begin
      decision_ready = base_ready;
    end else begin
      decision_ready = 1'b1;
    end
  end

  // Merge the store bytes over the base
  always_comb begin
    for (int lane = 0; lane < int'(StrbWidth); lane++) begin
      if (match_q.strb[lane]) begin
        decide_data[lane*8+:8] = match_q.data[lane*8+:8];
      end else if (use_base) begin
        decide_data[lane*8+:8] = base_data[lane*8+:8];
      end else begin
        decide_data[lane*8+:8] = '0;
      end
    end

    if (use_base) begin
      decide_mask = base_mask | match_q.strb;
    end else begin
      decide_mask = match_q.strb;
    end

    if (decide_allocate) begin
      decide_slot = allocate_slot;
    end else if (use_base) begin
      decide_slot = base_slot;
    end else begin
      decide_slot = open_slot;
    end
  end

  // Mark validated entries of the word that a new open entry will follow
  assign newer_open_set = (match_store_go && decide_allocate) ? (match_vector_q & get_validated(
      tags
  ) & get_written(
      tags
  )) : '0;

  // Drop stores of a discarded ring at every stage
  assign select_drop = select_q.valid && ring_discard[select_q.ring];
  assign read_drop = read_q.valid && ring_discard[read_q.ring];
  assign merge_drop = merge_q.valid && ring_discard[merge_q.ring];
  assign write_drop = write_q.valid && ring_discard[write_q.ring];

  // Advance the insert pipeline. A read is requested only when the read stage is sure to move
  // on, so that the macro output never needs a second holding register.
  assign write_grant = bank_insert_write_grant[write_q.slot[0]];
  assign write_land = write_q.valid && write_grant;
  assign write_accept = !write_q.valid || write_grant;
  assign merge_move = merge_q.valid && write_accept;
  assign merge_accept = !merge_q.valid || merge_move;
  assign read_move = read_q.valid && merge_accept;
  assign read_path_free = !read_q.valid || !merge_q.valid;
  assign insert_read_request = select_q.valid && select_q.read && read_path_free;
  assign select_read_grant = bank_insert_read_grant[select_q.slot[0]];
  assign select_move_read = insert_read_request && select_read_grant;
  assign select_move_write = select_q.valid && !select_q.read && write_accept && !merge_q.valid;
  assign select_move = select_move_read || select_move_write;
  assign select_accept = !select_q.valid || select_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (match_store_go) begin
      select_q.valid <= 1'b1;
      select_q.ring <= match_q.ring;
      select_q.allocate <= decide_allocate;
      select_q.read <= decide_read;
      select_q.entry <= match_q.entry;
      select_q.slot <= decide_slot;
      select_q.info.word_addr <= match_q.word_addr;
      select_q.info.mask <= decide_read ? open_mask : decide_mask;
      select_q.info.device <= match_q.device;
      select_q.info.data <= decide_read ? match_q.data : decide_data;
      select_q.strb <= match_q.strb;
    end else if (select_move || select_drop) begin
      select_q.valid <= 1'b0;
    end
  end

  // Hold the read word if the merge stage is still busy after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      read_captured_q <= 1'b0;
    end else if (select_move_read && !select_drop) begin
      read_q <= select_q;
      read_captured_q <= 1'b0;
    end else if (read_move || read_drop) begin
      read_q.valid <= 1'b0;
      read_captured_q <= 1'b0;
    end else if (read_q.valid && !read_captured_q) begin
      read_captured_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q.valid && !read_captured_q && !read_move) begin
      read_code_q <= bank_rdata[read_q.slot[0]];
    end
  end

  assign read_code = read_captured_q ? read_code_q : bank_rdata[read_q.slot[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '0;
    end else if (read_move && !read_drop) begin
      merge_q <= read_q;
    end else if (merge_move || merge_drop) begin
      merge_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_move) begin
      merge_code_q <= read_code;
    end
  end

  // Decode the old word and merge the store bytes
  assign merge_stored_info = '{
          word_addr: merge_q.info.word_addr,
          mask: merge_q.info.mask,
          device: merge_q.info.device,
          data: merge_code_q[JournalRamWidth-1-:DataWidth]
      };

  // Take the self-test word on the registered side, since the tag fields come from the stage
  // register and not from the macro
  assign merge_decode_info = apb_journal_selftest_i.enable ? apb_journal_selftest_i.code.info :
      merge_stored_info;
  assign merge_decode_check = apb_journal_selftest_i.enable ? apb_journal_selftest_i.code.check :
      merge_code_q[JournalCheckWidth-1:0];

  srr_hsiao_dec #(
      .InfoWidth (JournalInfoWidth),
      .CheckWidth(JournalCheckWidth)
  ) u_merge_dec (
      .info_i     (merge_decode_info),
      .check_i    (merge_decode_check),
      .info_o     (merge_corrected_info),
      .check_o    (merge_corrected_check),
      .syndrome_o (merge_syndrome),
      .ecc_class_o(merge_ecc_class)
  );

  assign journal_apb_selftest_merge_o = '{
          ecc_class: merge_ecc_class,
          data_match: merge_corrected_info == apb_journal_selftest_i.pattern,
          syndrome: merge_syndrome
      };

  always_comb begin
    merge_info = merge_q.info;
    merge_info.mask = merge_corrected_info.mask | merge_q.strb;
    for (int lane = 0; lane < int'(StrbWidth); lane++) begin
      if (!merge_q.strb[lane]) begin
        merge_info.data[lane*8+:8] = merge_corrected_info.data[lane*8+:8];
      end
    end
  end

  // Load the write stage, the merge stage first since it is older
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else if (merge_move && !merge_drop) begin
      write_q <= merge_q;
      write_q.info <= merge_info;
    end else if (select_move_write && !select_drop) begin
      write_q <= select_q;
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
    assign bank_insert_read_valid[bank]  = insert_read_request && (select_q.slot[0] == 1'(bank));
    assign bank_insert_write_valid[bank] = write_q.valid && (write_q.slot[0] == 1'(bank));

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
        .insert_read_slot_i       (select_q.slot),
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

  // Register the state cross-check before ranking it, since the range compare over every entry
  // fills most of a cycle. A state error escalates, so the extra cycle costs nothing. Self-test
  // tags are written outside the ring pointers, so their mismatch is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_error_q <= '0;
    end else begin
      state_error_q <= (state_error & ~{NumContexts{tag_selftest_busy}}) | ring_pointer_error;
    end
  end

  // Rank the errors of each ring, state errors first. A repair outcome waits until it is
  // ranked first, and a corrected one comes last because it only logs.
  always_comb begin
    repair_report_taken = 1'b0;
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      error_d[ring] = '0;
      error_d[ring].cause = ERR_NONE;
      if (state_error_q[ring]) begin
        error_d[ring].valid = 1'b1;
        error_d[ring].cause = ERR_JOURNAL_STATE;
        error_d[ring].validated = 1'b1;
      end else if (repair_report_valid && (repair_report_ring == 1'(ring)) &&
                   repair_report.uncorrectable) begin
        error_d[ring] = repair_report;
        repair_report_taken = 1'b1;
      end else if (merge_move && !merge_drop && (merge_q.ring == 1'(ring)) &&
                   (merge_ecc_class != ECC_CLEAN) && !apb_journal_selftest_i.enable) begin
        error_d[ring].valid = 1'b1;
        error_d[ring].cause = (merge_ecc_class == ECC_CORRECTED) ? ERR_JOURNAL_SINGLE :
            ERR_JOURNAL_DOUBLE;
        error_d[ring].addr = {merge_q.info.word_addr, 2'b00};
        error_d[ring].syndrome = merge_syndrome;
      end else if (tag_check_open_error[ring]) begin
        error_d[ring].valid = 1'b1;
        error_d[ring].cause = ERR_TAG_PARITY;
        error_d[ring].addr  = {tag_check_word_addr[ring], 2'b00};
      end else if (repair_report_valid && (repair_report_ring == 1'(ring))) begin
        error_d[ring] = repair_report;
        repair_report_taken = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      occupancy_q <= '0;
    end else begin
      error_q <= error_d;
      occupancy_q <= rings[0].count + rings[1].count;
    end
  end

  // Report status per context
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_status
    assign journal_seq_insert_idle_o[ring] = !(match_q.valid && match_q.write &&
        (match_q.ring == 1'(ring)));

    // Count an open tag that fails its check as a busy decode. Its report is registered, and a
    // VP in the cycle of the upset would validate the flipped entry before the rollback. The tag
    // array classes entries as closing from the pending validate alone, not from the VP, so this
    // term does not depend on the VP it holds off.
    assign journal_seq_decode_busy_o[ring] =
        (select_q.valid && select_q.read && (select_q.ring == 1'(ring))) ||
        (read_q.valid && (read_q.ring == 1'(ring))) ||
        (merge_q.valid && (merge_q.ring == 1'(ring))) || tag_check_open_error[ring];
    assign journal_seq_empty_o[ring] = (ring_claimed[ring] == '0) && !inflight_ring_busy[ring] &&
        !validate_pending_q[ring] && !(match_q.valid && (match_q.ring == 1'(ring)));
    assign journal_seq_watermark_o[ring] = ring_watermark[ring];
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_space
    assign journal_port_store_space_o[core] = ring_space[core_ring[core]];
  end

  assign journal_tags_o = tags;
  assign journal_rings_o = rings;
  // Keep every journal report from the sequencer while the checkers are in self-test
  assign error_masked = apb_journal_selftest_i.enable || tag_selftest_busy;
  assign journal_seq_error_o = error_masked ? '0 : error_q;
  assign journal_apb_occupancy_o = occupancy_q;

  // Gather one flag of every tag
  function automatic logic [JournalDepth-1:0] get_written(srr_tag_t [JournalDepth-1:0] entries);
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      get_written[slot] = entries[slot].written;
    end
  endfunction

  function automatic logic [JournalDepth-1:0] get_validated(srr_tag_t [JournalDepth-1:0] entries);
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      get_validated[slot] = entries[slot].validated;
    end
  endfunction

endmodule
