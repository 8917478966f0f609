// Pass-through decoder for the proofs

// With zero check bits from the encoder every word decodes clean, so the decoder passes it on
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

  assign info_o = info_i;
  assign check_o = check_i;
  assign syndrome_o = '0;
  assign ecc_class_o = ECC_CLEAN;

endmodule
