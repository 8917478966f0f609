// Tag checkers and their reduction for fault simulation

module srr_fault_tag_checks
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned AddressBits  = srr_pkg::WordAddrWidth
) (
    input  srr_word_addr_t                                     entry_word_addr_i,
    input  srr_strb_t                                          entry_mask_i,
    input  logic                                               entry_device_i,
    input  srr_tag_check_t                                     entry_check_i,
    input  logic                                               entry_written_i,
    output logic                                               entry_error_o,
    input  srr_mode_e                                          mode_i,
    input  logic           [JournalDepth-1:0]                  check_error_i,
    input  logic           [JournalDepth-1:0]                  validated_i,
    input  logic           [JournalDepth-1:0][AddressBits-1:0] word_addr_i,
    input  logic           [    NumBanks-1:0]                  bank_closing_i,
    output logic           [ NumContexts-1:0]                  check_open_error_o,
    output logic           [ NumContexts-1:0]                  check_any_entry_error_o,
    output logic           [ NumContexts-1:0][AddressBits-1:0] check_word_addr_o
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

  // Reduce the checks as srr_journal_tags does. The word-address bits are separate cones, so the
  // fault flow builds one and counts it per bit.
  srr_journal_tag_reduce #(
      .JournalDepth(JournalDepth),
      .AddressBits (AddressBits)
  ) u_reduce (
      .mode_i                 (mode_i),
      .check_error_i          (check_error_i),
      .validated_i            (validated_i),
      .word_addr_i            (word_addr_i),
      .bank_closing_i         (bank_closing_i),
      .check_open_error_o     (check_open_error_o),
      .check_any_entry_error_o(check_any_entry_error_o),
      .check_word_addr_o      (check_word_addr_o)
  );

endmodule
