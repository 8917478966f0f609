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

  // No AWVALID rises toward memory once the stop is high
  assert_no_aw_rise_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |=> !$rose(mem_req_i.aw_valid));

  // Nothing is accepted while in reset
  assert_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !mem_req_i.b_ready && !mem_req_i.r_ready &&
                   !drain_aw_ready_i && !drain_w_ready_i && !forward_ar_ready_i);

  assert_valid_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !mem_req_i.aw_valid && !mem_req_i.w_valid &&
                   !mem_req_i.ar_valid && !drain_b_valid_i && !forward_r_valid_i);

endmodule
