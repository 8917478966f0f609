// Self-test checkers for fault simulation

module srr_fault_checkers
  import srr_pkg::*;
#(
    parameter int unsigned NumJournal    = 5,
    parameter int unsigned NumCheckpoint = 4
) (
    input  logic              [   NumJournal-1:0][   JournalCodeWidth-1:0] journal_code_i,
    input  srr_journal_info_t                                              journal_pattern_i,
    input  logic              [NumCheckpoint-1:0][CheckpointCodeWidth-1:0] checkpoint_code_i,
    input  srr_word_t                                                      checkpoint_pattern_i,
    input  srr_commit_t                                                    compare_leader_i,
    input  srr_commit_t                                                    compare_follower_i,
    input  srr_axi_req_t                                                   request_leader_i,
    input  srr_axi_req_t                                                   request_follower_i,
    input  logic                                                           request_b_valid_i,
    input  logic                                                           request_r_valid_i,
    output srr_st_verdict_t   [   NumJournal-1:0]                          journal_verdict_o,
    output srr_st_verdict_t   [NumCheckpoint-1:0]                          checkpoint_verdict_o,
    output logic                                                           compare_mismatch_o,
    output logic                                                           request_mismatch_o
);

  // Journal decoders: forwarding banks 0 and 1, drain banks 0 and 1, merge, tag repair
  for (genvar index = 0; index < NumJournal; index++) begin : g_journal
    srr_journal_code_t                         code;
    srr_journal_info_t                         info;
    logic              [JournalCheckWidth-1:0] check;
    logic              [JournalCheckWidth-1:0] syndrome;
    srr_ecc_class_e                            ecc_class;

    assign code = journal_code_i[index];

    srr_hsiao_dec #(
        .InfoWidth (JournalInfoWidth),
        .CheckWidth(JournalCheckWidth)
    ) u_decoder (
        .info_i     (code.info),
        .check_i    (code.check),
        .info_o     (info),
        .check_o    (check),
        .syndrome_o (syndrome),
        .ecc_class_o(ecc_class)
    );

    assign journal_verdict_o[index] = '{
            ecc_class: ecc_class,
            data_match: info == journal_pattern_i,
            syndrome: syndrome
        };
  end

  // Checkpoint decoders: words a and b of files 0 and 1, check bits above the data
  for (genvar index = 0; index < NumCheckpoint; index++) begin : g_checkpoint
    srr_word_t                                 info;
    logic           [CheckpointCheckWidth-1:0] check;
    logic           [CheckpointCheckWidth-1:0] syndrome;
    srr_ecc_class_e                            ecc_class;

    srr_hsiao_dec #(
        .InfoWidth (DataWidth),
        .CheckWidth(CheckpointCheckWidth)
    ) u_decoder (
        .info_i     (checkpoint_code_i[index][DataWidth-1:0]),
        .check_i    (checkpoint_code_i[index][CheckpointCodeWidth-1:DataWidth]),
        .info_o     (info),
        .check_o    (check),
        .syndrome_o (syndrome),
        .ecc_class_o(ecc_class)
    );

    assign checkpoint_verdict_o[index] = '{
            ecc_class: ecc_class,
            data_match: info == checkpoint_pattern_i,
            syndrome: JournalCheckWidth'(syndrome)
        };
  end

  // Lockstep commit comparator
  srr_commit_compare u_compare (
      .leader_i  (compare_leader_i),
      .follower_i(compare_follower_i),
      .differ_o  (compare_mismatch_o)
  );

  // Lockstep AXI request compare
  srr_request_compare u_request_compare (
      .leader_i  (request_leader_i),
      .follower_i(request_follower_i),
      .b_valid_i (request_b_valid_i),
      .r_valid_i (request_r_valid_i),
      .differ_o  (request_mismatch_o)
  );

endmodule
