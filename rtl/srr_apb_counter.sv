// Saturating event counter

module srr_apb_counter #(
    parameter int unsigned Width          = 32,
    parameter int unsigned IncrementWidth = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic [IncrementWidth-1:0] increment_i,
    output logic [         Width-1:0] count_o
);

  logic [  Width:0] sum;
  logic [Width-1:0] count_q;

  // Add with carry out for saturation
  assign sum = {1'b0, count_q} + (Width + 1)'(increment_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (increment_i != '0) begin
      count_q <= sum[Width] ? '1 : sum[Width-1:0];
    end
  end

  assign count_o = count_q;

endmodule
