// Hsiao SEC-DED encoder

module srr_hsiao_enc #(
    parameter int unsigned InfoWidth  = 32,
    parameter int unsigned CheckWidth = 7
) (
    input  logic [ InfoWidth-1:0] info_i,
    output logic [CheckWidth-1:0] check_o
);

  logic [CheckWidth-1:0][InfoWidth-1:0] rows;

  // Select the parity-check rows
  if (InfoWidth == 67 && CheckWidth == 8) begin : g_journal
    assign rows = srr_hsiao_pkg::HsiaoJournalRows;
  end else if (InfoWidth == 32 && CheckWidth == 7) begin : g_checkpoint
    assign rows = srr_hsiao_pkg::HsiaoCheckpointRows;
  end else if (InfoWidth == 35 && CheckWidth == 7) begin : g_tag
    assign rows = srr_hsiao_pkg::HsiaoTagRows;
  end else begin : g_unsupported
    $fatal(1, "srr_hsiao_enc: no Hsiao table for this InfoWidth and CheckWidth");
  end

  // Compute one check bit per row
  always_comb begin
    for (int row = 0; row < CheckWidth; row++) begin
      check_o[row] = ^(info_i & rows[row]);
    end
  end

endmodule
