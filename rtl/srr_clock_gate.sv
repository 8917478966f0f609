// Integrated clock gate

module srr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef SRR_USE_MACROS

  sg13g2_lgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(enable_i | test_enable_i),
      .GCLK(clk_o)
  );

`else

  logic enable_q;

  // Sample the enable on the falling edge instead of in a transparent-low latch, so that the
  // elaboration check finds no latch. With enables from rising-edge logic both behave the same.
  always_ff @(negedge clk_i) begin
    enable_q <= enable_i | test_enable_i;
  end

  assign clk_o = clk_i & enable_q;

`endif

endmodule
