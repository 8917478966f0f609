// Commit interface and lockstep commit compare

module srr_commit_if
  import srr_pkg::*;
#(
    parameter int unsigned PendingDepth = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  srr_mode_e                           cfg_mode_i,
    input  srr_commit_t       [   NumCores-1:0] core_commit_i,
    input  logic              [   NumCores-1:0] core_parity_error_i,
    input  logic              [   NumCores-1:0] store_valid_i,
    input  srr_store_record_t [   NumCores-1:0] store_i,
    input  logic              [NumContexts-1:0] seq_commit_squash_i,
    input  srr_st_compare_t                     apb_commit_selftest_i,
    output logic                                commit_apb_st_mismatch_o,
    output srr_commit_t       [   NumCores-1:0] commit_aligned_o,
    output srr_commit_t       [   NumCores-1:0] commit_port_aligned_o,
    output logic              [NumContexts-1:0] commit_seq_pending_empty_o,
    output srr_error_t        [NumContexts-1:0] commit_seq_error_o,
    output logic              [   NumCores-1:0] commit_seq_system_retired_o
);

  localparam int unsigned Leader = 0;
  localparam int unsigned Follower = 1;
  localparam logic [6:0] OpcodeSystem = 7'b1110011;

  srr_mode_e                       mode_q;
  logic                            lockstep;
  logic                            report_lockstep;
  logic        [     NumCores-1:0] core_squash;

  logic        [     NumCores-1:0] input_valid_q;
  srr_commit_t [     NumCores-1:0] input_record_q;
  logic        [     NumCores-1:0] input_system_q;

  logic        [StaggerCycles-1:0] stagger_valid_q;
  srr_commit_t [StaggerCycles-1:0] stagger_record_q;
  logic        [StaggerCycles-1:0] leader_parity_q;

  srr_commit_t [     NumCores-1:0] aligned;
  logic        [     NumCores-1:0] leading_parity;
  srr_commit_t [     NumCores-1:0] leading;
  logic                            commit_mismatch;
  srr_commit_t                     compare_leader;
  srr_commit_t                     compare_follower;
  logic                            compare_differ;

  logic        [     NumCores-1:0] pending_check_error;
  logic        [     NumCores-1:0] pending_overflow;
  logic        [     NumCores-1:0] pending_empty;

  logic        [  NumContexts-1:0] context_parity;
  logic        [  NumContexts-1:0] context_store_check;
  logic        [  NumContexts-1:0] context_mismatch;
  srr_addr_t   [  NumContexts-1:0] context_store_addr;
  srr_addr_t   [  NumContexts-1:0] context_pc;
  srr_error_t  [  NumContexts-1:0] error_q;

  // Copy the mode for the streams, so that no path runs from the register block through the unit
  // to its outputs. CTRL.MODE changes only in the configuration window, while every core is
  // halted. The error reports are routed with the mode itself, because the sequencer takes them
  // one cycle later with its own copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_LOCKSTEP;
    end else begin
      mode_q <= cfg_mode_i;
    end
  end

  assign lockstep = (mode_q == MODE_LOCKSTEP);
  assign report_lockstep = (cfg_mode_i == MODE_LOCKSTEP);

  // Map context squashes to cores
  for (genvar core = 0; core < NumCores; core++) begin : g_squash
    assign core_squash[core] = lockstep ? seq_commit_squash_i[0] : seq_commit_squash_i[core];
  end

  // Register the commit records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_valid_q  <= '0;
      input_system_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        input_valid_q[core] <= core_commit_i[core].valid && !core_squash[core];
        input_system_q[core] <= core_commit_i[core].valid &&
            (core_commit_i[core].trap || core_commit_i[core].insn[6:0] == OpcodeSystem);
      end
    end
  end

  // Report trap and SYSTEM retirements before squash and stagger, for the trap window
  assign commit_seq_system_retired_o = input_system_q;

  for (genvar core = 0; core < NumCores; core++) begin : g_input
    always_ff @(posedge clk_i) begin
      if (core_commit_i[core].valid) begin
        input_record_q[core] <= core_commit_i[core];
      end
    end
  end

  // Delay core 0 by the stagger
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stagger_valid_q <= '0;
      leader_parity_q <= '0;
    end else begin
      stagger_valid_q[0] <= input_valid_q[Leader] && lockstep && !core_squash[Leader];
      leader_parity_q[0] <= core_parity_error_i[Leader];
      for (int stage = 1; stage < StaggerCycles; stage++) begin
        stagger_valid_q[stage] <= stagger_valid_q[stage-1] && !core_squash[Leader];
        leader_parity_q[stage] <= leader_parity_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (input_valid_q[Leader]) begin
      stagger_record_q[0] <= input_record_q[Leader];
    end
    for (int stage = 1; stage < StaggerCycles; stage++) begin
      if (stagger_valid_q[stage-1]) begin
        stagger_record_q[stage] <= stagger_record_q[stage-1];
      end
    end
  end

  // Align records and mask them from the first squash cycle
  always_comb begin
    if (lockstep) begin
      aligned[Leader] = stagger_record_q[StaggerCycles-1];
      aligned[Leader].valid = stagger_valid_q[StaggerCycles-1];
    end else begin
      aligned[Leader] = input_record_q[Leader];
      aligned[Leader].valid = input_valid_q[Leader];
    end
    aligned[Follower] = input_record_q[Follower];
    aligned[Follower].valid = input_valid_q[Follower];
    for (int core = 0; core < NumCores; core++) begin
      aligned[core].valid = aligned[core].valid && !core_squash[core];
    end
  end

  // Take each parity input one cycle before its record is aligned, so that the registered error
  // is flagged in the cycle the record reaches the aligned stream and no VP can include it. The
  // commit squash does not mask it, so that a parity input held high through a rollback restarts
  // the restore and counts toward the retry limit once the abort has ended.
  always_comb begin
    leading_parity[Leader]   = report_lockstep ? leader_parity_q[StaggerCycles-1]
                                               : core_parity_error_i[Leader];
    leading_parity[Follower] = core_parity_error_i[Follower];
  end

  assign commit_aligned_o = aligned;

  // Give each core port the stream of its context
  for (genvar core = 0; core < NumCores; core++) begin : g_port
    assign commit_port_aligned_o[core] = lockstep ? aligned[Leader] : aligned[core];
  end

  // Compare the records that reach the aligned stream in the next cycle, valid bit included, so
  // that the registered mismatch is flagged together with them and no VP can take them in
  always_comb begin
    leading[Leader] = stagger_record_q[StaggerCycles-2];
    leading[Leader].valid = stagger_valid_q[StaggerCycles-2] && !core_squash[Leader];
    leading[Follower] = core_commit_i[Follower];
    leading[Follower].valid = core_commit_i[Follower].valid && !core_squash[Follower];
  end

  // Feed the comparator the self-test records instead while self-test is on
  assign compare_leader = apb_commit_selftest_i.enable ? apb_commit_selftest_i.leader :
      leading[Leader];
  assign compare_follower = apb_commit_selftest_i.enable ?
      apb_commit_selftest_i.follower : leading[Follower];

  srr_commit_compare u_compare (
      .leader_i  (compare_leader),
      .follower_i(compare_follower),
      .differ_o  (compare_differ)
  );

  assign commit_mismatch = report_lockstep && !core_squash[Leader] && !apb_commit_selftest_i.enable &&
      compare_differ;
  assign commit_apb_st_mismatch_o = compare_differ;

  // Check stores against the pending-store queues
  for (genvar core = 0; core < NumCores; core++) begin : g_pending
    srr_commit_pending_queue #(
        .Depth(PendingDepth)
    ) u_pending_queue (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .flush_i           (core_squash[core]),
        .push_i            (store_valid_i[core]),
        .push_record_i     (store_i[core]),
        .commit_store_i    (aligned[core].valid && aligned[core].store_valid),
        .commit_word_addr_i(aligned[core].store_addr[AddrWidth-1:2]),
        .commit_data_i     (aligned[core].store_data),
        .commit_strb_i     (aligned[core].store_strb),
        .check_error_o     (pending_check_error[core]),
        .overflow_o        (pending_overflow[core]),
        .empty_o           (pending_empty[core])
    );
  end

  // Report the queues of each context. A store that fails its check keeps its queue from reading
  // empty, so that no VP validates that store in the cycle before its error is registered.
  always_comb begin
    commit_seq_pending_empty_o = '1;
    if (lockstep) begin
      commit_seq_pending_empty_o[0] = &pending_empty && !(|pending_check_error);
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        commit_seq_pending_empty_o[core] = pending_empty[core] && !pending_check_error[core];
      end
    end
  end

  // Gather errors per context
  always_comb begin
    if (report_lockstep) begin
      context_mismatch[0] = commit_mismatch;
      context_parity[0] = |leading_parity;
      context_store_check[0] = |(pending_check_error | pending_overflow);
      context_store_addr[0]  = pending_check_error[Leader] ? aligned[Leader].store_addr :
          aligned[Follower].store_addr;
      context_pc[0] = leading[Leader].valid ? leading[Leader].pc : leading[Follower].pc;
      for (int context_index = 1; context_index < NumContexts; context_index++) begin
        context_mismatch[context_index]    = 1'b0;
        context_parity[context_index]      = 1'b0;
        context_store_check[context_index] = 1'b0;
        context_store_addr[context_index]  = '0;
        context_pc[context_index]          = '0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        context_mismatch[core]    = 1'b0;
        context_parity[core]      = leading_parity[core];
        context_store_check[core] = pending_check_error[core] || pending_overflow[core];
        context_store_addr[core]  = aligned[core].store_addr;
        context_pc[core]          = aligned[core].pc;
      end
    end
  end

  // Register one error per context, mismatch first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      for (int context_index = 0; context_index < NumContexts; context_index++) begin
        error_q[context_index].valid <= context_mismatch[context_index] ||
            context_parity[context_index] || context_store_check[context_index];
        error_q[context_index].validated <= 1'b0;
        error_q[context_index].uncorrectable <= 1'b0;
        error_q[context_index].syndrome <= '0;
        if (context_mismatch[context_index]) begin
          error_q[context_index].cause <= ERR_COMMIT_MISMATCH;
          error_q[context_index].addr  <= context_pc[context_index];
        end else if (context_parity[context_index]) begin
          error_q[context_index].cause <= ERR_PARITY;
          error_q[context_index].addr  <= '0;
        end else if (context_store_check[context_index]) begin
          error_q[context_index].cause <= ERR_STORE_CHECK;
          error_q[context_index].addr  <= context_store_addr[context_index];
        end else begin
          error_q[context_index].cause <= ERR_NONE;
          error_q[context_index].addr  <= '0;
        end
      end
    end
  end

  assign commit_seq_error_o = error_q;

endmodule
