// Recovery time assertions

module srr_recovery_checker #(
    parameter int unsigned FlagToRestart = 48
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rollback_error_i,
    input logic restore_done_i,
    input logic escalate_i,
    input logic escalated_i
);

  localparam int unsigned AgeWidth = $clog2(FlagToRestart + 2);

  logic                waiting_q;
  logic [AgeWidth-1:0] age_q;

  // Count from the error flag, one cycle ahead of the report, to the restart of the context's
  // last core. A newer error that rolls back or restarts the restore starts the count again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      age_q <= '0;
    end else if (rollback_error_i) begin
      waiting_q <= 1'b1;
      age_q <= AgeWidth'(2);
    end else begin
      if (restore_done_i || escalate_i || escalated_i) begin
        waiting_q <= 1'b0;
      end
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  a_recovery_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting_q && !rollback_error_i && !escalated_i |->
      age_q < AgeWidth'(FlagToRestart) || restore_done_i);

endmodule
