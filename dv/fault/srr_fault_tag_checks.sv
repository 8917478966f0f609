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
    input  logic           [ NumContexts-1:0]                  closing_i,
    output logic           [ NumContexts-1:0]                  check_open_error_o,
    output logic           [ NumContexts-1:0]                  check_any_entry_error_o,
    output logic           [ NumContexts-1:0][AddressBits-1:0] check_word_addr_o
);

  localparam int unsigned Rows = JournalDepth / NumBanks;

  srr_tag_check_t                                 entry_encoded;
  logic           [NumBanks-1:0]                  bank_check_open;
  logic           [NumBanks-1:0]                  bank_check_any;
  logic           [NumBanks-1:0][AddressBits-1:0] bank_check_word_addr;

  // Check one entry, as every entry of srr_journal_tags does
  srr_hsiao_enc #(
      .InfoWidth (TagInfoWidth),
      .CheckWidth(TagCheckWidth)
  ) u_check_enc (
      .info_i ({entry_word_addr_i, entry_mask_i, entry_device_i}),
      .check_o(entry_encoded)
  );

  assign entry_error_o = entry_written_i && (entry_encoded != entry_check_i);

  // Reduce the checks per bank and give each ring its banks. This restates the reduction of
  // srr_journal_tags, which has no module of its own, and must follow every change there. The
  // word-address bits are separate cones, so the fault flow builds one and counts it per bit.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_reduce
    logic [Rows-1:0] bank_check_error;
    logic [Rows-1:0] bank_validated;
    logic            bank_closing;

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign bank_check_error[row] = check_error_i[row*NumBanks+bank];
      assign bank_validated[row]   = validated_i[row*NumBanks+bank];
    end

    assign bank_closing = (mode_i == MODE_SPLIT) ? closing_i[bank] : closing_i[0];
    assign bank_check_open[bank] = |(bank_check_error & ~bank_validated) && !bank_closing;
    assign bank_check_any[bank] = |bank_check_error;

    for (genvar bit_index = 0; bit_index < AddressBits; bit_index++) begin : g_address
      logic [Rows-1:0] address_bit;
      for (genvar row = 0; row < Rows; row++) begin : g_row
        assign address_bit[row] = word_addr_i[row*NumBanks+bank][bit_index];
      end
      assign bank_check_word_addr[bank][bit_index] = |(bank_check_error & address_bit);
    end
  end

  always_comb begin
    if (mode_i == MODE_SPLIT) begin
      check_open_error_o = bank_check_open;
      check_any_entry_error_o = bank_check_any;
      check_word_addr_o = bank_check_word_addr;
    end else begin
      check_open_error_o = {1'b0, |bank_check_open};
      check_any_entry_error_o = {1'b0, |bank_check_any};
      check_word_addr_o[0] = bank_check_word_addr[0] | bank_check_word_addr[1];
      check_word_addr_o[1] = '0;
    end
  end

endmodule
