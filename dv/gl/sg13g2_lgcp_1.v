// Clock gate cell for Verilator

module sg13g2_lgcp_1 (
    output GCLK,
    input  CLK,
    input  GATE
);

  reg gate_latch;

  // Yosys drops this cell when it reads the Liberty file, because its function is a state
  // table, so the latch and gate of that table are written out here
  always @(*) begin
    if (!CLK) begin
      gate_latch = GATE;
    end
  end

  assign GCLK = CLK & gate_latch;

endmodule
