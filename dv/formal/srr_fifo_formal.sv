// Core port FIFO order and occupancy

`include "srr_formal_defs.svh"

module srr_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i,
    input logic             mark_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [Width-1:0] data_o;
  logic             empty_o;
  logic             full_o;

  srr_core_port_fifo #(
      .Depth(Depth),
      .T    (logic [Width-1:0])
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .full_o (full_o)
  );

  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;
  logic                  marked_q;
  logic                  marked_done_q;
  logic [CountWidth-1:0] ahead_q;
  logic [     Width-1:0] marked_data_q;
  logic                  marked_pop;

  // Accept as the port does: no push when full, no pop when empty, flush wins
  assign push = push_i && !full_o && !flush_i;
  assign pop = pop_i && !empty_o && !flush_i;
  assign marked_pop = marked_q && pop && ahead_q == '0;

  // Count entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Follow one marked entry through the queue
  srr_formal_tracker #(
      .CountWidth(CountWidth),
      .T         (logic [Width-1:0])
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .mark_i       (mark_i),
      .push_i       (push),
      .bypass_i     (1'b0),
      .push_data_i  (data_i),
      .pop_i        (pop),
      .count_i      (count_q),
      .mark_now_o   (),
      .marked_o     (marked_q),
      .marked_done_o(marked_done_q),
      .ahead_o      (ahead_q),
      .marked_data_o(marked_data_q)
  );

  `SRR_RESET_FIRST(clk_i, rst_ni)

  `SRR_PROVE(fifo_count_bound, clk_i, rst_ni, count_q <= CountWidth'(Depth))
  `SRR_PROVE(fifo_empty_flag, clk_i, rst_ni, empty_o == (count_q == '0))
  `SRR_PROVE(fifo_full_flag, clk_i, rst_ni, full_o == (count_q == CountWidth'(Depth)))
  `SRR_PROVE(fifo_marked_kept, clk_i, rst_ni && marked_q, !empty_o && ahead_q < count_q)
  `SRR_PROVE(fifo_marked_order, clk_i, rst_ni && marked_pop, data_o == marked_data_q)
  `SRR_REACH(fifo_marked_behind_full, clk_i, rst_ni, marked_pop && marked_done_q && full_o)

endmodule
