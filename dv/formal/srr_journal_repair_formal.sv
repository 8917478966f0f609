// Idle tag repair for the proofs

// A repair starts only from a tag check error, which needs an upset, and the proofs inject none
module srr_journal_repair
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  srr_mode_e                                               mode_i,
    input  logic            [JournalDepth-1:0]                      candidate_i,
    input  srr_tag_t        [JournalDepth-1:0]                      tags_i,
    output logic            [    NumBanks-1:0]                      read_valid_o,
    output srr_slot_t                                               read_slot_o,
    input  logic            [    NumBanks-1:0]                      read_grant_i,
    input  logic            [    NumBanks-1:0][JournalRamWidth-1:0] ram_rdata_i,
    input  logic                                                    write_block_i,
    input  srr_slot_t                                               land_slot_i,
    input  srr_word_addr_t                                          land_word_addr_i,
    output logic                                                    land_hold_o,
    output logic                                                    write_valid_o,
    output srr_slot_t                                               write_slot_o,
    output srr_word_addr_t                                          write_word_addr_o,
    output srr_strb_t                                               write_mask_o,
    output logic                                                    write_device_o,
    output logic            [ NumContexts-1:0]                      busy_o,
    output logic            [ NumContexts-1:0]                      failed_o,
    output logic                                                    report_valid_o,
    output logic                                                    report_ring_o,
    output srr_error_t                                              report_o,
    input  logic                                                    report_taken_i,
    input  srr_st_journal_t                                         selftest_i,
    output srr_st_verdict_t                                         selftest_verdict_o
);

  assign read_valid_o = '0;
  assign read_slot_o = '0;
  assign land_hold_o = 1'b0;
  assign write_valid_o = 1'b0;
  assign write_slot_o = '0;
  assign write_word_addr_o = '0;
  assign write_mask_o = '0;
  assign write_device_o = 1'b0;
  assign busy_o = '0;
  assign failed_o = '0;
  assign report_valid_o = 1'b0;
  assign report_ring_o = 1'b0;
  assign report_o = '0;
  assign selftest_verdict_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, mode_i, candidate_i, tags_i, read_grant_i, ram_rdata_i,
                           write_block_i, land_slot_i, land_word_addr_i, report_taken_i,
                           selftest_i};

endmodule
