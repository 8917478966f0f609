// Lockstep AXI assertions

module srr_lockstep_axi_checker
  import srr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input srr_mode_e                        cfg_mode_i,
    input srr_axi_req_t [     NumCores-1:0] core_axi_req_i,
    input srr_axi_rsp_t [     NumCores-1:0] core_axi_rsp_o,
    input srr_axi_req_t [     NumCores-1:0] port_axi_req_o,
    input srr_axi_rsp_t [     NumCores-1:0] port_axi_rsp_i,
    input logic         [     NumCores-1:0] port_enable_o,
    input logic         [     NumCores-1:0] seq_lockstep_squash_i,
    input logic                             follower_commit_store_valid,
    input logic                             lockstep_error_valid,
    input logic                             selftest_enable,
    input logic         [StaggerCycles-1:0] filled_delay_q,
    input logic                             follower_read_request,
    input logic                             follower_write_request,
    input logic                             read_owed_full,
    input logic                             write_owed_full,
    input logic                             read_owed_empty,
    input logic                             write_owed_empty,
    input logic                             own_port,
    input logic                             held_b_foreign,
    input logic                             held_r_foreign,
    input logic                             held_b_unowed,
    input logic                             held_r_unowed
);

  logic                             lockstep;
  int unsigned                      writes_owed               [NumCores];
  int unsigned                      reads_owed                [NumCores];
  logic         [StaggerCycles-1:0] leader_b_ready_q;
  logic         [StaggerCycles-1:0] leader_r_ready_q;
  logic         [StaggerCycles-1:0] leader_b_valid_q;
  logic         [StaggerCycles-1:0] leader_r_valid_q;
  srr_axi_rsp_t                     split_follower_rsp;
  srr_axi_req_t                     split_follower_req;
  logic                             follower_off_path_q;
  logic                             follower_store_expected_q;

  assign lockstep = (cfg_mode_i == MODE_LOCKSTEP);

  // Count the responses each core is owed at the block's core side, across every mode change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int core = 0; core < NumCores; core++) begin
        writes_owed[core] <= 0;
        reads_owed[core]  <= 0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        writes_owed[core] <= writes_owed[core] +
            32'(core_axi_req_i[core].aw_valid && core_axi_rsp_o[core].aw_ready) -
            32'(core_axi_rsp_o[core].b_valid && core_axi_req_i[core].b_ready);
        reads_owed[core] <= reads_owed[core] +
            32'(core_axi_req_i[core].ar_valid && core_axi_rsp_o[core].ar_ready) -
            32'(core_axi_rsp_o[core].r_valid && core_axi_req_i[core].r_ready &&
                core_axi_rsp_o[core].r.last);
      end
    end
  end

  // A B or R goes only to a core that has a write or read of its own outstanding
  for (genvar core = 0; core < NumCores; core++) begin : g_owed
    assert_write_response_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_axi_rsp_o[core].b_valid |-> writes_owed[core] != 0);

    assert_read_data_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_axi_rsp_o[core].r_valid |-> reads_owed[core] != 0);
  end

  // A B or R shown to a core stays unchanged until the core takes it
  for (genvar core = 0; core < NumCores; core++) begin : g_stable
    assert_write_response_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_axi_rsp_o[core].b_valid && !core_axi_req_i[core].b_ready |=>
        core_axi_rsp_o[core].b_valid && $stable(
        core_axi_rsp_o[core].b
    ));

    assert_read_data_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_axi_rsp_o[core].r_valid && !core_axi_req_i[core].r_ready |=>
        core_axi_rsp_o[core].r_valid && $stable(
        core_axi_rsp_o[core].r
    ));
  end

  // Note when core 1's BREADY or RREADY leaves core 0's of two cycles earlier. Core 1 then keeps
  // a beat it holds back after core 0 took it, so the mirror checks pause until the squash.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_b_ready_q    <= '0;
      leader_r_ready_q    <= '0;
      leader_b_valid_q    <= '0;
      leader_r_valid_q    <= '0;
      follower_off_path_q <= 1'b0;
    end else begin
      leader_b_ready_q <= {leader_b_ready_q[StaggerCycles-2:0], core_axi_req_i[0].b_ready};
      leader_r_ready_q <= {leader_r_ready_q[StaggerCycles-2:0], core_axi_req_i[0].r_ready};
      leader_b_valid_q <= {leader_b_valid_q[StaggerCycles-2:0], port_axi_rsp_i[0].b_valid};
      leader_r_valid_q <= {leader_r_valid_q[StaggerCycles-2:0], port_axi_rsp_i[0].r_valid};

      // Count a ready difference only while its mirrored beat is valid, as the request compare does
      if (!lockstep || seq_lockstep_squash_i[1]) begin
        follower_off_path_q <= 1'b0;
      end else if (filled_delay_q[StaggerCycles-1] &&
                   ((leader_b_valid_q[StaggerCycles-1] &&
                     core_axi_req_i[1].b_ready != leader_b_ready_q[StaggerCycles-1]) ||
                    (leader_r_valid_q[StaggerCycles-1] &&
                     core_axi_req_i[1].r_ready != leader_r_ready_q[StaggerCycles-1]))) begin
        follower_off_path_q <= 1'b1;
      end
    end
  end

  // Every AXI ready toward the cores is low in reset
  for (genvar core = 0; core < NumCores; core++) begin : g_reset
    assert_ready_low_in_reset :
    assert property (@(posedge clk_i) !rst_ni |->
        !core_axi_rsp_o[core].aw_ready && !core_axi_rsp_o[core].w_ready &&
        !core_axi_rsp_o[core].ar_ready);
  end

  // Port enables follow the mode
  assert_port_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_enable_o == (lockstep ? NumCores'(1) : '1));

  // Leave out the response valids, and the payload of a beat core 1 holds from outside lockstep
  function automatic srr_axi_rsp_t mirror_view(srr_axi_rsp_t rsp, logic hide_b, logic hide_r);
    srr_axi_rsp_t result;
    result = rsp;
    result.b_valid = 1'b0;
    result.r_valid = 1'b0;
    if (hide_b) result.b = '0;
    if (hide_r) result.r = '0;
    return result;
  endfunction

  // Mirror delay exact, a B or R passed only if core 1 is owed it
  assert_mirror_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && !seq_lockstep_squash_i[1] && filled_delay_q[StaggerCycles-1] &&
      !follower_off_path_q |->
      mirror_view(
      core_axi_rsp_o[1], held_b_unowed, held_r_unowed
  ) == mirror_view(
      $past(port_axi_rsp_i[0], StaggerCycles), held_b_unowed, held_r_unowed
  ));

  assert_mirror_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && !seq_lockstep_squash_i[1] && filled_delay_q[StaggerCycles-1] &&
      !follower_off_path_q |->
      (!core_axi_rsp_o[1].b_valid || held_b_unowed ||
       $past(
      port_axi_rsp_i[0].b_valid, StaggerCycles
  )) && (!core_axi_rsp_o[1].r_valid || held_r_unowed || $past(
      port_axi_rsp_i[0].r_valid, StaggerCycles
  )));

  // Core 1 sees nothing of port 1 in lockstep unless squashed
  assert_follower_port_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && !seq_lockstep_squash_i[1] |-> port_axi_req_o[1] == '0);

  // A self-test mismatch never reaches recovery
  assert_selftest_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_enable |=> !lockstep_error_valid);

  // Split mode passes both cores straight through, except a beat core 1 holds from lockstep
  always_comb begin
    split_follower_rsp = port_axi_rsp_i[1];
    split_follower_req = core_axi_req_i[1];
    if (held_b_foreign) begin
      split_follower_rsp.b_valid = 1'b1;
      split_follower_rsp.b       = core_axi_rsp_o[1].b;
      split_follower_req.b_ready = 1'b0;
    end
    if (held_r_foreign) begin
      split_follower_rsp.r_valid = 1'b1;
      split_follower_rsp.r       = core_axi_rsp_o[1].r;
      split_follower_req.r_ready = 1'b0;
    end
  end

  assert_split_pass_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lockstep |->
      core_axi_rsp_o[0] == port_axi_rsp_i[0] && port_axi_req_o[0] == core_axi_req_i[0] &&
      core_axi_rsp_o[1] == split_follower_rsp && port_axi_req_o[1] == split_follower_req);

  // A held beat from lockstep is kept in split mode until core 1 takes it
  assert_split_held_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lockstep && held_b_foreign && !core_axi_req_i[1].b_ready |=>
      core_axi_rsp_o[1].b_valid && $stable(
      core_axi_rsp_o[1].b
  ));

  assert_split_held_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lockstep && held_r_foreign && !core_axi_req_i[1].r_ready |=>
      core_axi_rsp_o[1].r_valid && $stable(
      core_axi_rsp_o[1].r
  ));

  // Owed-response tracking never overflows
  assert_read_owed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && follower_read_request |-> !read_owed_full);

  assert_write_owed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && follower_write_request |-> !write_owed_full);

  // A squashed core 1 takes no new request until it is handed to its own port with nothing owed
  assert_no_request_while_paying :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && seq_lockstep_squash_i[1] && !own_port |->
      !core_axi_rsp_o[1].aw_ready && !core_axi_rsp_o[1].ar_ready);

  assert_nothing_owed_at_hand_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      own_port
  ) |-> read_owed_empty && write_owed_empty);

  // Core 1's pending-store queue takes exactly its single word-sized stores outside a squash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follower_store_expected_q <= 1'b0;
    end else begin
      follower_store_expected_q <= lockstep && !(|seq_lockstep_squash_i) &&
          core_axi_req_i[1].aw_valid && core_axi_rsp_o[1].aw_ready &&
          core_axi_req_i[1].w_valid && core_axi_rsp_o[1].w_ready &&
          core_axi_req_i[1].aw.len == '0 && core_axi_req_i[1].aw.size <= AxiSizeWord;
    end
  end

  assert_follower_store_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep |-> follower_commit_store_valid == follower_store_expected_q);

  // Compare off while either core is squashed
  assert_no_error_while_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|seq_lockstep_squash_i) |=> !lockstep_error_valid);

  assert_no_error_in_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lockstep |=> !lockstep_error_valid);

endmodule
