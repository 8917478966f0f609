// Pending-store queue order

`include "srr_formal_defs.svh"

module srr_pending_formal
  import srr_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              push_i,
    input srr_store_record_t push_record_i,
    input logic              commit_store_i,
    input srr_word_addr_t    commit_word_addr_i,
    input srr_word_t         commit_data_i,
    input srr_strb_t         commit_strb_i,
    input logic              mark_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [CountWidth-1:0] count_q;
  logic check_error_o;
  logic overflow_o;
  logic empty_o;
  logic push;

  // Never push into a full queue unless a commit takes one out
  assign push = push_i && (count_q != CountWidth'(Depth) || commit_store_i);

  srr_commit_pending_queue #(
      .Depth(Depth)
  ) u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .push_i            (push),
      .push_record_i     (push_record_i),
      .commit_store_i    (commit_store_i),
      .commit_word_addr_i(commit_word_addr_i),
      .commit_data_i     (commit_data_i),
      .commit_strb_i     (commit_strb_i),
      .check_error_o     (check_error_o),
      .overflow_o        (overflow_o),
      .empty_o           (empty_o)
  );

  logic              [CountWidth-1:0] count_d;
  logic                               stored;
  logic                               take;
  logic                               take_stored;
  logic                               keep;
  logic                               marked_q;
  logic                               marked_done_q;
  logic              [CountWidth-1:0] ahead_q;
  srr_store_record_t                  marked_q_record;
  logic                               mark_now;
  logic                               head_marked;
  srr_store_record_t                  head_record;
  srr_word_t                          lanes;
  logic                               head_equal;

  // A commit takes the oldest record, one pushed in the same cycle included
  assign stored = count_q != '0;
  assign take = commit_store_i && (stored || push) && !flush_i;
  assign take_stored = take && stored;
  assign keep = push && !flush_i && !(take && !stored);
  assign count_d = flush_i ? '0 : count_q + CountWidth'(keep) - CountWidth'(take_stored);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Follow one marked record
  assign head_marked = (marked_q && ahead_q == '0) || (mark_now && !stored);
  assign head_record = marked_q ? marked_q_record : push_record_i;

  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_lane
    assign lanes[lane*8+:8] = {8{commit_strb_i[lane]}};
  end

  assign head_equal = head_record.addr[AddrWidth-1:2] == commit_word_addr_i &&
      head_record.strb == commit_strb_i && ((head_record.data ^ commit_data_i) & lanes) == '0;

  srr_formal_tracker #(
      .CountWidth(CountWidth),
      .T         (srr_store_record_t)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .mark_i       (mark_i),
      .push_i       (push),
      .bypass_i     (take && !stored),
      .push_data_i  (push_record_i),
      .pop_i        (take_stored),
      .count_i      (count_q),
      .mark_now_o   (mark_now),
      .marked_o     (marked_q),
      .marked_done_o(marked_done_q),
      .ahead_o      (ahead_q),
      .marked_data_o(marked_q_record)
  );

  `SRR_RESET_FIRST(clk_i, rst_ni)

  `SRR_PROVE(pending_count_bound, clk_i, rst_ni, count_q <= CountWidth'(Depth))
  `SRR_PROVE(pending_no_overflow, clk_i, rst_ni, !overflow_o)
  `SRR_PROVE(pending_empty, clk_i, rst_ni && !flush_i && !check_error_o, empty_o == (count_d == '0))
  `SRR_PROVE(pending_no_record, clk_i, rst_ni && commit_store_i && !flush_i && !stored && !push,
             check_error_o)
  `SRR_PROVE(pending_marked_match, clk_i, rst_ni && commit_store_i && !flush_i && head_marked,
             check_error_o == !head_equal)
  `SRR_PROVE(pending_marked_kept, clk_i, rst_ni && marked_q, ahead_q < count_q)
  `SRR_REACH(pending_marked_deep, clk_i, rst_ni,
             marked_q && ahead_q == CountWidth'(Depth - 1) && commit_store_i)

endmodule
