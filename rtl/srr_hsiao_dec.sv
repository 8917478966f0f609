// Hsiao SEC-DED decoder

module srr_hsiao_dec
  import srr_pkg::*;
#(
    parameter int unsigned InfoWidth  = 32,
    parameter int unsigned CheckWidth = 7
) (
    input  logic           [ InfoWidth-1:0] info_i,
    input  logic           [CheckWidth-1:0] check_i,
    output logic           [ InfoWidth-1:0] info_o,
    output logic           [CheckWidth-1:0] check_o,
    output logic           [CheckWidth-1:0] syndrome_o,
    output srr_ecc_class_e                  ecc_class_o
);

  logic [ InfoWidth-1:0][CheckWidth-1:0] columns;
  logic [CheckWidth-1:0][ InfoWidth-1:0] rows;

  // Select the matrix
  if (InfoWidth == 67 && CheckWidth == 8) begin : g_journal
    assign columns = srr_hsiao_pkg::HsiaoJournalColumns;
    assign rows    = srr_hsiao_pkg::HsiaoJournalRows;
  end else if (InfoWidth == 32 && CheckWidth == 7) begin : g_checkpoint
    assign columns = srr_hsiao_pkg::HsiaoCheckpointColumns;
    assign rows    = srr_hsiao_pkg::HsiaoCheckpointRows;
  end else begin : g_unsupported
    $fatal(1, "srr_hsiao_dec: no Hsiao table for this InfoWidth and CheckWidth");
  end

  logic [ InfoWidth-1:0] info_flip;
  logic [CheckWidth-1:0] check_flip;
  logic                  syndrome_odd;

  // Recompute the check bits
  always_comb begin
    for (int row = 0; row < CheckWidth; row++) begin
      syndrome_o[row] = check_i[row] ^ (^(info_i & rows[row]));
    end
  end

  // Match the syndrome against every column
  always_comb begin
    for (int bit_index = 0; bit_index < InfoWidth; bit_index++) begin
      info_flip[bit_index] = syndrome_o == columns[bit_index];
    end
    for (int bit_index = 0; bit_index < CheckWidth; bit_index++) begin
      check_flip[bit_index] = syndrome_o == CheckWidth'(1 << bit_index);
    end
  end

  assign syndrome_odd = ^syndrome_o;
  assign info_o       = info_i ^ info_flip;
  assign check_o      = check_i ^ check_flip;

  // Classify; an odd syndrome that names no column is a multi-bit error
  always_comb begin
    if (syndrome_o == '0) begin
      ecc_class_o = ECC_CLEAN;
    end else if (syndrome_odd && (|{info_flip, check_flip})) begin
      ecc_class_o = ECC_CORRECTED;
    end else begin
      ecc_class_o = ECC_DOUBLE;
    end
  end

endmodule
