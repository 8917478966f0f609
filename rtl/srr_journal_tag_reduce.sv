// Journal tag error reduction

module srr_journal_tag_reduce
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned AddressBits  = srr_pkg::WordAddrWidth
) (
    input  srr_mode_e                                     mode_i,
    input  logic      [JournalDepth-1:0]                  check_error_i,
    input  logic      [JournalDepth-1:0]                  validated_i,
    input  logic      [JournalDepth-1:0][AddressBits-1:0] word_addr_i,
    input  logic      [    NumBanks-1:0]                  bank_closing_i,
    output logic      [ NumContexts-1:0]                  check_open_error_o,
    output logic      [ NumContexts-1:0]                  check_any_entry_error_o,
    output logic      [ NumContexts-1:0][AddressBits-1:0] check_word_addr_o
);

  localparam int unsigned Rows = JournalDepth / NumBanks;

  logic [NumBanks-1:0]                  bank_check_open;
  logic [NumBanks-1:0]                  bank_check_any;
  logic [NumBanks-1:0][AddressBits-1:0] bank_check_word_addr;

  // Reduce the checks per bank with OR trees. Several failing entries OR their addresses
  // together, while one upset names its entry. An unvalidated entry of a closing bank belongs to
  // the closing epoch, so its error is not reported as open.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [Rows-1:0] bank_check_error;
    logic [Rows-1:0] bank_validated;

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign bank_check_error[row] = check_error_i[row*NumBanks+bank];
      assign bank_validated[row]   = validated_i[row*NumBanks+bank];
    end

    assign bank_check_open[bank] = |(bank_check_error & ~bank_validated) && !bank_closing_i[bank];
    assign bank_check_any[bank]  = |bank_check_error;

    for (genvar bit_index = 0; bit_index < AddressBits; bit_index++) begin : g_address
      logic [Rows-1:0] address_bit;
      for (genvar row = 0; row < Rows; row++) begin : g_row
        assign address_bit[row] = word_addr_i[row*NumBanks+bank][bit_index];
      end
      assign bank_check_word_addr[bank][bit_index] = |(bank_check_error & address_bit);
    end
  end

  // Give lockstep ring 0 both banks and split ring r bank r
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
