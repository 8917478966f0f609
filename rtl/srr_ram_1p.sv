// Single-port RAM wrapper

module srr_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 40
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef SRR_USE_MACROS

  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = 6;

  // Use the low rows of the macro for a shallower journal
  if (Depth > MacroDepth || Width > MacroWidth) begin : g_unsupported
    $fatal(1, "srr_ram_1p: only up to 64 words of up to 64 bits map onto the macro");
  end

  logic [MacroWidth-1:0] macro_wdata;
  logic [MacroWidth-1:0] macro_bit_mask;
  logic [MacroWidth-1:0] macro_rdata;

  assign macro_wdata    = MacroWidth'(wdata_i);
  assign macro_bit_mask = {{(MacroWidth - Width) {1'b0}}, {Width{1'b1}}};
  assign rdata_o        = macro_rdata[Width-1:0];

  // Tie the BIST port off and keep the recommended delay setting
  RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (req_i),
      .A_WEN      (req_i & write_i),
      .A_REN      (req_i & ~write_i),
      .A_ADDR     (MacroAddrWidth'(addr_i)),
      .A_DIN      (macro_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_rdata),
      .A_BM       (macro_bit_mask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

`else

  logic [Width-1:0] memory      [Depth];
  logic [Width-1:0] read_data_q;

  // Model the array; read data holds until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && write_i) begin
      memory[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      read_data_q <= memory[addr_i];
    end
  end

  assign rdata_o = read_data_q;

`endif

endmodule
