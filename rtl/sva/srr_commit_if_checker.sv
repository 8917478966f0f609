// Commit interface assertions

module srr_commit_if_checker
  import srr_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input srr_mode_e                     cfg_mode_i,
    input srr_mode_e                     mode_q,
    input srr_commit_t [   NumCores-1:0] core_commit_i,
    input logic        [NumContexts-1:0] seq_commit_squash_i,
    input srr_commit_t [   NumCores-1:0] commit_aligned_o,
    input srr_commit_t [   NumCores-1:0] commit_port_aligned_o,
    input srr_error_t  [NumContexts-1:0] commit_seq_error_o,
    input logic        [   NumCores-1:0] core_squash,
    input logic        [   NumCores-1:0] pending_overflow,
    input logic        [   NumCores-1:0] pending_check_error,
    input logic        [NumContexts-1:0] commit_seq_pending_empty_o,
    input logic        [   NumCores-1:0] commit_seq_system_retired_o
);

  localparam int unsigned LeaderDelay = 1 + StaggerCycles;
  localparam int unsigned AgeWidth = 3;

  logic                              lockstep;
  logic                              report_lockstep;
  logic [NumCores-1:0][AgeWidth-1:0] age_q;

  assign lockstep = (mode_q == MODE_LOCKSTEP);
  assign report_lockstep = (cfg_mode_i == MODE_LOCKSTEP);

  // Cycles since the last squash or mode change of each core, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (core_squash[core] || $changed(mode_q)) begin
          age_q[core] <= '0;
        end else if (age_q[core] != '1) begin
          age_q[core] <= age_q[core] + 1'b1;
        end
      end
    end
  end

  // Pending-store queues never overflow
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    assert_pending_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_overflow[core]);

    // A squashed context yields no aligned record
    assert_squash_masks_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_squash[core] |-> !commit_aligned_o[core].valid);
  end

  // Cycles after reset, so that a past sample never falls inside the reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Trap and SYSTEM reports follow the raw records one cycle later, squash or not
  for (genvar core = 0; core < NumCores; core++) begin : g_system
    assert_system_report :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_of_reset_q |-> commit_seq_system_retired_o[core] == $past(
        core_commit_i[core].valid
        && (core_commit_i[core].trap || core_commit_i[core].insn[6:0] == 7'b1110011)
    ));
  end

  // Alignment delays exact
  assert_leader_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lockstep && age_q[0] >= AgeWidth'(LeaderDelay) && !core_squash[0] |->
      commit_aligned_o[0].valid == $past(
      core_commit_i[0].valid, LeaderDelay
  ) && (!commit_aligned_o[0].valid || commit_aligned_o[0] == $past(
      core_commit_i[0], LeaderDelay
  )));

  for (genvar core = 0; core < NumCores; core++) begin : g_direct
    if (core != 0) begin : g_follower
      assert_direct_delay :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          age_q[core] >= AgeWidth'(1) && !core_squash[core] |->
          commit_aligned_o[core].valid == $past(
          core_commit_i[core].valid
      ) && (!commit_aligned_o[core].valid || commit_aligned_o[core] == $past(
          core_commit_i[core]
      )));
    end else begin : g_leader_split
      assert_direct_delay :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !lockstep && age_q[core] >= AgeWidth'(1) && !core_squash[core] |->
          commit_aligned_o[core].valid == $past(
          core_commit_i[core].valid
      ) && (!commit_aligned_o[core].valid || commit_aligned_o[core] == $past(
          core_commit_i[core]
      )));
    end
  end

  // Ports take the leader's stream in lockstep and their own in split mode
  for (genvar core = 0; core < NumCores; core++) begin : g_port
    assert_port_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_port_aligned_o[core] == (lockstep ? commit_aligned_o[0] : commit_aligned_o[core]));
  end

  // Compare and store check ignored while squashed; a parity input is still flagged
  for (genvar context_index = 0; context_index < NumContexts; context_index++) begin : g_context
    assert_no_error_while_squashed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_commit_squash_i[context_index] && (!report_lockstep || context_index == 0) |=>
        !commit_seq_error_o[context_index].valid
        || commit_seq_error_o[context_index].cause == ERR_PARITY);
  end

  // A failed store check keeps its context from reading empty
  for (genvar core = 0; core < NumCores; core++) begin : g_check_not_empty
    assert_failed_check_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_check_error[core] |-> !commit_seq_pending_empty_o[lockstep ? 0 : core]);
  end

  assert_no_second_context_in_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_lockstep |=> !commit_seq_error_o[NumContexts-1].valid);

endmodule
