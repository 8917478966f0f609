// Memory port skid buffer order, hold and progress

`include "srr_formal_defs.svh"

module srr_skid_formal #(
    parameter int unsigned Width = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             mark_i
);

  logic             in_ready_o;
  logic             out_valid_o;
  logic [Width-1:0] out_data_o;

  srr_mem_port_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_data_o (out_data_o),
      .out_ready_i(out_ready_i)
  );

  logic             accept;
  logic             send;
  logic [      1:0] count_q;
  logic             marked_q;
  logic             marked_done_q;
  logic [      1:0] ahead_q;
  logic [Width-1:0] marked_data_q;
  logic             stall_q;
  logic [Width-1:0] stall_data_q;
  logic [      1:0] ready_run_q;

  assign accept = in_valid_i && in_ready_o;
  assign send   = out_valid_o && out_ready_i;

  // Count entries and remember a stalled output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      stall_q <= 1'b0;
      stall_data_q <= '0;
      ready_run_q <= '0;
    end else begin
      count_q <= count_q + 2'(accept) - 2'(send);
      stall_q <= out_valid_o && !out_ready_i;
      stall_data_q <= out_data_o;
      ready_run_q <= out_ready_i ? ((ready_run_q == 2'd2) ? 2'd2 : ready_run_q + 1'b1) : 2'd0;
    end
  end

  // Follow one marked transfer
  srr_formal_tracker #(
      .CountWidth(2),
      .T         (logic [Width-1:0])
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (1'b0),
      .mark_i       (mark_i),
      .push_i       (accept),
      .bypass_i     (1'b0),
      .push_data_i  (in_data_i),
      .pop_i        (send),
      .count_i      (count_q),
      .mark_now_o   (),
      .marked_o     (marked_q),
      .marked_done_o(marked_done_q),
      .ahead_o      (ahead_q),
      .marked_data_o(marked_data_q)
  );

  `SRR_RESET_FIRST(clk_i, rst_ni)

  `SRR_PROVE(skid_count_bound, clk_i, rst_ni, count_q <= 2'd2)
  `SRR_PROVE(skid_valid_count, clk_i, rst_ni, out_valid_o == (count_q != '0))
  `SRR_PROVE(skid_marked_kept, clk_i, rst_ni && marked_q, ahead_q < count_q)
  `SRR_PROVE(skid_marked_order, clk_i, rst_ni && marked_q && send && ahead_q == '0,
             out_data_o == marked_data_q)
  `SRR_PROVE(skid_output_held, clk_i, rst_ni && stall_q, out_valid_o && out_data_o == stall_data_q)
  `SRR_PROVE(skid_progress, clk_i, rst_ni && ready_run_q == 2'd2, in_ready_o)
  `SRR_REACH(skid_full, clk_i, rst_ni, count_q == 2'd2 && marked_q)

endmodule
