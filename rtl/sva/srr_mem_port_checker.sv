// Memory port checker

module srr_mem_port_checker
  import srr_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         forward_ar_valid_i,
    input srr_axi_ax_t  forward_ar_i,
    input logic         forward_ar_ready_i,
    input logic         forward_r_valid_i,
    input srr_axi_r_t   forward_r_i,
    input logic         forward_r_ready_i,
    input logic         drain_aw_valid_i,
    input srr_axi_ax_t  drain_aw_i,
    input logic         drain_aw_ready_i,
    input logic         drain_w_valid_i,
    input srr_axi_w_t   drain_w_i,
    input logic         drain_w_ready_i,
    input logic         drain_b_valid_i,
    input srr_axi_b_t   drain_b_i,
    input logic         drain_b_ready_i,
    input logic         stop_i,
    input srr_axi_req_t mem_req_i,
    input srr_axi_rsp_t mem_rsp_i
);

  localparam int unsigned NumChannels = 5;
  localparam int unsigned ChannelAw = 0;
  localparam int unsigned ChannelW = 1;
  localparam int unsigned ChannelB = 2;
  localparam int unsigned ChannelAr = 3;
  localparam int unsigned ChannelR = 4;
  localparam int unsigned SkidDepth = 2;

  logic [NumChannels-1:0]      handshake_in;
  logic [NumChannels-1:0]      handshake_out;
  logic [NumChannels-1:0][2:0] held_q;

  // Running beat counts wrap, and only their difference is compared
  localparam int unsigned BeatWidth = 16;

  logic                        aw_new;
  logic                        aw_valid_q;
  logic                        aw_handshake_q;
  logic signed [BeatWidth-1:0] aw_beats;
  logic        [BeatWidth-1:0] aw_beats_taken_q;
  logic        [BeatWidth-1:0] w_beats_taken_q;
  logic signed [BeatWidth-1:0] w_beats_ahead;

  property stable_until_ready(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // Handshakes on either side of each buffer
  assign handshake_in[ChannelAw]  = drain_aw_valid_i && drain_aw_ready_i;
  assign handshake_out[ChannelAw] = mem_req_i.aw_valid && mem_rsp_i.aw_ready;
  assign handshake_in[ChannelW]   = drain_w_valid_i && drain_w_ready_i;
  assign handshake_out[ChannelW]  = mem_req_i.w_valid && mem_rsp_i.w_ready;
  assign handshake_in[ChannelB]   = mem_rsp_i.b_valid && mem_req_i.b_ready;
  assign handshake_out[ChannelB]  = drain_b_valid_i && drain_b_ready_i;
  assign handshake_in[ChannelAr]  = forward_ar_valid_i && forward_ar_ready_i;
  assign handshake_out[ChannelAr] = mem_req_i.ar_valid && mem_rsp_i.ar_ready;
  assign handshake_in[ChannelR]   = mem_rsp_i.r_valid && mem_req_i.r_ready;
  assign handshake_out[ChannelR]  = forward_r_valid_i && forward_r_ready_i;

  // Count transfers held in each buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        held_q[channel] <= held_q[channel] + 3'(handshake_in[channel]) - 3'(handshake_out[channel]);
      end
    end
  end

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    assert_held_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[channel] <= 3'(SkidDepth));

    assert_nothing_out_of_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake_out[channel] |-> held_q[channel] != '0);
  end

  // Stability toward memory
  assert_mem_aw_stable :
  assert property (stable_until_ready(mem_req_i.aw_valid, mem_rsp_i.aw_ready, mem_req_i.aw));

  assert_mem_w_stable :
  assert property (stable_until_ready(mem_req_i.w_valid, mem_rsp_i.w_ready, mem_req_i.w));

  assert_mem_ar_stable :
  assert property (stable_until_ready(mem_req_i.ar_valid, mem_rsp_i.ar_ready, mem_req_i.ar));

  assert_mem_b_stable :
  assert property (stable_until_ready(mem_rsp_i.b_valid, mem_req_i.b_ready, mem_rsp_i.b));

  assert_mem_r_stable :
  assert property (stable_until_ready(mem_rsp_i.r_valid, mem_req_i.r_ready, mem_rsp_i.r));

  // Stability toward the units
  assert_drain_aw_stable :
  assert property (stable_until_ready(drain_aw_valid_i, drain_aw_ready_i, drain_aw_i));

  assert_drain_w_stable :
  assert property (stable_until_ready(drain_w_valid_i, drain_w_ready_i, drain_w_i));

  assert_drain_b_stable :
  assert property (stable_until_ready(drain_b_valid_i, drain_b_ready_i, drain_b_i));

  assert_forward_ar_stable :
  assert property (stable_until_ready(forward_ar_valid_i, forward_ar_ready_i, forward_ar_i));

  assert_forward_r_stable :
  assert property (stable_until_ready(forward_r_valid_i, forward_r_ready_i, forward_r_i));

  // No AW is presented to memory after a stop cycle, neither by a rising AWVALID nor behind an AW
  // that memory takes with AWVALID staying high
  assign aw_new = mem_req_i.aw_valid && (!aw_valid_q || aw_handshake_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_handshake_q <= 1'b0;
    end else begin
      aw_valid_q <= mem_req_i.aw_valid;
      aw_handshake_q <= handshake_out[ChannelAw];
    end
  end

  assert_no_aw_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |=> !aw_new);

  // Memory gets no W beat beyond the beats of the AWs presented to it
  assign aw_beats = mem_req_i.aw_valid ? BeatWidth'(mem_req_i.aw.len) + BeatWidth'(1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_beats_taken_q <= '0;
      w_beats_taken_q  <= '0;
    end else begin
      if (handshake_out[ChannelAw]) begin
        aw_beats_taken_q <= aw_beats_taken_q + aw_beats;
      end
      if (handshake_out[ChannelW]) begin
        w_beats_taken_q <= w_beats_taken_q + BeatWidth'(1);
      end
    end
  end

  assign w_beats_ahead = w_beats_taken_q - aw_beats_taken_q;

  assert_w_behind_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake_out[ChannelW] |-> w_beats_ahead < aw_beats);

  // Nothing is accepted while in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !mem_req_i.b_ready && !mem_req_i.r_ready &&
                   !drain_aw_ready_i && !drain_w_ready_i && !forward_ar_ready_i);

  assert_valid_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !mem_req_i.aw_valid && !mem_req_i.w_valid &&
                   !mem_req_i.ar_valid && !drain_b_valid_i && !forward_r_valid_i);

endmodule
