// Free-output checkpoint file for the proofs

// Every read returns any code word and the select, dirty and write flags take any value, so a
// proof of the restore timing holds whatever the file holds
module srr_checkpoint_file
  import srr_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  srr_commit_t                                                 commit_i,
    input  logic                                                        vp_i,
    input  logic                                                        discard_i,
    input  logic                                                        boot_i,
    input  srr_addr_t                                                   boot_pc_i,
    input  logic        [                1:0]                           writeback_valid_i,
    input  logic        [                1:0][$clog2(RestoreBeats)-1:0] writeback_pair_i,
    input  logic        [                1:0]                           writeback_slot_i,
    input  logic        [                1:0][ CheckpointCodeWidth-1:0] writeback_code_i,
    input  logic        [                1:0][$clog2(RestoreBeats)-1:0] read_pair_i,
    input  logic        [                1:0]                           read_slot_i,
    output logic        [                1:0][ CheckpointCodeWidth-1:0] read_code_o,
    output logic        [CheckpointWords-1:0]                           select_o,
    output logic        [CheckpointWords-1:0]                           dirty_o,
    output logic        [CheckpointWords-1:0][                     1:0] slot_write_o,
    output logic                                                        initialized_o
);

  (* anyseq *) logic [1:0][CheckpointCodeWidth-1:0] read_code;
  (* anyseq *) logic [CheckpointWords-1:0] select;
  (* anyseq *) logic [CheckpointWords-1:0] dirty;
  (* anyseq *) logic [CheckpointWords-1:0][1:0] slot_write;
  (* anyseq *) logic initialized;

  assign read_code_o = read_code;
  assign select_o = select;
  assign dirty_o = dirty;
  assign slot_write_o = slot_write;
  assign initialized_o = initialized;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, commit_i, vp_i, discard_i, boot_i, boot_pc_i,
                           writeback_valid_i, writeback_pair_i, writeback_slot_i,
                           writeback_code_i, read_pair_i, read_slot_i};

endmodule
