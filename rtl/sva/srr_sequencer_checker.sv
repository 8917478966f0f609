// Recovery sequencer assertions

module srr_sequencer_checker
  import srr_pkg::*;
#(
    parameter int unsigned RecoveryBound = 48
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input srr_mode_e                        mode_i,
    input srr_mode_e                        cfg_mode_i,
    input logic                             escalated_i,
    input logic                             drain_stop_i,
    input logic           [NumContexts-1:0] vp_i,
    input logic           [NumContexts-1:0] error_i,
    input logic           [NumContexts-1:0] rollback_error_i,
    input logic           [NumContexts-1:0] queue_ready_i,
    input logic           [NumContexts-1:0] insert_idle_i,
    input logic           [NumContexts-1:0] decode_busy_i,
    input logic           [NumContexts-1:0] pending_empty_i,
    input logic           [NumContexts-1:0] discard_i,
    input logic           [NumContexts-1:0] abort_i,
    input logic           [NumContexts-1:0] squash_i,
    input logic           [NumContexts-1:0] restore_i,
    input logic           [NumContexts-1:0] restore_done_i,
    input logic           [NumContexts-1:0] cores_halted_i,
    input logic           [NumContexts-1:0] stopped_i,
    input srr_ctx_state_e [NumContexts-1:0] ctx_state_i,
    input logic           [NumContexts-1:0] drained_i,
    input logic           [NumContexts-1:0] answered_i,
    input logic           [   NumCores-1:0] port_answered_i,
    input logic           [NumContexts-1:0] rollback_start_i,
    input logic           [NumContexts-1:0] aborting_i,
    input logic           [   NumCores-1:0] system_retired_i,
    input logic           [   NumCores-1:0] core_restart_i,
    input logic           [   NumCores-1:0] core_abort_i,
    input logic           [   NumCores-1:0] core_halt_i,
    input logic           [   NumCores-1:0] port_squash_i,
    input logic           [   NumCores-1:0] port_squash_out_i,
    input logic           [NumContexts-1:0] forward_squash_i,
    input srr_error_t     [NumContexts-1:0] error_selected_i,
    input srr_error_t     [NumContexts-1:0] commit_error_i,
    input srr_error_t                       lockstep_error_i,
    input srr_error_t     [NumContexts-1:0] journal_error_i,
    input srr_error_t     [NumContexts-1:0] forward_error_i,
    input srr_error_t     [NumContexts-1:0] drain_error_i,
    input srr_error_t     [NumContexts-1:0] checkpoint_error_i,
    input srr_error_t     [   NumCores-1:0] replay_error_i,
    input logic                             error_event_i,
    input srr_error_t                       log_error_i,
    input logic                             log_context_i
);

  localparam int unsigned AgeWidth = $clog2(RecoveryBound + 2);

  logic                                       lockstep;
  logic       [NumContexts-1:0]               context_system;
  logic       [NumContexts-1:0]               restore_open_q;
  logic       [NumContexts-1:0]               recovering_q;
  logic       [NumContexts-1:0][AgeWidth-1:0] recovery_age_q;
  logic                                       owed_arm;
  srr_error_t                                 owed_report_q;
  logic                                       owed_context_q;
  srr_error_t                                 owed_report;
  logic                                       owed_context;
  logic                                       report_any;
  logic       [NumContexts-1:0]               context_idle;

  assign lockstep = mode_i == MODE_LOCKSTEP;

  // Trap and SYSTEM reports of the cores of each context in this cycle
  always_comb begin
    context_system = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      context_system[lockstep?0 : core] |= system_retired_i[core];
    end
  end

  // Track restores in flight and the age of the latest error of a recovery
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_open_q <= '0;
      recovering_q   <= '0;
      recovery_age_q <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
        if (restore_i[ctx]) begin
          restore_open_q[ctx] <= 1'b1;
        end else if (restore_done_i[ctx]) begin
          restore_open_q[ctx] <= 1'b0;
        end

        if (rollback_start_i[ctx]) begin
          recovering_q[ctx] <= 1'b1;
        end else if (restore_done_i[ctx] || escalated_i) begin
          recovering_q[ctx] <= 1'b0;
        end

        // Start the count at the flag, one cycle ahead of the report
        if (rollback_start_i[ctx] || (recovering_q[ctx] && rollback_error_i[ctx])) begin
          recovery_age_q[ctx] <= AgeWidth'(2);
        end else if (recovering_q[ctx] && recovery_age_q[ctx] != '1) begin
          recovery_age_q[ctx] <= recovery_age_q[ctx] + 1'b1;
        end
      end
    end
  end

  // Any error report of a context of the mode in this cycle. The lockstep compare reports only in
  // lockstep, and core 1's commit interface only in split mode.
  always_comb begin
    report_any = lockstep ? lockstep_error_i.valid : commit_error_i[1].valid;
    report_any |= commit_error_i[0].valid;
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      report_any |= journal_error_i[ctx].valid || forward_error_i[ctx].valid
                    || drain_error_i[ctx].valid || checkpoint_error_i[ctx].valid;
    end
    for (int unsigned core = 0; core < NumCores; core++) begin
      report_any |= replay_error_i[core].valid;
    end
  end

  // Report fields other than valid are checked elsewhere
  logic unused_report_fields;
  assign unused_report_fields = ^{commit_error_i, lockstep_error_i, journal_error_i,
                                  forward_error_i, drain_error_i, checkpoint_error_i,
                                  replay_error_i};

  // ERR_COUNT gets an event for every cycle with a report, whatever the log does with it
  error_event_every_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_any |=> error_event_i);

  error_event_only_after_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !report_any |=> !error_event_i);

  // Find a rollback whose report is owed to the log. A report of rollback class in a lower
  // context wins the same cycle and is logged at once, so such a rollback owes nothing.
  always_comb begin
    owed_arm = 1'b0;
    owed_report = '0;
    owed_context = 1'b0;
    for (int ctx = NumContexts - 1; ctx >= 0; ctx--) begin
      if (rollback_start_i[ctx]) begin
        owed_arm = 1'b1;
        owed_report = error_selected_i[ctx];
        owed_report.valid = 1'b1;
        owed_context = 1'(ctx);
      end else if (rollback_error_i[ctx]) begin
        owed_arm = 1'b0;
      end
    end
  end

  // Track the report owed to the log from the rollback start until the next logged report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_report_q  <= '0;
      owed_context_q <= 1'b0;
    end else if ((!owed_report_q.valid || log_error_i.valid) && owed_arm) begin
      owed_report_q  <= owed_report;
      owed_context_q <= owed_context;
    end else if (log_error_i.valid) begin
      owed_report_q.valid <= 1'b0;
    end
  end

  // The first report logged after a rollback starts is that rollback's own report, with cause 12
  // when the abort escalates late
  log_in_flag_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_report_q.valid && log_error_i.valid |->
      log_context_i == owed_context_q && log_error_i.addr == owed_report_q.addr
      && log_error_i.syndrome == owed_report_q.syndrome
      && log_error_i.validated == owed_report_q.validated
      && log_error_i.uncorrectable == owed_report_q.uncorrectable
      && (log_error_i.cause == owed_report_q.cause || log_error_i.cause == ERR_SYSTEM_WINDOW));

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_context
    // An error flagged in the VP cycle wins
    vp_without_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni) vp_i[ctx] |-> !error_i[ctx]);

    // Every VP condition holds in the VP cycle
    vp_conditions :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vp_i[ctx] |-> queue_ready_i[ctx] && insert_idle_i[ctx] && !decode_busy_i[ctx]
                    && pending_empty_i[ctx]);

    // Validate and discard never meet
    vp_not_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(vp_i[ctx] && discard_i[ctx]));

    // No VP while the context is squashed or escalated
    vp_not_squashed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      vp_i[ctx] |-> !squash_i[ctx] && !escalated_i);

    // Discard comes with the abort, after the registered error
    discard_with_abort :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_i[ctx] |-> abort_i[ctx] && squash_i[ctx]);

    // A rollback start is followed by the discard in the next cycle
    rollback_discards :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rollback_start_i[ctx] |=> discard_i[ctx]);

    // A restore starts only with every core of the context halted
    restore_when_halted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_i[ctx] |-> cores_halted_i[ctx] && !abort_i[ctx]);

    // A restart ends only a restore that was started
    restart_after_restore :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_done_i[ctx] |-> restore_open_q[ctx]);

    // Abort holds until the cores acknowledge it
    abort_until_halted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_i[ctx] && !cores_halted_i[ctx] && !escalated_i |=> abort_i[ctx]);

    // Recovery ends within the bound from the flag of the latest error
    recovery_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recovering_q[ctx] && !rollback_error_i[ctx] && !escalated_i |->
        recovery_age_q[ctx] < AgeWidth'(RecoveryBound) || restore_done_i[ctx]);

    // A trap or SYSTEM record retired before the abort is acknowledged escalates
    system_before_halt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting_i[ctx] && context_system[ctx] |=> escalated_i);

    // Forwarding of a context leaves squash with the restart of the context's first core
    forward_squash_until_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      forward_squash_i[ctx] && !core_restart_i[ctx] |=> forward_squash_i[ctx]);

    forward_squash_ends_at_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_restart_i[ctx] |=> !forward_squash_i[ctx] || core_abort_i[ctx]);

    // The configuration window opens only with nothing owed to the context's cores
    drained_when_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drained_i[ctx] && !answered_i[ctx] |=> !drained_i[ctx]);
  end

  // The mode that the ports use changes only while no core port owes its core a response
  mode_change_when_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&port_answered_i) |=> $stable(
      cfg_mode_i
  ));

  // The mode copy differs from CTRL.MODE only while no context runs, so the port squash picks
  // the same owner state with either
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      context_idle[ctx] = ctx_state_i[ctx] == CTX_HALTED || ctx_state_i[ctx] == CTX_DRAINED
                          || ctx_state_i[ctx] == CTX_ESCALATED;
    end
  end

  mode_copy_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_i != cfg_mode_i |-> &context_idle);

  // A rollback never starts with a trap or SYSTEM record still ahead in the stagger line
  rollback_not_after_lockstep_system :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lockstep && rollback_start_i[0] |-> !system_retired_i[0] && !$past(
      system_retired_i[0]
  ) && !$past(
      system_retired_i[0], 2
  ) && !system_retired_i[1]);

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    // A rollback never starts in the cycle of a trap or SYSTEM record of the context
    rollback_not_with_system :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lockstep && rollback_start_i[core] |-> !system_retired_i[core]);

    // A port stays squashed until its own core restarts, and leaves squash with that restart,
    // apart from the squash of a drain wait, which ends when the context is drained
    port_squash_until_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_squash_i[core] && !core_restart_i[core] && !stopped_i[lockstep ? 0 : core] |=>
        port_squash_i[core]);

    port_squash_ends_at_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_restart_i[core] |=> !port_squash_i[core] || core_abort_i[core]);

    // The squash seen by the port, idle squash included, lasts until the core restarts
    port_squash_out_until_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_squash_out_i[core] && !core_restart_i[core] |=> port_squash_out_i[core]);

    port_squash_out_ends_at_restart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_restart_i[core] |=> !port_squash_out_i[core] || core_abort_i[core]);

    port_squashed_while_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      context_idle[lockstep ? 0 : core] |-> port_squash_out_i[core]);

    // A core restarts only with its abort and halt low
    restart_with_abort_halt_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_restart_i[core] |-> !core_abort_i[core] && !core_halt_i[core]);
  end

  // The drain stops in the cycle in which an escalation is decided and stays stopped
  assert_drain_stop_at_escalation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !escalated_i && !drain_stop_i |=> !escalated_i);

  assert_drain_stop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) escalated_i |-> drain_stop_i);

endmodule
