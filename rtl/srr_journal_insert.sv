// Journal store decision and insert stages

module srr_journal_insert
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  srr_mode_e                                                   mode_i,
    // The match stage's valid, kind, core and base entry are read by the journal
    // verilator lint_off UNUSEDSIGNAL
    input  srr_match_stage_t                                            match_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [JournalDepth-1:0]                      match_vector_i,
    input  logic                                                        match_go_i,
    input  srr_tag_t            [JournalDepth-1:0]                      tags_i,
    input  logic                                                        inflight_read_final_i,
    input  srr_slot_t                                                   inflight_read_slot_i,
    input  srr_word_t                                                   inflight_read_data_i,
    input  srr_strb_t                                                   inflight_read_mask_i,
    input  srr_slot_t           [ NumContexts-1:0]                      allocate_position_i,
    input  logic                [JournalDepth-1:0]                      slot_hold_i,
    output srr_slot_t                                                   open_slot_o,
    output srr_strb_t                                                   open_mask_o,
    output logic                                                        decision_ready_o,
    output logic                                                        decide_allocate_o,
    output logic                                                        decide_read_o,
    output srr_slot_t                                                   decide_slot_o,
    output srr_word_t                                                   decide_data_o,
    output srr_strb_t                                                   decide_mask_o,
    output logic                [JournalDepth-1:0]                      newer_open_set_o,
    output logic                                                        select_accept_o,
    input  logic                [ NumContexts-1:0]                      discard_i,
    output logic                [    NumBanks-1:0]                      read_valid_o,
    output srr_slot_t                                                   read_slot_o,
    input  logic                [    NumBanks-1:0]                      read_grant_i,
    input  logic                [    NumBanks-1:0][JournalRamWidth-1:0] ram_rdata_i,
    input  logic                                                        write_accept_i,
    output logic                                                        write_load_o,
    output srr_insert_stage_t                                           write_next_o,
    output logic                                                        finalize_o,
    output srr_inflight_index_t                                         finalize_index_o,
    output srr_word_t                                                   finalize_data_o,
    output srr_strb_t                                                   finalize_mask_o,
    output logic                [ NumContexts-1:0]                      decode_busy_o,
    output srr_error_t          [ NumContexts-1:0]                      merge_error_o,
    input  srr_st_journal_t                                             selftest_i,
    output srr_st_verdict_t                                             selftest_merge_o
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);

  // Select decision
  logic              [     JournalDepth-1:0] open_vector;
  logic                                      open_hit;
  srr_slot_t                                 open_slot;
  srr_strb_t                                 open_mask;
  logic                                      base_ready;
  srr_slot_t                                 base_slot;
  srr_word_t                                 base_data;
  srr_strb_t                                 base_mask;
  logic                                      use_base;
  logic                                      use_open;
  logic                                      decide_allocate;
  logic                                      decide_read;
  srr_slot_t                                 allocate_slot;
  logic                                      decision_ready;
  srr_word_t                                 decide_data;
  srr_strb_t                                 decide_mask;
  srr_slot_t                                 decide_slot;

  // Insert stages
  srr_insert_stage_t                         select_q;
  srr_insert_stage_t                         read_q;
  logic                                      read_captured_q;
  logic              [  JournalRamWidth-1:0] read_code_q;
  srr_insert_stage_t                         merge_q;
  logic              [  JournalRamWidth-1:0] merge_code_q;

  logic                                      select_drop;
  logic                                      read_drop;
  logic                                      merge_drop;
  logic                                      read_path_free;
  logic                                      insert_read_request;
  logic                                      select_read_grant;
  logic                                      select_move_read;
  logic                                      select_move_write;
  logic                                      select_move;
  logic                                      select_accept;
  logic                                      read_move;
  logic                                      merge_move;
  logic                                      merge_accept;

  // Merge
  srr_journal_info_t                         merge_stored_info;
  // verilator lint_off UNUSEDSIGNAL
  srr_journal_info_t                         merge_corrected_info;
  logic              [JournalCheckWidth-1:0] merge_corrected_check;
  // verilator lint_on UNUSEDSIGNAL
  logic              [JournalCheckWidth-1:0] merge_syndrome;
  srr_ecc_class_e                            merge_ecc_class;
  srr_journal_info_t                         merge_info;
  logic              [  JournalRamWidth-1:0] read_code;
  srr_journal_info_t                         merge_decode_info;
  logic              [JournalCheckWidth-1:0] merge_decode_check;

  // Select the open entry of a store
  assign open_vector = match_vector_i & ~get_validated(tags_i) & get_written(tags_i);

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
      assign lane_written[slot] = tags_i[slot].mask[lane];
    end
    assign open_mask[lane] = |(open_vector & lane_written);
  end

  assign open_hit = |open_vector;

  // Take the base from the newest in-flight store once its merge is final
  assign base_ready = match_i.base_final || inflight_read_final_i;
  assign base_slot = match_i.base_final ? match_i.base_slot : inflight_read_slot_i;
  assign base_data = match_i.base_final ? match_i.base_data : inflight_read_data_i;
  assign base_mask = match_i.base_final ? match_i.base_mask : inflight_read_mask_i;

  // Decide between coalescing and allocation
  assign use_base = !match_i.device && match_i.base_hit;
  assign use_open = !match_i.device && !match_i.base_hit && open_hit;
  assign decide_allocate = !use_base && !use_open;
  assign decide_read = use_open && (|(open_mask & ~match_i.strb));
  assign allocate_slot = srr_ring_slot(mode_i, match_i.ring, allocate_position_i[match_i.ring]);

  always_comb begin
    if (decide_allocate) begin
      decision_ready = !slot_hold_i[allocate_slot[SlotBits-1:0]];
    end else if (use_base) begin
      decision_ready = base_ready;
    end else begin
      decision_ready = 1'b1;
    end
  end

  // Merge the store bytes over the base
  always_comb begin
    for (int lane = 0; lane < int'(StrbWidth); lane++) begin
      if (match_i.strb[lane]) begin
        decide_data[lane*8+:8] = match_i.data[lane*8+:8];
      end else if (use_base) begin
        decide_data[lane*8+:8] = base_data[lane*8+:8];
      end else begin
        decide_data[lane*8+:8] = '0;
      end
    end

    if (use_base) begin
      decide_mask = base_mask | match_i.strb;
    end else begin
      decide_mask = match_i.strb;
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
  assign newer_open_set_o = (match_go_i && decide_allocate) ? (match_vector_i & get_validated(
      tags_i
  ) & get_written(
      tags_i
  )) : '0;

  assign open_slot_o = open_slot;
  assign open_mask_o = open_mask;
  assign decision_ready_o = decision_ready;
  assign decide_allocate_o = decide_allocate;
  assign decide_read_o = decide_read;
  assign decide_slot_o = decide_slot;
  assign decide_data_o = decide_data;
  assign decide_mask_o = decide_mask;

  // Drop stores of a discarded ring at every stage
  assign select_drop = select_q.valid && discard_i[select_q.ring];
  assign read_drop = read_q.valid && discard_i[read_q.ring];
  assign merge_drop = merge_q.valid && discard_i[merge_q.ring];

  // Advance the insert stages. A read is requested only when the read stage is sure to move
  // on, so that the macro output never needs a second holding register.
  assign merge_move = merge_q.valid && write_accept_i;
  assign merge_accept = !merge_q.valid || merge_move;
  assign read_move = read_q.valid && merge_accept;
  assign read_path_free = !read_q.valid || !merge_q.valid;
  assign insert_read_request = select_q.valid && select_q.read && read_path_free;
  assign select_read_grant = read_grant_i[select_q.slot[0]];
  assign select_move_read = insert_read_request && select_read_grant;
  assign select_move_write = select_q.valid && !select_q.read && write_accept_i && !merge_q.valid;
  assign select_move = select_move_read || select_move_write;
  assign select_accept = !select_q.valid || select_move;
  assign select_accept_o = select_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (match_go_i) begin
      select_q.valid <= 1'b1;
      select_q.ring <= match_i.ring;
      select_q.allocate <= decide_allocate;
      select_q.read <= decide_read;
      select_q.entry <= match_i.entry;
      select_q.slot <= decide_slot;
      select_q.info.word_addr <= match_i.word_addr;
      select_q.info.mask <= decide_read ? open_mask : decide_mask;
      select_q.info.device <= match_i.device;
      select_q.info.data <= decide_read ? match_i.data : decide_data;
      select_q.strb <= match_i.strb;
    end else if (select_move || select_drop) begin
      select_q.valid <= 1'b0;
    end
  end

  // Request the old word from the bank of the slot
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_read_valid
    assign read_valid_o[bank] = insert_read_request && (select_q.slot[0] == 1'(bank));
  end

  assign read_slot_o = select_q.slot;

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
      read_code_q <= ram_rdata_i[read_q.slot[0]];
    end
  end

  assign read_code = read_captured_q ? read_code_q : ram_rdata_i[read_q.slot[0]];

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
  assign merge_decode_info = selftest_i.enable ? selftest_i.code.info : merge_stored_info;
  assign merge_decode_check = selftest_i.enable ? selftest_i.code.check :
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

  assign selftest_merge_o = '{
          ecc_class: merge_ecc_class,
          data_match: merge_corrected_info == selftest_i.pattern,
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

  // Offer the write stage the merge stage first, since it is older
  assign write_load_o = (merge_move && !merge_drop) || (select_move_write && !select_drop);

  always_comb begin
    if (merge_q.valid) begin
      write_next_o = merge_q;
      write_next_o.info = merge_info;
    end else begin
      write_next_o = select_q;
    end
  end

  // Make the merged word final in the in-flight table
  assign finalize_o = merge_move && !merge_drop;
  assign finalize_index_o = merge_q.entry;
  assign finalize_data_o = merge_info.data;
  assign finalize_mask_o = merge_info.mask;

  // Report decodes and their errors per ring
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_ring
    assign decode_busy_o[ring] = (select_q.valid && select_q.read && (select_q.ring == 1'(ring))) ||
        (read_q.valid && (read_q.ring == 1'(ring))) ||
        (merge_q.valid && (merge_q.ring == 1'(ring)));

    always_comb begin
      merge_error_o[ring] = '0;
      merge_error_o[ring].cause = ERR_NONE;
      if (merge_move && !merge_drop && (merge_q.ring == 1'(ring)) &&
          (merge_ecc_class != ECC_CLEAN) && !selftest_i.enable) begin
        merge_error_o[ring].valid = 1'b1;
        merge_error_o[ring].cause = (merge_ecc_class == ECC_CORRECTED) ? ERR_JOURNAL_SINGLE :
            ERR_JOURNAL_DOUBLE;
        merge_error_o[ring].addr = {merge_q.info.word_addr, 2'b00};
        merge_error_o[ring].syndrome = merge_syndrome;
      end
    end
  end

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
