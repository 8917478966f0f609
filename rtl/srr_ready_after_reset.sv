// Ready after reset

module srr_ready_after_reset (
    input  logic clk_i,
    input  logic rst_ni,
    output logic ready_o
);

  logic ready_q;

  // Rise at the first edge after reset and stay high, so no transfer meets the logic in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;

endmodule
