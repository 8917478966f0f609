// Tag checker for fault simulation

module srr_fault_tag_checks
  import srr_pkg::*;
(
    input  srr_word_addr_t entry_word_addr_i,
    input  srr_strb_t      entry_mask_i,
    input  logic           entry_device_i,
    input  srr_tag_check_t entry_check_i,
    input  logic           entry_written_i,
    output logic           entry_error_o
);

  srr_tag_check_t entry_encoded;

  // Check one entry, as every entry of srr_journal_tags does
  srr_hsiao_enc #(
      .InfoWidth (TagInfoWidth),
      .CheckWidth(TagCheckWidth)
  ) u_check_enc (
      .info_i ({entry_word_addr_i, entry_mask_i, entry_device_i}),
      .check_o(entry_encoded)
  );

  assign entry_error_o = entry_written_i && (entry_encoded != entry_check_i);

endmodule
