// Lockstep AXI request compare

module srr_request_compare
  import srr_pkg::*;
(
    input  srr_axi_req_t leader_i,
    input  srr_axi_req_t follower_i,
    input  logic         b_valid_i,
    input  logic         r_valid_i,
    output logic         differ_o
);

  logic aw_differ;
  logic w_differ;
  logic ar_differ;
  logic ready_differ;

  // Compare each request channel's payload only behind its valid
  assign aw_differ = (follower_i.aw_valid != leader_i.aw_valid) ||
      (follower_i.aw_valid && (follower_i.aw != leader_i.aw));
  assign w_differ = (follower_i.w_valid != leader_i.w_valid) ||
      (follower_i.w_valid && (follower_i.w != leader_i.w));
  assign ar_differ = (follower_i.ar_valid != leader_i.ar_valid) ||
      (follower_i.ar_valid && (follower_i.ar != leader_i.ar));

  // Compare a response ready only while its response is presented, where it decides the handshake
  assign ready_differ = (b_valid_i && (follower_i.b_ready != leader_i.b_ready)) ||
      (r_valid_i && (follower_i.r_ready != leader_i.r_ready));

  assign differ_o = aw_differ || w_differ || ar_differ || ready_differ;

endmodule
