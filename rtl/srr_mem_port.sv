// AXI4 memory port

module srr_mem_port
  import srr_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         forward_mem_ar_valid_i,
    input  srr_axi_ax_t  forward_mem_ar_i,
    output logic         mem_forward_ar_ready_o,
    output logic         mem_forward_r_valid_o,
    output srr_axi_r_t   mem_forward_r_o,
    input  logic         forward_mem_r_ready_i,
    input  logic         drain_mem_aw_valid_i,
    input  srr_axi_ax_t  drain_mem_aw_i,
    output logic         mem_drain_aw_ready_o,
    input  logic         drain_mem_w_valid_i,
    input  srr_axi_w_t   drain_mem_w_i,
    output logic         mem_drain_w_ready_o,
    output logic         mem_drain_b_valid_o,
    output srr_axi_b_t   mem_drain_b_o,
    input  logic         drain_mem_b_ready_i,
    input  logic         seq_mem_stop_i,
    output srr_axi_req_t mem_axi_req_o,
    input  srr_axi_rsp_t mem_axi_rsp_i
);

  // Beats of presented AWs not yet sent, at most the outstanding writes and the one presented
  localparam int unsigned CreditWidth = $clog2((DrainOutstanding + 1) * DrainBurstMax + 1);

  logic                   aw_skid_valid;
  logic                   aw_skid_ready;
  logic                   aw_slice_valid;
  logic                   aw_slice_ready;
  logic                   aw_block_q;
  logic                   aw_handshake;
  logic                   aw_valid_q;
  logic                   aw_handshake_q;
  logic                   aw_new;
  logic                   w_slice_valid;
  logic                   w_slice_ready;
  logic                   w_handshake;
  logic [CreditWidth-1:0] aw_new_beats;
  logic [CreditWidth-1:0] w_credit_q;
  logic [CreditWidth-1:0] w_credit_d;
  logic                   w_allowed_q;

  // Hold the drain's AW outside the port while stopped. The stop rises in the cycle of the error
  // flag, and an AW taken in that cycle would reach memory in the next one.
  assign aw_skid_valid = drain_mem_aw_valid_i && !seq_mem_stop_i;
  assign mem_drain_aw_ready_o = aw_skid_ready && !seq_mem_stop_i;

  // Write address
  srr_mem_port_skid #(
      .Width($bits(srr_axi_ax_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_skid_valid),
      .in_data_i  (drain_mem_aw_i),
      .in_ready_o (aw_skid_ready),
      .out_valid_o(aw_slice_valid),
      .out_data_o (mem_axi_req_o.aw),
      .out_ready_i(aw_slice_ready)
  );

  // Present no AW behind one that memory takes in or after a stop cycle. The slice's second
  // entry would otherwise follow it with AWVALID still high, a new write after the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_block_q <= 1'b0;
    end else begin
      aw_block_q <= seq_mem_stop_i && (aw_block_q || !mem_axi_req_o.aw_valid || aw_handshake);
    end
  end

  assign mem_axi_req_o.aw_valid = aw_slice_valid && !aw_block_q;
  assign aw_slice_ready = mem_axi_rsp_i.aw_ready && !aw_block_q;
  assign aw_handshake = mem_axi_req_o.aw_valid && mem_axi_rsp_i.aw_ready;

  // Write data
  srr_mem_port_skid #(
      .Width($bits(srr_axi_w_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (drain_mem_w_valid_i),
      .in_data_i  (drain_mem_w_i),
      .in_ready_o (mem_drain_w_ready_o),
      .out_valid_o(w_slice_valid),
      .out_data_o (mem_axi_req_o.w),
      .out_ready_i(w_slice_ready)
  );

  // Count the beats of every AW presented to memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_handshake_q <= 1'b0;
    end else begin
      aw_valid_q <= mem_axi_req_o.aw_valid;
      aw_handshake_q <= aw_handshake;
    end
  end

  assign aw_new = mem_axi_req_o.aw_valid && (!aw_valid_q || aw_handshake_q);
  assign aw_new_beats = aw_new ? CreditWidth'(mem_axi_req_o.aw.len) + CreditWidth'(1) : '0;
  assign w_handshake = mem_axi_req_o.w_valid && mem_axi_rsp_i.w_ready;
  assign w_credit_d = w_credit_q + aw_new_beats - CreditWidth'(w_handshake);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_credit_q  <= '0;
      w_allowed_q <= 1'b0;
    end else if (aw_new || w_handshake) begin
      w_credit_q  <= w_credit_d;
      w_allowed_q <= w_credit_d != '0;
    end
  end

  // Send a beat only once its AW has been presented, so that the beats of an AW held back by a
  // stop never reach memory. The beats trail their AW by a cycle, as they do from the drain.
  assign mem_axi_req_o.w_valid = w_slice_valid && w_allowed_q;
  assign w_slice_ready = mem_axi_rsp_i.w_ready && w_allowed_q;

  // Write response, every B belongs to the drain
  srr_mem_port_skid #(
      .Width($bits(srr_axi_b_t))
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mem_axi_rsp_i.b_valid),
      .in_data_i  (mem_axi_rsp_i.b),
      .in_ready_o (mem_axi_req_o.b_ready),
      .out_valid_o(mem_drain_b_valid_o),
      .out_data_o (mem_drain_b_o),
      .out_ready_i(drain_mem_b_ready_i)
  );

  // Read address
  srr_mem_port_skid #(
      .Width($bits(srr_axi_ax_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (forward_mem_ar_valid_i),
      .in_data_i  (forward_mem_ar_i),
      .in_ready_o (mem_forward_ar_ready_o),
      .out_valid_o(mem_axi_req_o.ar_valid),
      .out_data_o (mem_axi_req_o.ar),
      .out_ready_i(mem_axi_rsp_i.ar_ready)
  );

  // Read data, every R belongs to forwarding
  srr_mem_port_skid #(
      .Width($bits(srr_axi_r_t))
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mem_axi_rsp_i.r_valid),
      .in_data_i  (mem_axi_rsp_i.r),
      .in_ready_o (mem_axi_req_o.r_ready),
      .out_valid_o(mem_forward_r_valid_o),
      .out_data_o (mem_forward_r_o),
      .out_ready_i(forward_mem_r_ready_i)
  );

endmodule
