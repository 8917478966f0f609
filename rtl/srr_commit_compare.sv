// Lockstep commit record compare

module srr_commit_compare
  import srr_pkg::*;
(
    input  srr_commit_t leader_i,
    input  srr_commit_t follower_i,
    output logic        differ_o
);

  // Compare the payload only behind a valid record
  assign differ_o = (leader_i.valid != follower_i.valid) ||
      (leader_i.valid && (leader_i != follower_i));

endmodule
