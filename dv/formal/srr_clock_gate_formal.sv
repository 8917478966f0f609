// Clock gate for the proofs

// Use the latch form of the gate, which Yosys turns back into an enable on the one clock. With
// enables from rising-edge logic it behaves as the falling-edge flop of the RTL gate.
module srr_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latch;

endmodule
