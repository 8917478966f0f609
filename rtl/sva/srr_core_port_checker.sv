// Core port assertions

module srr_core_port_checker
  import srr_pkg::*;
#(
    parameter int unsigned WriteResponseDepth = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      enable_i,
    input logic                                      seq_port_squash_i,
    input srr_axi_req_t                              core_port_axi_req_i,
    input srr_axi_rsp_t                              port_core_axi_rsp_o,
    input logic                                      port_journal_req_valid_o,
    input srr_mem_req_t                              port_journal_req_o,
    input logic                                      journal_port_req_ready_i,
    input logic                                      port_journal_store_reserve_o,
    input logic                                      port_commit_store_valid_o,
    input logic                                      queue_push,
    input logic                                      queue_full,
    input logic                                      answer_push,
    input logic                                      answer_full,
    input logic                                      write_response_push,
    input logic                                      write_response_full,
    input logic                                      read_accept,
    input logic                                      read_order_full,
    input logic         [$clog2(LoadsPerCore+1)-1:0] loads_unanswered_q
);

  localparam int unsigned LenPointerWidth = 4;
  localparam int unsigned LenQueueDepth = 2 ** LenPointerWidth;

  // Only the handshake fields of the request are checked
  // verilator lint_off UNUSEDSIGNAL
  srr_axi_req_t                       req;
  // verilator lint_on UNUSEDSIGNAL
  srr_axi_rsp_t                       rsp;
  logic                               disabled;
  logic                               serving;
  logic                               write_handshake;
  logic                               write_response_handshake;
  logic                               read_handshake;
  logic                               read_data_handshake;
  int unsigned                        writes_owed;
  int unsigned                        beats_owed;
  logic         [                7:0] len_queue                [LenQueueDepth];
  logic         [LenPointerWidth-1:0] len_read;
  logic         [LenPointerWidth-1:0] len_write;
  int unsigned                        beat_index;

  assign req = core_port_axi_req_i;
  assign rsp = port_core_axi_rsp_o;
  assign disabled = !enable_i && !seq_port_squash_i;
  assign serving = !disabled;
  assign write_handshake = req.aw_valid && rsp.aw_ready;
  assign write_response_handshake = rsp.b_valid && req.b_ready;
  assign read_handshake = req.ar_valid && rsp.ar_ready;
  assign read_data_handshake = rsp.r_valid && req.r_ready;

  // Track responses owed to the core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_owed <= 0;
      beats_owed  <= 0;
      len_read    <= '0;
      len_write   <= '0;
      beat_index  <= 0;
    end else if (disabled) begin
      writes_owed <= 0;
      beats_owed  <= 0;
      len_read    <= '0;
      len_write   <= '0;
      beat_index  <= 0;
    end else begin
      writes_owed <= writes_owed + 32'(write_handshake) - 32'(write_response_handshake);
      beats_owed <= beats_owed + (read_handshake ? 32'(req.ar.len) + 1 : 0) -
          32'(read_data_handshake);
      if (read_handshake) begin
        len_queue[len_write] <= req.ar.len;
        len_write <= len_write + 1'b1;
      end
      if (read_data_handshake) begin
        if (rsp.r.last) begin
          len_read   <= len_read + 1'b1;
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
    end
  end

  // Every AXI ready is low in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready);

  // One request per cycle, address and data of a write together
  assert_one_request_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp.aw_ready && rsp.ar_ready));

  assert_write_channels_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.aw_ready |-> rsp.w_ready &&
      req.aw_valid && req.w_valid);

  // One B per accepted write, responses held until taken
  assert_write_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.b_valid |-> writes_owed != 0);

  assert_write_response_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_owed <= WriteResponseDepth + 1);

  assert_write_response_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp.b_valid && !req.b_ready) ##1 serving |-> rsp.b_valid && $stable(
      rsp.b
  ));

  // Beats per accepted read, last on the final beat
  assert_read_data_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.r_valid |-> beats_owed != 0);

  assert_read_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.r_valid && beats_owed != 0 |->
      rsp.r.last == (beat_index == 32'(len_queue[len_read])));

  assert_read_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp.r_valid && !req.r_ready) ##1 serving |-> rsp.r_valid && $stable(
      rsp.r
  ));

  // Queues never overflow
  assert_request_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> !queue_full);

  assert_answer_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_push |-> !answer_full);

  assert_write_response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_response_push |-> !write_response_full);

  assert_read_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_accept |-> !read_order_full);

  // Journal request held until taken, no store behind an unanswered load
  assert_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_journal_req_valid_o && !journal_port_req_ready_i) ##1
      (enable_i && !seq_port_squash_i) |->
      port_journal_req_valid_o && $stable(
      port_journal_req_o
  ));

  assert_store_after_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_journal_req_valid_o && port_journal_req_o.write |-> loads_unanswered_q == '0);

  // A burst or a size above one word takes no journal space and no pending-store entry
  assert_store_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_journal_store_reserve_o |->
      write_handshake && req.aw.len == '0 && req.aw.size <= AxiSizeWord);

  assert_store_record_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_commit_store_valid_o |-> $past(
      port_journal_store_reserve_o
  ));

  // No side effect while squashed, nothing at all while disabled
  assert_squash_no_side_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_port_squash_i |->
      !port_journal_store_reserve_o && !port_commit_store_valid_o && !port_journal_req_valid_o);

  assert_disabled_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disabled |->
      !rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready && !rsp.b_valid && !rsp.r_valid &&
      !port_journal_req_valid_o && !port_journal_store_reserve_o);

endmodule
