// Marked item tracker for in-order queues

module srr_formal_tracker #(
    parameter int unsigned CountWidth = 3,
    parameter type         T          = logic
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  mark_i,
    input  logic                  push_i,
    input  logic                  bypass_i,
    input  T                      push_data_i,
    input  logic                  pop_i,
    input  logic [CountWidth-1:0] count_i,
    output logic                  mark_now_o,
    output logic                  marked_o,
    output logic                  marked_done_o,
    output logic [CountWidth-1:0] ahead_o,
    output T                      marked_data_o
);

  logic                  marked_q;
  logic                  marked_done_q;
  logic [CountWidth-1:0] ahead_q;
  T                      marked_data_q;

  // Mark the first pushed item that the stimulus picks
  assign mark_now_o = mark_i && !marked_q && !marked_done_q && push_i && !flush_i;

  // Count down the items ahead of it; a bypassed item never enters the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      marked_done_q <= 1'b0;
      ahead_q <= '0;
      marked_data_q <= '0;
    end else if (flush_i) begin
      marked_q <= 1'b0;
    end else if (mark_now_o) begin
      marked_q <= !bypass_i;
      marked_done_q <= 1'b1;
      ahead_q <= count_i - CountWidth'(pop_i);
      marked_data_q <= push_data_i;
    end else if (marked_q && pop_i) begin
      if (ahead_q == '0) begin
        marked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  assign marked_o = marked_q;
  assign marked_done_o = marked_done_q;
  assign ahead_o = ahead_q;
  assign marked_data_o = marked_data_q;

endmodule
