// Recovery sequencer

module srr_sequencer
  import srr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  srr_config_t                       cfg_i,
    input  srr_command_t                      apb_seq_command_i,
    input  srr_commit_t     [   NumCores-1:0] commit_aligned_i,
    input  logic            [NumContexts-1:0] commit_seq_pending_empty_i,
    input  logic            [   NumCores-1:0] port_seq_queue_empty_i,
    input  logic            [   NumCores-1:0] port_seq_answered_i,
    input  logic                              lockstep_seq_answered_i,
    input  logic            [   NumCores-1:0] port_seq_device_load_i,
    input  logic            [   NumCores-1:0] port_seq_device_store_i,
    input  srr_error_t      [   NumCores-1:0] port_seq_replay_error_i,
    input  logic            [NumContexts-1:0] journal_seq_insert_idle_i,
    input  logic            [NumContexts-1:0] journal_seq_decode_busy_i,
    input  logic            [NumContexts-1:0] journal_seq_watermark_i,
    input  logic            [NumContexts-1:0] journal_seq_empty_i,
    input  logic            [NumContexts-1:0] forward_seq_decode_busy_i,
    input  logic            [NumContexts-1:0] drain_seq_idle_i,
    input  srr_error_t      [NumContexts-1:0] commit_seq_error_i,
    input  srr_error_t                        lockstep_seq_error_i,
    input  srr_error_t      [NumContexts-1:0] journal_seq_error_i,
    input  srr_error_t      [NumContexts-1:0] forward_seq_error_i,
    input  srr_error_t      [NumContexts-1:0] drain_seq_error_i,
    input  srr_error_t      [NumContexts-1:0] checkpoint_seq_error_i,
    input  logic            [NumContexts-1:0] checkpoint_seq_scrub_busy_i,
    input  logic            [   NumCores-1:0] commit_seq_system_retired_i,
    input  logic            [   NumCores-1:0] core_halted_i,
    input  logic            [   NumCores-1:0] core_restart_i,
    input  logic            [NumContexts-1:0] checkpoint_seq_restore_done_i,
    output logic            [NumContexts-1:0] seq_journal_validate_o,
    output logic            [NumContexts-1:0] seq_journal_discard_o,
    output logic            [   NumCores-1:0] seq_checkpoint_vp_o,
    output logic            [   NumCores-1:0] seq_checkpoint_discard_o,
    output logic            [NumContexts-1:0] seq_checkpoint_restore_o,
    output logic                              seq_checkpoint_boot_o,
    output logic            [   NumCores-1:0] seq_port_hold_writes_o,
    output logic            [   NumCores-1:0] seq_port_squash_o,
    output logic            [   NumCores-1:0] seq_port_device_go_o,
    output logic            [NumContexts-1:0] seq_forward_squash_o,
    output logic            [NumContexts-1:0] seq_commit_squash_o,
    output logic                              seq_drain_stop_o,
    output logic            [   NumCores-1:0] seq_core_abort_o,
    output logic            [   NumCores-1:0] seq_core_halt_o,
    output srr_ctx_state_e  [NumContexts-1:0] seq_apb_ctx_state_o,
    output logic                              seq_apb_drained_o,
    output logic                              seq_apb_escalated_o,
    output srr_seq_events_t                   seq_apb_events_o,
    output srr_error_t                        seq_apb_error_o,
    output logic                              seq_apb_error_context_o,
    output logic                              seq_reset_request_o
);

  // Error sources per context: commit, lockstep, then journal, forwarding, drain and checkpoint
  // of both context indices, so that lockstep takes reports raised on index 1 as well, then the
  // replay entries of both core ports
  localparam int unsigned NumSources = 11;
  localparam int unsigned ReplaySource = NumSources;
  localparam int unsigned NumReports = ReplaySource + NumCores;
  localparam logic [1:0] ClassNone = 2'd0;
  localparam logic [1:0] ClassEscalate = 2'd3;
  localparam int unsigned HaltLineDepth = StaggerCycles - 1;

  logic                                                 lockstep;
  srr_mode_e                                            mode_q;
  logic             [IntervalWidth-1:0]                 interval_q;
  logic             [  NumContexts-1:0]                 active;
  logic                                                 started_q;
  logic                                                 escalated_q;
  logic                                                 drained_q;
  logic                                                 escalate_now;

  // Per-context inputs
  srr_commit_t      [  NumContexts-1:0]                 context_commit;
  logic             [  NumContexts-1:0]                 context_queue_ready;
  logic             [  NumContexts-1:0]                 context_cores_halted;
  logic             [     NumCores-1:0]                 core_answered;
  logic             [  NumContexts-1:0]                 context_answered;
  logic             [  NumContexts-1:0]                 context_device_load;
  logic             [  NumContexts-1:0]                 context_device_store;
  logic             [  NumContexts-1:0]                 context_decode_busy;
  logic             [  NumContexts-1:0]                 context_restart;
  logic             [  NumContexts-1:0]                 context_system_aligned;
  logic             [  NumContexts-1:0]                 context_system_pending;
  srr_error_t       [  NumContexts-1:0][NumReports-1:0] context_reports;
  logic             [StaggerCycles-1:0]                 system_line_q;

  // Error merge results
  logic             [  NumContexts-1:0]                 error_any;
  logic             [  NumContexts-1:0]                 error_escalate;
  logic             [  NumContexts-1:0]                 error_escalate_request;
  logic             [  NumContexts-1:0]                 error_rollback;
  srr_error_cause_e [  NumContexts-1:0]                 error_rollback_cause;
  srr_error_t       [  NumContexts-1:0]                 error_selected;
  logic             [  NumContexts-1:0][           1:0] error_selected_class;
  logic             [  NumContexts-1:0]                 error_corrected;
  logic             [  NumContexts-1:0]                 error_uncorrectable;
  logic             [  NumContexts-1:0]                 error_drain_response;

  // Context outputs
  logic             [  NumContexts-1:0]                 escalate_request;
  logic             [  NumContexts-1:0]                 escalate_window;
  logic             [  NumContexts-1:0]                 escalate_late;
  srr_error_cause_e [  NumContexts-1:0]                 escalate_cause;
  logic             [  NumContexts-1:0]                 rollback_start;
  logic             [  NumContexts-1:0]                 aborting;
  logic             [  NumContexts-1:0]                 abort_end;
  logic             [  NumContexts-1:0]                 vp_ready;
  logic             [  NumContexts-1:0]                 vp;
  srr_vp_cause_e    [  NumContexts-1:0]                 vp_cause;
  logic             [  NumContexts-1:0]                 checkpoint_discard_next;
  logic             [  NumContexts-1:0]                 boot_next;
  logic             [  NumContexts-1:0]                 abort_next;
  logic             [  NumContexts-1:0]                 halt_next;
  logic             [  NumContexts-1:0]                 squash_start;
  logic             [  NumContexts-1:0]                 squash_next;
  logic             [  NumContexts-1:0]                 drain_wait_next;
  logic             [  NumContexts-1:0]                 hold_writes_next;
  logic             [  NumContexts-1:0]                 device_go_next;
  logic             [  NumContexts-1:0]                 drained;
  logic             [  NumContexts-1:0]                 stopped;

  // Registered core-side controls
  logic             [     NumCores-1:0]                 checkpoint_discard_q;
  logic                                                 boot_q;
  logic             [     NumCores-1:0]                 abort_q;
  logic             [     NumCores-1:0]                 halt_q;
  logic             [HaltLineDepth-1:0]                 halt_line_q;
  logic             [     NumCores-1:0]                 hold_writes_q;
  logic             [     NumCores-1:0]                 device_go_q;
  logic             [     NumCores-1:0]                 port_squash_q;
  logic             [     NumCores-1:0]                 port_squash_d;
  logic             [     NumCores-1:0]                 port_context_idle;
  logic             [     NumCores-1:0]                 port_idle_q;
  logic             [  NumContexts-1:0]                 forward_squash_q;
  logic             [  NumContexts-1:0]                 forward_squash_d;

  // Error log selection in flag order, with a rollback's report held until its abort ends
  srr_error_t       [  NumContexts-1:0]                 current_report;
  logic             [  NumContexts-1:0][           1:0] current_class;
  srr_error_t                                           current_selected;
  logic                                                 current_context;
  logic                                                 current_hold;
  srr_error_t                                           hold_q;
  logic                                                 hold_context_q;
  logic                                                 hold_escalate;
  logic                                                 hold_release;
  srr_error_t                                           log_selected;
  logic                                                 log_context;

  srr_seq_events_t                                      events_d;
  srr_seq_events_t                                      events_q;
  srr_error_t                                           error_q;
  logic                                                 error_context_q;

  // Copy the mode and the interval, so that no path runs from the register block through the
  // report routing to the VP and drain-stop outputs. Both change only in the configuration window,
  // where the register block takes two cycles or more from the write to the next command.
  // RETRY_LIMIT is used directly, because a write applies from the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_LOCKSTEP;
      interval_q <= IntervalReset;
    end else begin
      mode_q <= cfg_i.mode;
      interval_q <= cfg_i.interval;
    end
  end

  assign lockstep = mode_q == MODE_LOCKSTEP;
  assign active   = lockstep ? NumContexts'(1) : '1;

  // Count what the lockstep unit owes core 1 as owed by core 1's port
  always_comb begin
    core_answered = port_seq_answered_i;
    core_answered[1] = port_seq_answered_i[1] && lockstep_seq_answered_i;
  end

  // Gather the inputs of each context; lockstep puts both cores in context 0
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      context_commit[ctx] = commit_aligned_i[ctx];
      context_commit[ctx].valid = commit_aligned_i[ctx].valid && active[ctx];
      context_queue_ready[ctx] = 1'b1;
      context_cores_halted[ctx] = 1'b1;
      context_answered[ctx] = 1'b1;
      context_device_load[ctx] = 1'b0;
      context_device_store[ctx] = 1'b0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (lockstep ? ctx == 0 : ctx == core) begin
          context_queue_ready[ctx] &= port_seq_queue_empty_i[core] || port_seq_device_load_i[core];
          context_cores_halted[ctx] &= core_halted_i[core];
          context_answered[ctx] &= core_answered[core];
          context_device_load[ctx] |= port_seq_device_load_i[core];
          context_device_store[ctx] |= port_seq_device_store_i[core];
        end
      end
      context_decode_busy[ctx] = journal_seq_decode_busy_i[ctx] || forward_seq_decode_busy_i[ctx]
          || checkpoint_seq_scrub_busy_i[ctx];
      context_restart[ctx] = core_restart_i[ctx];
    end
  end

  // Delay core 0's trap reports by the stagger, as the commit interface delays its records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      system_line_q <= '0;
    end else begin
      system_line_q <= {system_line_q[StaggerCycles-2:0], commit_seq_system_retired_i[0]};
    end
  end

  // Split the reports into those lined up with the aligned records and those still ahead of them
  always_comb begin
    context_system_aligned = '0;
    context_system_pending = '0;
    if (lockstep) begin
      context_system_aligned[0] = system_line_q[StaggerCycles-1]
                                  || commit_seq_system_retired_i[NumCores-1];
      context_system_pending[0] = commit_seq_system_retired_i[0]
                                  || |system_line_q[StaggerCycles-2:0];
    end else begin
      for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
        context_system_aligned[ctx] = commit_seq_system_retired_i[ctx];
      end
    end
  end

  // Route error reports to their context
  always_comb begin
    context_reports = '0;
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      context_reports[ctx][0] = commit_seq_error_i[ctx];
      context_reports[ctx][1] = (lockstep && ctx == 0) ? lockstep_seq_error_i : '0;
      for (int unsigned index = 0; index < NumContexts; index++) begin
        if (lockstep ? ctx == 0 : ctx == index) begin
          context_reports[ctx][2+4*index] = journal_seq_error_i[index];
          context_reports[ctx][3+4*index] = forward_seq_error_i[index];
          context_reports[ctx][4+4*index] = drain_seq_error_i[index];
          context_reports[ctx][5+4*index] = checkpoint_seq_error_i[index];
        end
      end
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (lockstep ? ctx == 0 : ctx == core) begin
          context_reports[ctx][ReplaySource+core] = port_seq_replay_error_i[core];
        end
      end
      if (!active[ctx]) begin
        context_reports[ctx][0] = '0;
      end
    end
  end

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_context
    srr_sequencer_error_merge #(
        .NumSources(NumReports)
    ) u_error_merge (
        .reports_i           (context_reports[ctx]),
        .started_i           (started_q),
        .rollback_escalates_i(escalate_window[ctx]),
        .any_o               (error_any[ctx]),
        .escalate_o          (error_escalate[ctx]),
        .escalate_request_o  (error_escalate_request[ctx]),
        .rollback_o          (error_rollback[ctx]),
        .rollback_cause_o    (error_rollback_cause[ctx]),
        .selected_o          (error_selected[ctx]),
        .selected_class_o    (error_selected_class[ctx]),
        .corrected_o         (error_corrected[ctx]),
        .uncorrectable_o     (error_uncorrectable[ctx]),
        .drain_response_o    (error_drain_response[ctx])
    );

    srr_sequencer_context u_context (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .active_i                 (active[ctx]),
        .lockstep_i               (lockstep),
        .cfg_interval_i           (interval_q),
        .cfg_retry_limit_i        (cfg_i.retry_limit),
        .command_i                (apb_seq_command_i),
        .commit_i                 (context_commit[ctx]),
        .system_aligned_i         (context_system_aligned[ctx]),
        .system_pending_i         (context_system_pending[ctx]),
        .queue_ready_i            (context_queue_ready[ctx]),
        .insert_idle_i            (journal_seq_insert_idle_i[ctx]),
        .decode_busy_i            (context_decode_busy[ctx]),
        .pending_empty_i          (commit_seq_pending_empty_i[ctx]),
        .watermark_i              (journal_seq_watermark_i[ctx]),
        .device_load_i            (context_device_load[ctx]),
        .device_store_i           (context_device_store[ctx]),
        .journal_empty_i          (journal_seq_empty_i[ctx]),
        .drain_idle_i             (drain_seq_idle_i[ctx]),
        .cores_halted_i           (context_cores_halted[ctx]),
        .answered_i               (context_answered[ctx]),
        .restore_done_i           (checkpoint_seq_restore_done_i[ctx]),
        .restart_i                (context_restart[ctx]),
        .rollback_error_i         (error_rollback[ctx]),
        .escalate_i               (escalate_now),
        .vp_i                     (vp[ctx]),
        .escalate_request_o       (escalate_request[ctx]),
        .escalate_window_o        (escalate_window[ctx]),
        .escalate_late_o          (escalate_late[ctx]),
        .escalate_cause_o         (escalate_cause[ctx]),
        .rollback_start_o         (rollback_start[ctx]),
        .aborting_o               (aborting[ctx]),
        .abort_end_o              (abort_end[ctx]),
        .vp_ready_o               (vp_ready[ctx]),
        .vp_cause_o               (vp_cause[ctx]),
        .journal_discard_o        (seq_journal_discard_o[ctx]),
        .checkpoint_discard_next_o(checkpoint_discard_next[ctx]),
        .restore_o                (seq_checkpoint_restore_o[ctx]),
        .boot_next_o              (boot_next[ctx]),
        .abort_next_o             (abort_next[ctx]),
        .halt_next_o              (halt_next[ctx]),
        .squash_start_o           (squash_start[ctx]),
        .squash_next_o            (squash_next[ctx]),
        .drain_wait_next_o        (drain_wait_next[ctx]),
        .commit_squash_o          (seq_commit_squash_o[ctx]),
        .hold_writes_next_o       (hold_writes_next[ctx]),
        .device_go_next_o         (device_go_next[ctx]),
        .state_o                  (seq_apb_ctx_state_o[ctx]),
        .drained_o                (drained[ctx]),
        .stopped_o                (stopped[ctx])
    );
  end

  // Escalate on an error that cannot be recovered, once the cores have been started, or on a
  // rollback error that the context's retry count or trap window escalates. Every such request
  // but a late trap in an abort comes from the merge, which has the fewest gates to the VP.
  assign escalate_now = !escalated_q && (|error_escalate_request || |escalate_late);

  // Take each offered VP while no error of its context is flagged and nothing escalates
  assign vp = vp_ready & ~(error_any |{NumContexts{escalate_now}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      escalated_q <= 1'b0;
      drained_q   <= 1'b0;
    end else begin
      if (apb_seq_command_i.start) begin
        started_q <= 1'b1;
      end
      if (escalate_now) begin
        escalated_q <= 1'b1;
      end
      if (apb_seq_command_i.resume) begin
        drained_q <= 1'b0;
      end else if (&(drained | ~active)) begin
        drained_q <= 1'b1;
      end
    end
  end

  // Keep validate and the checkpoint flip combinational, because the VP is decided in its cycle
  assign seq_journal_validate_o = vp;

  always_comb begin
    for (int unsigned file = 0; file < NumCores; file++) begin
      seq_checkpoint_vp_o[file] = lockstep ? vp[0] : vp[file];
    end
  end

  // Register every other control toward the files, ports and cores
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checkpoint_discard_q <= '0;
      boot_q <= 1'b0;
      abort_q <= '0;
      halt_q <= '1;
      halt_line_q <= '1;
      hold_writes_q <= '0;
      device_go_q <= '0;
    end else begin
      boot_q <= |boot_next;
      for (int unsigned core = 0; core < NumCores; core++) begin
        automatic logic owner = lockstep ? 1'b0 : 1'(core);
        checkpoint_discard_q[core] <= checkpoint_discard_next[owner];
        abort_q[core] <= abort_next[owner];
        hold_writes_q[core] <= hold_writes_next[owner];
        device_go_q[core] <= device_go_next[owner];
      end

      // Core 1 sees halt two cycles late in lockstep, so both cores stop after the same instruction
      halt_q[0] <= halt_next[0];
      halt_line_q[0] <= halt_q[0];
      for (int unsigned stage = 1; stage < HaltLineDepth; stage++) begin
        halt_line_q[stage] <= halt_line_q[stage-1];
      end
      for (int unsigned core = 1; core < NumCores; core++) begin
        halt_q[core] <= lockstep ? halt_line_q[HaltLineDepth-1] : halt_next[core];
      end
    end
  end

  // End the squash of a port and of forwarding with the restart of that core. A port is also
  // squashed while its context waits for its drain, so that its core is paid off as in an abort.
  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      automatic logic owner = lockstep ? 1'b0 : 1'(core);
      port_squash_d[core] = port_squash_q[core] && squash_next[owner] && !core_restart_i[core];
      port_squash_d[core] |= squash_start[owner] || drain_wait_next[owner];
    end
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      forward_squash_d[ctx] = forward_squash_q[ctx] && squash_next[ctx] && !core_restart_i[ctx];
      forward_squash_d[ctx] |= squash_start[ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_squash_q <= '0;
      forward_squash_q <= '0;
    end else begin
      port_squash_q <= port_squash_d;
      forward_squash_q <= forward_squash_d;
    end
  end

  assign seq_checkpoint_discard_o = checkpoint_discard_q;
  assign seq_checkpoint_boot_o = boot_q;
  assign seq_core_abort_o = abort_q;
  assign seq_core_halt_o = halt_q;
  assign seq_port_hold_writes_o = hold_writes_q;
  assign seq_port_device_go_o = device_go_q;

  // Answer requests with no side effect while the context of the port does not run, as in a
  // rollback. In lockstep core 1 then leaves the mirror and is answered by its own port. The
  // mode copy lags CTRL.MODE only in the configuration window, where no context runs.
  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      automatic logic owner = lockstep ? 1'b0 : 1'(core);
      port_context_idle[core] = (seq_apb_ctx_state_o[owner] == CTX_HALTED)
                                || (seq_apb_ctx_state_o[owner] == CTX_DRAINED)
                                || (seq_apb_ctx_state_o[owner] == CTX_ESCALATED);
    end
  end

  // Keep the squash of an idle port until its own core restarts, as after a rollback. START and
  // RESUME end the idle state some 20 cycles before the restart, and a request taken in the
  // command's cycle must still be answered by the port. In lockstep port 1 would otherwise count
  // as disabled and drop the read that it owes core 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_idle_q <= '1;
    end else begin
      port_idle_q <= port_context_idle | (port_idle_q & ~core_restart_i);
    end
  end

  assign seq_port_squash_o = port_squash_q | port_idle_q | port_context_idle;
  assign seq_forward_squash_o = forward_squash_q;
  // Stop the drain in the cycle of every error flag, before the escalation is decided, so that
  // no AW reaches memory after the flag. A rollback costs the drain one cycle. A trap or SYSTEM
  // record retired during an abort escalates with no report of its own, so its request stops the
  // drain as well. Every other escalation request comes with an error of a running context. The
  // errors of a stopped context only log, so they leave the drain running, which a parity input
  // held high during a DRAIN handshake would otherwise block for good.
  assign seq_drain_stop_o = escalated_q || |(error_any & ~stopped) || |error_escalate
                            || |escalate_late;
  assign seq_reset_request_o = escalated_q;
  assign seq_apb_escalated_o = escalated_q;
  assign seq_apb_drained_o = drained_q;

  // Classify each context's report of this cycle. A rollback's own report is not logged in its
  // flag cycle but held, because a trap or SYSTEM record retired before the cores halt can still
  // turn the rollback into an escalation that is logged with cause 12. A late escalation of an
  // abort has no report of its own, so only the held report can carry it.
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      current_report[ctx] = error_selected[ctx];
      current_class[ctx]  = error_selected_class[ctx];
      if (escalate_request[ctx]) begin
        current_report[ctx].cause = escalate_cause[ctx];
        current_class[ctx] = aborting[ctx] ? ClassNone : ClassEscalate;
      end
    end
  end

  // Pick this cycle's report: escalation first, then rollback, then the rest; context 0 on a tie
  always_comb begin
    current_context = current_class[1] > current_class[0];
    current_selected = current_report[current_context];
    current_selected.valid = current_class[current_context] != ClassNone;
    current_hold = current_selected.valid && rollback_start[current_context];
  end

  // Release the held report when its abort ends, with cause 12 if the abort escalates late
  always_comb begin
    hold_escalate = escalate_request[hold_context_q] && aborting[hold_context_q];
    hold_release  = hold_q.valid && (abort_end[hold_context_q] || hold_escalate);
  end

  // Keep the log in flag order. Every report flagged while a report is held is dropped, from
  // either context, because the held report comes first.
  always_comb begin
    if (hold_q.valid) begin
      log_selected = hold_q;
      log_selected.valid = hold_release;
      log_context = hold_context_q;
      if (hold_escalate) begin
        log_selected.cause = escalate_cause[hold_context_q];
      end
    end else begin
      log_selected = current_selected;
      log_selected.valid = current_selected.valid && !current_hold;
      log_context = current_context;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      hold_context_q <= 1'b0;
    end else if (hold_release) begin
      hold_q <= '0;
    end else if (!hold_q.valid && current_hold) begin
      hold_q <= current_selected;
      hold_context_q <= current_context;
    end
  end

  // Counter events
  always_comb begin
    events_d = '0;
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      events_d.commit[ctx] = context_commit[ctx].valid;
      events_d.vp[ctx] = vp[ctx];
      events_d.vp_cause[ctx] = vp_cause[ctx];
      // An abort taken while the context still restores restarts that restore, so it is not
      // counted as a new rollback
      events_d.rollback[ctx] = rollback_start[ctx] && seq_apb_ctx_state_o[ctx] != CTX_RESTORING;
      events_d.rollback_cause[ctx] = error_rollback_cause[ctx];
    end

    // Count the reports of every cycle, because the log drops those behind a held report
    events_d.error = |error_any;
    events_d.corrected = |error_corrected;
    events_d.uncorrectable = |error_uncorrectable;
    events_d.drain_error = |error_drain_response;
    events_d.escalation = escalate_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      error_q <= '0;
      error_context_q <= 1'b0;
    end else begin
      events_q <= events_d;
      error_q <= log_selected;
      error_context_q <= log_context;
    end
  end

  assign seq_apb_events_o = events_q;
  assign seq_apb_error_o = error_q;
  assign seq_apb_error_context_o = error_context_q;

  // Configuration used by other units only
  logic unused_config;
  assign unused_config = ^{cfg_i.watermark, cfg_i.boot_addr, cfg_i.region};

endmodule
