// Lockstep AXI mirror and request compare

module srr_lockstep_axi
  import srr_pkg::*;
#(
    parameter int unsigned OwedDepth = 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  srr_mode_e                        cfg_mode_i,
    input  srr_axi_req_t      [NumCores-1:0] core_axi_req_i,
    output srr_axi_rsp_t      [NumCores-1:0] core_axi_rsp_o,
    output srr_axi_req_t      [NumCores-1:0] port_axi_req_o,
    input  srr_axi_rsp_t      [NumCores-1:0] port_axi_rsp_i,
    output logic              [NumCores-1:0] port_enable_o,
    input  logic              [NumCores-1:0] port_store_valid_i,
    input  srr_store_record_t [NumCores-1:0] port_store_i,
    output logic              [NumCores-1:0] lockstep_commit_store_valid_o,
    output srr_store_record_t [NumCores-1:0] lockstep_commit_store_o,
    output logic              [NumCores-1:0] lockstep_port_device_checked_o,
    input  logic              [NumCores-1:0] seq_lockstep_squash_i,
    output srr_error_t                       lockstep_seq_error_o,
    output logic                             lockstep_seq_answered_o,
    input  srr_st_request_t                  apb_lockstep_selftest_i,
    output logic                             lockstep_apb_st_mismatch_o
);

  localparam int unsigned Leader = 0;
  localparam int unsigned Follower = 1;
  localparam int unsigned BurstLengthWidth = 8;

  // A read core 1 has been granted and not yet fully answered
  typedef struct packed {
    logic [AxiIdWidth-1:0]       id;
    logic [BurstLengthWidth-1:0] len;
  } owed_read_t;

  logic                                     lockstep;
  logic                                     squash_any;
  logic                                     follower_squash;
  srr_axi_req_t                             leader_req;
  srr_axi_req_t                             follower_req;
  srr_axi_rsp_t                             follower_source_rsp;
  srr_axi_rsp_t                             follower_rsp;
  logic                                     port_source;
  logic                                     held_b_valid_q;
  srr_axi_b_t                               held_b_q;
  logic                                     held_b_port_q;
  logic                                     held_b_owed_q;
  logic                                     held_r_valid_q;
  srr_axi_r_t                               held_r_q;
  logic                                     held_r_port_q;
  logic                                     held_r_owed_q;
  logic                                     held_b_foreign;
  logic                                     held_r_foreign;
  logic                                     held_b_unowed;
  logic                                     held_r_unowed;

  srr_axi_req_t      [   StaggerCycles-1:0] request_delay_q;
  srr_axi_rsp_t      [   StaggerCycles-1:0] response_delay_q;
  logic              [   StaggerCycles-1:0] read_handshake_delay_q;
  logic              [   StaggerCycles-1:0] filled_delay_q;
  srr_axi_req_t                             delayed_req;
  srr_axi_rsp_t                             mirrored_rsp;
  logic                                     leader_read_handshake;
  logic                                     read_handshake_pending;

  owed_read_t                               read_owed_head;
  logic                                     read_owed_empty;
  // The full flags are observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                     read_owed_full;
  logic                                     write_owed_full;
  // verilator lint_on UNUSEDSIGNAL
  logic              [      AxiIdWidth-1:0] write_owed_head;
  logic                                     write_owed_empty;
  logic              [BurstLengthWidth-1:0] read_beat_q;
  logic              [BurstLengthWidth-1:0] write_beats_left_q;
  logic                                     follower_read_request;
  logic                                     follower_read_beat;
  logic                                     follower_read_done;
  logic                                     follower_write_request;
  logic                                     follower_write_beat;
  logic                                     follower_write_done;
  logic                                     own_port_q;
  logic                                     own_port;

  logic                                     compare_enable;
  srr_axi_req_t                             compare_leader;
  srr_axi_req_t                             compare_follower;
  logic                                     compare_b_valid;
  logic                                     compare_r_valid;
  logic                                     compare_differ;
  logic                                     mismatch;
  logic                                     read_confirmed;
  logic                                     mismatch_seen_q;
  logic                                     device_checked_q;
  srr_error_t                               error_q;

  logic                                     follower_store_supported;
  logic                                     follower_store;
  logic                                     follower_store_valid_q;
  srr_store_record_t                        follower_store_q;

  assign lockstep              = (cfg_mode_i == MODE_LOCKSTEP);
  assign squash_any            = |seq_lockstep_squash_i;
  assign follower_squash       = seq_lockstep_squash_i[Follower];
  assign leader_req            = core_axi_req_i[Leader];
  assign follower_req          = core_axi_req_i[Follower];

  // Delay core 0's request and port 0's response by the stagger
  assign leader_read_handshake = leader_req.ar_valid && port_axi_rsp_i[Leader].ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_delay_q        <= '0;
      response_delay_q       <= '0;
      read_handshake_delay_q <= '0;
      filled_delay_q         <= '0;
    end else begin
      request_delay_q[0]        <= leader_req;
      response_delay_q[0]       <= port_axi_rsp_i[Leader];
      read_handshake_delay_q[0] <= leader_read_handshake;
      filled_delay_q[0]         <= lockstep;
      for (int stage = 1; stage < StaggerCycles; stage++) begin
        request_delay_q[stage]        <= request_delay_q[stage-1];
        response_delay_q[stage]       <= response_delay_q[stage-1];
        read_handshake_delay_q[stage] <= read_handshake_delay_q[stage-1];
        filled_delay_q[stage]         <= filled_delay_q[stage-1];
      end
    end
  end

  assign delayed_req            = request_delay_q[StaggerCycles-1];
  assign mirrored_rsp           = response_delay_q[StaggerCycles-1];

  // Track the transfers core 1 has been granted and is still owed responses for
  assign follower_read_request  = follower_req.ar_valid && follower_rsp.ar_ready;
  assign follower_read_beat     = follower_rsp.r_valid && follower_req.r_ready && !held_r_unowed;
  assign follower_read_done     = follower_read_beat && follower_rsp.r.last;
  assign follower_write_request = follower_req.aw_valid && follower_rsp.aw_ready;
  assign follower_write_beat    = follower_req.w_valid && follower_rsp.w_ready;
  assign follower_write_done    = follower_rsp.b_valid && follower_req.b_ready && !held_b_unowed;

  srr_core_port_fifo #(
      .Depth(OwedDepth),
      .T    (owed_read_t)
  ) u_read_owed (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!lockstep),
      .push_i (follower_read_request),
      .data_i ('{id: follower_req.ar.id, len: follower_req.ar.len}),
      .pop_i  (follower_read_done),
      .data_o (read_owed_head),
      .empty_o(read_owed_empty),
      .full_o (read_owed_full)
  );

  srr_core_port_fifo #(
      .Depth(OwedDepth),
      .T    (logic [AxiIdWidth-1:0])
  ) u_write_owed (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!lockstep),
      .push_i (follower_write_request),
      .data_i (follower_req.aw.id),
      .pop_i  (follower_write_done),
      .data_o (write_owed_head),
      .empty_o(write_owed_empty),
      .full_o (write_owed_full)
  );

  // Count beats of the oldest owed read and write beats still to come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
    end else if (!lockstep || follower_read_done) begin
      read_beat_q <= '0;
    end else if (follower_read_beat) begin
      read_beat_q <= read_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beats_left_q <= '0;
    end else if (!lockstep) begin
      write_beats_left_q <= '0;
    end else if (follower_write_request) begin
      write_beats_left_q <= follower_req.aw.len;
    end else if (follower_write_beat && write_beats_left_q != '0) begin
      write_beats_left_q <= write_beats_left_q - 1'b1;
    end
  end

  // Hand core 1 to its own port once every response it was owed has been paid
  assign own_port = lockstep && follower_squash && (own_port_q ||
      (read_owed_empty && write_owed_empty && write_beats_left_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_port_q <= 1'b0;
    end else begin
      own_port_q <= own_port;
    end
  end

  // Route requests and responses
  assign port_enable_o = lockstep ? NumCores'(1) : '1;
  assign port_source   = !lockstep || own_port;

  always_comb begin
    port_axi_req_o[Leader] = leader_req;
    port_axi_req_o[Follower] = port_source ? follower_req : '0;

    // Keep core 1 taking a held beat from popping a beat of port 1 that it has not seen
    port_axi_req_o[Follower].b_ready = port_source && follower_req.b_ready && !held_b_foreign;
    port_axi_req_o[Follower].r_ready = port_source && follower_req.r_ready && !held_r_foreign;

    core_axi_rsp_o[Leader] = port_axi_rsp_i[Leader];

    if (port_source) begin
      follower_source_rsp = port_axi_rsp_i[Follower];
    end else if (follower_squash) begin
      // Answer what core 1 is owed with no side effect, taking the rest of a burst's data first
      follower_source_rsp = '0;
      follower_source_rsp.w_ready = (write_beats_left_q != '0);
      follower_source_rsp.b_valid = !write_owed_empty && (write_beats_left_q == '0);
      follower_source_rsp.b = '{id: write_owed_head, resp: AxiRespOkay};
      follower_source_rsp.r_valid = !read_owed_empty;
      follower_source_rsp.r = '{
          id: read_owed_head.id,
          data: '0,
          resp: AxiRespOkay,
          last: (read_beat_q == read_owed_head.len)
      };
    end else if (filled_delay_q[StaggerCycles-1]) begin
      // Withhold a B or R that does not answer core 1's oldest owed request. Only a core 1 that
      // has left core 0's path meets one, between the request compare and the squash.
      follower_source_rsp = mirrored_rsp;
      follower_source_rsp.b_valid = mirrored_rsp.b_valid && !write_owed_empty &&
          (mirrored_rsp.b.id == write_owed_head);
      follower_source_rsp.r_valid = mirrored_rsp.r_valid && !read_owed_empty &&
          (mirrored_rsp.r.id == read_owed_head.id);
    end else begin
      // Show nothing left over from split mode or reset while the stagger line fills
      follower_source_rsp = '0;
    end

    // Show a held B or R in place of the source
    follower_rsp = follower_source_rsp;
    if (held_b_valid_q) begin
      follower_rsp.b_valid = 1'b1;
      follower_rsp.b       = held_b_q;
    end
    if (held_r_valid_q) begin
      follower_rsp.r_valid = 1'b1;
      follower_rsp.r       = held_r_q;
    end
    core_axi_rsp_o[Follower] = follower_rsp;
  end

  // Hold a B or R shown to core 1 until core 1 takes it, because the source above changes at a
  // squash, at the hand-over to port 1 and at the restart whether or not a beat is waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_b_valid_q <= 1'b0;
      held_r_valid_q <= 1'b0;
    end else begin
      held_b_valid_q <= follower_rsp.b_valid && !follower_req.b_ready;
      held_r_valid_q <= follower_rsp.r_valid && !follower_req.r_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!held_b_valid_q) begin
      held_b_q <= follower_source_rsp.b;
    end
    if (!held_r_valid_q) begin
      held_r_q <= follower_source_rsp.r;
    end
  end

  // Mark a held beat that port 1 still presents, and one that core 1 is owed in lockstep. Either
  // mark is lost when port 1 stops being the source or lockstep ends, because port 1 and the owed
  // lists are flushed then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_b_port_q <= 1'b0;
      held_b_owed_q <= 1'b0;
      held_r_port_q <= 1'b0;
      held_r_owed_q <= 1'b0;
    end else begin
      held_b_port_q <= port_source && (held_b_port_q || !held_b_valid_q);
      held_b_owed_q <= lockstep && (held_b_owed_q || !held_b_valid_q);
      held_r_port_q <= port_source && (held_r_port_q || !held_r_valid_q);
      held_r_owed_q <= lockstep && (held_r_owed_q || !held_r_valid_q);
    end
  end

  // Report core 1 paid off, so that a mode change cannot drop what it is owed
  assign lockstep_seq_answered_o = read_owed_empty && write_owed_empty &&
      write_beats_left_q == '0 && !held_b_valid_q && !held_r_valid_q;

  assign held_b_foreign = held_b_valid_q && !held_b_port_q;
  assign held_r_foreign = held_r_valid_q && !held_r_port_q;
  assign held_b_unowed = held_b_valid_q && !held_b_owed_q;
  assign held_r_unowed = held_r_valid_q && !held_r_owed_q;

  // Compare core 1's request with core 0's delayed request
  assign compare_enable = lockstep && !squash_any && filled_delay_q[StaggerCycles-1];

  // Feed the compare the self-test words instead while self-test is on
  assign compare_leader = apb_lockstep_selftest_i.enable ? apb_lockstep_selftest_i.leader :
      delayed_req;
  assign compare_follower = apb_lockstep_selftest_i.enable ? apb_lockstep_selftest_i.follower :
      follower_req;
  assign compare_b_valid = apb_lockstep_selftest_i.enable ? apb_lockstep_selftest_i.b_valid :
      mirrored_rsp.b_valid;
  assign compare_r_valid = apb_lockstep_selftest_i.enable ? apb_lockstep_selftest_i.r_valid :
      mirrored_rsp.r_valid;

  srr_request_compare u_compare (
      .leader_i  (compare_leader),
      .follower_i(compare_follower),
      .b_valid_i (compare_b_valid),
      .r_valid_i (compare_r_valid),
      .differ_o  (compare_differ)
  );

  assign mismatch = compare_enable && !apb_lockstep_selftest_i.enable && compare_differ;
  assign lockstep_apb_st_mismatch_o = compare_differ;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q.valid <= mismatch;
      error_q.cause <= mismatch ? ERR_AXI_MISMATCH : ERR_NONE;
      error_q.validated <= 1'b0;
      error_q.uncorrectable <= 1'b0;
      error_q.addr          <= (follower_req.ar_valid || delayed_req.ar_valid) ?
          delayed_req.ar.addr : delayed_req.aw.addr;
      error_q.syndrome <= '0;
    end
  end

  assign lockstep_seq_error_o = error_q;

  // Confirm core 0's reads once core 1's copy has compared equal
  always_comb begin
    read_handshake_pending = leader_read_handshake;
    for (int stage = 0; stage < StaggerCycles - 1; stage++) begin
      read_handshake_pending |= read_handshake_delay_q[stage];
    end
  end

  assign read_confirmed = !read_handshake_delay_q[StaggerCycles-1] ||
      (follower_req.ar_valid && (follower_req.ar == delayed_req.ar));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_seen_q <= 1'b0;
    end else if (!lockstep || seq_lockstep_squash_i[Leader]) begin
      mismatch_seen_q <= 1'b0;
    end else if (mismatch) begin
      mismatch_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_checked_q <= 1'b0;
    end else begin
      device_checked_q <= compare_enable && !read_handshake_pending && read_confirmed &&
          !mismatch && !mismatch_seen_q;
    end
  end

  assign lockstep_port_device_checked_o[Leader] = !lockstep || device_checked_q;
  assign lockstep_port_device_checked_o[Follower] = 1'b1;

  // Push core 1's store handshakes to its pending-store queue in lockstep, leaving out the ones
  // that port 0 answers SLVERR
  assign follower_store_supported = !srr_axi_unsupported(follower_req.aw.len, follower_req.aw.size);
  assign follower_store = lockstep && !squash_any && follower_store_supported &&
      follower_req.aw_valid && follower_req.w_valid && follower_rsp.aw_ready &&
      follower_rsp.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follower_store_valid_q <= 1'b0;
    end else begin
      follower_store_valid_q <= follower_store;
    end
  end

  always_ff @(posedge clk_i) begin
    if (follower_store) begin
      follower_store_q <= '{
          addr: follower_req.aw.addr,
          data: follower_req.w.data,
          strb: follower_req.w.strb
      };
    end
  end

  assign lockstep_commit_store_valid_o[Leader] = port_store_valid_i[Leader];
  assign lockstep_commit_store_o[Leader] = port_store_i[Leader];
  assign lockstep_commit_store_valid_o[Follower] = lockstep ? follower_store_valid_q :
      port_store_valid_i[Follower];
  assign lockstep_commit_store_o[Follower] = lockstep ? follower_store_q : port_store_i[Follower];

endmodule
