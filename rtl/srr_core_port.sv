// Core data port

module srr_core_port
  import srr_pkg::*;
#(
    parameter int unsigned WriteResponseDepth = 4,
    parameter int unsigned ReadOrderDepth     = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Only the mode and the device regions of the configuration are used here
    // verilator lint_off UNUSEDSIGNAL
    input  srr_config_t       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              enable_i,
    input  srr_axi_req_t      core_port_axi_req_i,
    output srr_axi_rsp_t      port_core_axi_rsp_o,
    output logic              port_journal_req_valid_o,
    output srr_mem_req_t      port_journal_req_o,
    input  logic              journal_port_req_ready_i,
    input  logic              journal_port_store_space_i,
    output logic              port_journal_store_reserve_o,
    input  logic              forward_port_load_valid_i,
    input  srr_load_rsp_t     forward_port_load_rsp_i,
    output logic              port_commit_store_valid_o,
    output srr_store_record_t port_commit_store_o,
    input  logic              lockstep_port_device_checked_i,
    input  logic              seq_port_hold_writes_i,
    input  logic              seq_port_squash_i,
    input  logic              seq_port_device_go_i,
    input  logic              seq_port_vp_i,
    input  srr_commit_t       commit_port_aligned_i,
    input  logic              forward_port_device_issue_i,
    input  srr_word_addr_t    forward_port_device_addr_i,
    input  logic              forward_port_device_fill_i,
    input  srr_load_rsp_t     forward_port_device_fill_rsp_i,
    input  logic              forward_port_device_live_i,
    output logic              port_seq_queue_empty_o,
    output logic              port_seq_answered_o,
    output logic              port_seq_device_load_o,
    output logic              port_seq_device_store_o,
    output srr_error_t        port_seq_replay_error_o,
    output logic              port_apb_full_stall_o
);

  localparam int unsigned QueueCountWidth = $clog2(PortQueueDepth + 1);
  localparam int unsigned LoadCountWidth = $clog2(LoadsPerCore + 1);
  localparam int unsigned ReadOrderPointerWidth = (ReadOrderDepth > 1) ? $clog2(ReadOrderDepth) : 1;
  localparam int unsigned ReadOrderCountWidth = $clog2(ReadOrderDepth + 1);
  localparam int unsigned BurstLengthWidth = 8;
  localparam int unsigned PageOffsetWidth = 12;
  localparam logic [ReadOrderPointerWidth-1:0] ReadOrderLast = ReadOrderPointerWidth'(
      ReadOrderDepth - 1
  );

  typedef enum logic [1:0] {
    READ_LOAD  = 2'd0,
    READ_ZERO  = 2'd1,
    READ_ERROR = 2'd2
  } read_kind_e;

  // One accepted read, in AXI acceptance order
  typedef struct packed {
    logic [AxiIdWidth-1:0]       id;
    logic [BurstLengthWidth-1:0] len;
    read_kind_e                  kind;
    logic                        slot;
  } read_order_t;

  // Match a page against the device regions
  function automatic logic device_hit(srr_region_t [NumRegions-1:0] regions,
                                      logic [PageNumberWidth-1:0] page);
    logic hit;
    hit = 1'b0;
    for (int region = 0; region < NumRegions; region++) begin
      if (regions[region].size != '0 && page >= regions[region].base &&
          (page - regions[region].base) < regions[region].size) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Derive the byte lanes of a single-beat read
  function automatic srr_strb_t load_lanes(logic [1:0] offset, logic [2:0] size);
    srr_strb_t from_offset;
    from_offset = srr_strb_t'(4'b1111 << offset);
    case (size)
      3'd0:    return srr_strb_t'(4'b0001 << offset);
      3'd1:    return srr_strb_t'(4'b0011 << {offset[1], 1'b0}) & from_offset;
      default: return from_offset;
    endcase
  endfunction

  srr_axi_req_t                                  core_req;
  logic                                          squash;
  logic                                          active_q;
  logic                                          serving;
  logic                                          normal;
  logic                                          disabled;

  logic                                          queue_push;
  srr_mem_req_t                                  queue_push_entry;
  srr_mem_req_t                                  queue_head;
  logic                                          queue_empty;
  logic                                          queue_full;
  logic              [      QueueCountWidth-1:0] queued_stores_q;
  logic                                          dispatch_allowed;
  logic                                          dispatch;
  logic                                          dispatch_presented_q;
  logic              [       LoadCountWidth-1:0] loads_unanswered_q;
  logic              [       LoadCountWidth-1:0] load_slots_q;
  logic                                          load_slot_free;

  logic                                          write_presented;
  logic                                          write_is_burst;
  logic                                          write_unsupported;
  logic                                          write_ok;
  logic                                          write_accept;
  logic                                          store_accept;
  logic                                          write_burst_active_q;
  logic              [     BurstLengthWidth-1:0] write_burst_remaining_q;
  logic              [           AxiIdWidth-1:0] write_burst_id_q;
  logic                                          write_burst_beat;
  logic                                          write_burst_done;

  logic                                          read_unsupported;
  logic                                          read_ok;
  logic                                          read_accept;
  logic                                          load_accept;
  logic                                          store_device;
  logic                                          load_device;
  logic                                          device_store_open_q;

  logic                                          head_device_load;
  logic                                          replay_free;
  logic                                          replay_committed;
  logic                                          replay_claim;
  logic                                          replay_answer;
  srr_load_rsp_t                                 replay_answer_rsp;
  logic                                          load_issue;

  logic                                          write_response_push;
  srr_axi_b_t                                    write_response_push_entry;
  srr_axi_b_t                                    write_response_head;
  logic                                          write_response_empty;
  logic                                          write_response_full;
  logic                                          write_response_pop;

  logic                                          answer_push;
  logic                                          answer_pop;
  srr_load_rsp_t                                 answer_head;
  logic                                          answer_empty;
  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                          answer_full;
  // verilator lint_on UNUSEDSIGNAL

  read_order_t                                   read_order_q              [ReadOrderDepth];
  logic              [ReadOrderPointerWidth-1:0] read_order_read_q;
  logic              [ReadOrderPointerWidth-1:0] read_order_write_q;
  logic              [  ReadOrderCountWidth-1:0] read_order_count_q;
  logic                                          read_order_empty;
  logic                                          read_order_full;
  logic                                          read_order_pop;
  read_order_t                                   read_order_push_entry;
  read_order_t                                   read_order_head;
  read_kind_e                                    read_head_kind;
  logic                                          read_head_ready;
  logic                                          read_head_last;
  logic              [     BurstLengthWidth-1:0] read_beat_q;
  logic                                          read_output_load;
  logic                                          read_valid_q;
  srr_axi_r_t                                    read_data_q;
  srr_axi_r_t                                    read_data_next;

  logic                                          store_record_valid_q;
  srr_store_record_t                             store_record_q;
  logic                                          full_stall_q;

  assign core_req = core_port_axi_req_i;
  assign squash   = seq_port_squash_i;

  // Decode the operating state
  assign serving  = active_q && (enable_i || squash);
  assign normal   = active_q && enable_i && !squash;
  assign disabled = !enable_i && !squash;

  // Raise readys only from the first edge after reset, so no transfer meets a port in reset
  srr_ready_after_reset u_active (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_o(active_q)
  );

  // Accept writes
  assign write_presented = core_req.aw_valid && core_req.w_valid && !write_burst_active_q;
  assign write_is_burst = (core_req.aw.len != '0);
  assign write_unsupported = srr_axi_unsupported(core_req.aw.len, core_req.aw.size);
  assign write_ok = serving && !write_response_full &&
      (squash || write_unsupported ||
       (!queue_full && journal_port_store_space_i && !seq_port_hold_writes_i &&
        !device_store_open_q));
  assign write_accept = write_presented && write_ok;
  assign store_accept = write_accept && !write_unsupported && !squash;

  // Accept reads, after a write presented in the same cycle
  assign read_unsupported = srr_axi_unsupported(core_req.ar.len, core_req.ar.size);
  assign load_slot_free = (load_slots_q < LoadCountWidth'(LoadsPerCore));
  assign read_ok = serving && !read_order_full &&
      (squash || read_unsupported || (!queue_full && load_slot_free));
  assign read_accept = core_req.ar_valid && read_ok && !write_accept;
  assign load_accept = read_accept && !read_unsupported && !squash;

  // Absorb write burst beats
  assign write_burst_beat = write_burst_active_q && core_req.w_valid;
  assign write_burst_done = write_burst_beat && (write_burst_remaining_q == BurstLengthWidth'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_burst_active_q    <= 1'b0;
      write_burst_remaining_q <= '0;
      write_burst_id_q        <= '0;
    end else if (!serving) begin
      write_burst_active_q    <= 1'b0;
      write_burst_remaining_q <= '0;
    end else if (write_accept && write_is_burst) begin
      write_burst_active_q    <= 1'b1;
      write_burst_remaining_q <= core_req.aw.len;
      write_burst_id_q        <= core_req.aw.id;
    end else if (write_burst_done) begin
      write_burst_active_q    <= 1'b0;
      write_burst_remaining_q <= '0;
    end else if (write_burst_beat) begin
      write_burst_remaining_q <= write_burst_remaining_q - 1'b1;
    end
  end

  // Queue the request
  assign store_device = device_hit(cfg_i.region, core_req.aw.addr[AddrWidth-1:PageOffsetWidth]);
  assign load_device  = device_hit(cfg_i.region, core_req.ar.addr[AddrWidth-1:PageOffsetWidth]);

  always_comb begin
    if (store_accept) begin
      queue_push_entry = '{
          write: 1'b1,
          device: store_device,
          word_addr: core_req.aw.addr[AddrWidth-1:2],
          data: core_req.w.data,
          strb: core_req.w.strb
      };
    end else begin
      queue_push_entry = '{
          write: 1'b0,
          device: load_device,
          word_addr: core_req.ar.addr[AddrWidth-1:2],
          data: '0,
          strb: load_lanes(core_req.ar.addr[1:0], core_req.ar.size)
      };
    end
  end

  assign queue_push = store_accept || load_accept;

  srr_core_port_fifo #(
      .Depth(PortQueueDepth),
      .T    (srr_mem_req_t)
  ) u_request_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!normal),
      .push_i (queue_push),
      .data_i (queue_push_entry),
      .pop_i  (dispatch || replay_answer),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full)
  );

  // Dispatch the queue head to the journal
  always_comb begin
    if (queue_head.write) begin
      dispatch_allowed = (loads_unanswered_q == '0);
    end else if (queue_head.device) begin
      dispatch_allowed = seq_port_device_go_i && lockstep_port_device_checked_i && replay_free &&
          !replay_claim;
    end else begin
      dispatch_allowed = 1'b1;
    end
  end

  assign port_journal_req_valid_o = normal && !queue_empty &&
      (dispatch_presented_q || dispatch_allowed);
  assign port_journal_req_o = queue_head;
  assign dispatch = port_journal_req_valid_o && journal_port_req_ready_i;

  // Hold a presented request until the journal takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_presented_q <= 1'b0;
    end else if (!normal || dispatch) begin
      dispatch_presented_q <= 1'b0;
    end else if (port_journal_req_valid_o) begin
      dispatch_presented_q <= 1'b1;
    end
  end

  // Count queued stores and unanswered loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_stores_q <= '0;
    end else if (!normal) begin
      queued_stores_q <= '0;
    end else if (store_accept != (dispatch && queue_head.write)) begin
      queued_stores_q <= store_accept ? queued_stores_q + 1'b1 : queued_stores_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_unanswered_q <= '0;
    end else if (!normal) begin
      loads_unanswered_q <= '0;
    end else if (load_issue != answer_push) begin
      loads_unanswered_q <= answer_push ? loads_unanswered_q - 1'b1 : loads_unanswered_q + 1'b1;
    end
  end

  // A load holds its slot from acceptance until its beat leaves the read order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_slots_q <= '0;
    end else if (disabled) begin
      load_slots_q <= '0;
    end else if (load_accept != (read_order_pop && read_order_head.slot)) begin
      load_slots_q <= load_accept ? load_slots_q + 1'b1 : load_slots_q - 1'b1;
    end
  end

  // Hold every store behind an accepted device store until the VP closes its epoch. A device
  // store accepted in the VP cycle belongs to the next epoch, so its set wins over the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_store_open_q <= 1'b0;
    end else if (store_accept && store_device) begin
      device_store_open_q <= 1'b1;
    end else if (!normal || seq_port_vp_i) begin
      device_store_open_q <= 1'b0;
    end
  end

  // Replay entry of the port's device loads
  assign head_device_load = !queue_empty && !queue_head.write && queue_head.device;

  srr_device_replay u_device_replay (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .lockstep_i                      (cfg_i.mode == MODE_LOCKSTEP),
      .squash_i                        (squash),
      .forward_replay_issue_i          (forward_port_device_issue_i),
      .forward_replay_issue_word_addr_i(forward_port_device_addr_i),
      .forward_replay_fill_i           (forward_port_device_fill_i),
      .forward_replay_fill_rsp_i       (forward_port_device_fill_rsp_i),
      .forward_replay_fill_forwarded_i (forward_port_device_live_i),
      .port_replay_head_valid_i        (normal && head_device_load && !dispatch_presented_q),
      .port_replay_head_word_addr_i    (queue_head.word_addr),
      .port_replay_answer_allowed_i    (loads_unanswered_q == '0),
      .commit_replay_aligned_i         (commit_port_aligned_i),
      .seq_replay_vp_i                 (seq_port_vp_i),
      .replay_port_free_o              (replay_free),
      .replay_port_committed_o         (replay_committed),
      .replay_port_claim_o             (replay_claim),
      .replay_port_answer_o            (replay_answer),
      .replay_port_answer_rsp_o        (replay_answer_rsp),
      .replay_seq_error_o              (port_seq_replay_error_o)
  );

  // Buffer load answers from forwarding and from the replay entry
  assign load_issue  = (dispatch && !queue_head.write) || replay_answer;
  assign answer_push = (forward_port_load_valid_i || replay_answer) && normal;

  srr_core_port_fifo #(
      .Depth(LoadsPerCore),
      .T    (srr_load_rsp_t)
  ) u_answer_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!normal),
      .push_i (answer_push),
      .data_i (replay_answer ? replay_answer_rsp : forward_port_load_rsp_i),
      .pop_i  (answer_pop),
      .data_o (answer_head),
      .empty_o(answer_empty),
      .full_o (answer_full)
  );

  // Queue write responses at acceptance
  assign write_response_push = (write_accept && !write_is_burst) || write_burst_done;
  always_comb begin
    if (write_burst_done) begin
      write_response_push_entry = '{id: write_burst_id_q, resp: AxiRespSlverr};
    end else if (write_unsupported) begin
      write_response_push_entry = '{id: core_req.aw.id, resp: AxiRespSlverr};
    end else begin
      write_response_push_entry = '{id: core_req.aw.id, resp: AxiRespOkay};
    end
  end
  assign write_response_pop = port_core_axi_rsp_o.b_valid && core_req.b_ready;

  srr_core_port_fifo #(
      .Depth(WriteResponseDepth),
      .T    (srr_axi_b_t)
  ) u_write_response_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(disabled),
      .push_i (write_response_push),
      .data_i (write_response_push_entry),
      .pop_i  (write_response_pop),
      .data_o (write_response_head),
      .empty_o(write_response_empty),
      .full_o (write_response_full)
  );

  // Keep accepted reads in order
  assign read_order_empty = (read_order_count_q == '0);
  assign read_order_full  = (read_order_count_q == ReadOrderCountWidth'(ReadOrderDepth));
  assign read_order_head  = read_order_q[read_order_read_q];

  always_comb begin
    read_order_push_entry.id   = core_req.ar.id;
    read_order_push_entry.len  = core_req.ar.len;
    read_order_push_entry.slot = load_accept;
    if (read_unsupported) begin
      read_order_push_entry.kind = READ_ERROR;
    end else if (squash) begin
      read_order_push_entry.kind = READ_ZERO;
    end else begin
      read_order_push_entry.kind = READ_LOAD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_order_read_q  <= '0;
      read_order_write_q <= '0;
      read_order_count_q <= '0;
    end else if (disabled) begin
      read_order_read_q  <= '0;
      read_order_write_q <= '0;
      read_order_count_q <= '0;
    end else if (read_accept || read_order_pop) begin
      if (read_order_pop) begin
        read_order_read_q <= (read_order_read_q == ReadOrderLast) ? '0 : read_order_read_q + 1'b1;
      end
      if (read_accept) begin
        read_order_write_q <= (read_order_write_q == ReadOrderLast) ? '0 :
            read_order_write_q + 1'b1;
      end
      if (read_accept && !read_order_pop) begin
        read_order_count_q <= read_order_count_q + 1'b1;
      end else if (read_order_pop && !read_accept) begin
        read_order_count_q <= read_order_count_q - 1'b1;
      end
    end
  end

  // Turn every waiting load into a zero answer while squashed, since forwarding drops them
  for (genvar entry = 0; entry < ReadOrderDepth; entry++) begin : g_read_order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_order_q[entry] <= '0;
      end else if (read_accept && read_order_write_q == ReadOrderPointerWidth'(entry)) begin
        read_order_q[entry] <= read_order_push_entry;
      end else if (squash && read_order_q[entry].kind == READ_LOAD) begin
        read_order_q[entry].kind <= READ_ZERO;
      end
    end
  end

  // Load the read data register
  assign read_head_kind = (squash && read_order_head.kind == READ_LOAD) ? READ_ZERO :
      read_order_head.kind;
  assign read_head_ready = !read_order_empty && (read_head_kind != READ_LOAD || !answer_empty);
  assign read_head_last = (read_head_kind != READ_ERROR) || (read_beat_q == read_order_head.len);
  assign read_output_load = serving && read_head_ready && (!read_valid_q || core_req.r_ready);
  assign read_order_pop = read_output_load && read_head_last;
  assign answer_pop = read_output_load && (read_head_kind == READ_LOAD);

  always_comb begin
    read_data_next.id   = read_order_head.id;
    read_data_next.last = read_head_last;
    case (read_head_kind)
      READ_LOAD: begin
        read_data_next.data = answer_head.data;
        read_data_next.resp = answer_head.resp;
      end
      READ_ERROR: begin
        read_data_next.data = '0;
        read_data_next.resp = AxiRespSlverr;
      end
      default: begin
        read_data_next.data = '0;
        read_data_next.resp = AxiRespOkay;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_beat_q  <= '0;
    end else if (disabled) begin
      read_valid_q <= 1'b0;
      read_beat_q  <= '0;
    end else if (read_output_load) begin
      read_valid_q <= 1'b1;
      read_beat_q  <= read_head_last ? '0 : read_beat_q + 1'b1;
    end else if (core_req.r_ready) begin
      read_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_output_load) begin
      read_data_q <= read_data_next;
    end
  end

  // Record accepted stores for the pending-store check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_record_valid_q <= 1'b0;
    end else begin
      store_record_valid_q <= store_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_accept) begin
      store_record_q <= '{addr: core_req.aw.addr, data: core_req.w.data, strb: core_req.w.strb};
    end
  end

  // Flag journal-full stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_stall_q <= 1'b0;
    end else begin
      full_stall_q <= normal && write_presented && !write_unsupported && !write_response_full &&
          !queue_full && !seq_port_hold_writes_i && !device_store_open_q &&
          !journal_port_store_space_i;
    end
  end

  // Drive outputs
  assign port_journal_store_reserve_o = store_accept;
  assign port_commit_store_valid_o = store_record_valid_q && !squash;
  assign port_commit_store_o = store_record_q;
  assign port_seq_queue_empty_o = (queued_stores_q == '0);
  assign port_seq_answered_o = write_response_empty && read_order_empty && !read_valid_q &&
      !write_burst_active_q;
  // Raise the device trigger for a held entry only once the VP can release it, since the VP of
  // the trigger is the only one a stalled core is sure to get
  assign port_seq_device_load_o = head_device_load && !replay_claim &&
      (replay_free || replay_committed);
  assign port_seq_device_store_o = device_store_open_q;
  assign port_apb_full_stall_o = full_stall_q;

  always_comb begin
    port_core_axi_rsp_o          = '0;
    port_core_axi_rsp_o.aw_ready = write_accept;
    port_core_axi_rsp_o.w_ready  = write_accept || (serving && write_burst_active_q);
    port_core_axi_rsp_o.ar_ready = read_accept;
    port_core_axi_rsp_o.b_valid  = serving && !write_response_empty;
    port_core_axi_rsp_o.b        = write_response_head;
    port_core_axi_rsp_o.r_valid  = serving && read_valid_q;
    port_core_axi_rsp_o.r        = read_data_q;
  end

endmodule
