// Sequencer state of one context

module srr_sequencer_context
  import srr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 active_i,
    input  logic                                 lockstep_i,
    input  logic             [IntervalWidth-1:0] cfg_interval_i,
    input  logic             [   RetryWidth-1:0] cfg_retry_limit_i,
    input  srr_command_t                         command_i,
    input  srr_commit_t                          commit_i,
    input  logic                                 system_aligned_i,
    input  logic                                 system_pending_i,
    input  logic                                 queue_ready_i,
    input  logic                                 insert_idle_i,
    input  logic                                 decode_busy_i,
    input  logic                                 pending_empty_i,
    input  logic                                 watermark_i,
    input  logic                                 device_load_i,
    input  logic                                 device_store_i,
    input  logic                                 journal_empty_i,
    input  logic                                 drain_idle_i,
    input  logic                                 cores_halted_i,
    input  logic                                 answered_i,
    input  logic                                 restore_done_i,
    input  logic                                 restart_i,
    input  logic                                 rollback_error_i,
    input  logic                                 escalate_i,
    input  logic                                 vp_i,
    output logic                                 escalate_request_o,
    output logic                                 escalate_window_o,
    output logic                                 escalate_late_o,
    output srr_error_cause_e                     escalate_cause_o,
    output logic                                 rollback_start_o,
    output logic                                 aborting_o,
    output logic                                 abort_end_o,
    output logic                                 vp_ready_o,
    output srr_vp_cause_e                        vp_cause_o,
    output logic                                 journal_discard_o,
    output logic                                 checkpoint_discard_next_o,
    output logic                                 restore_o,
    output logic                                 boot_next_o,
    output logic                                 abort_next_o,
    output logic                                 halt_next_o,
    output logic                                 squash_start_o,
    output logic                                 squash_next_o,
    output logic                                 drain_wait_next_o,
    output logic                                 commit_squash_o,
    output logic                                 hold_writes_next_o,
    output logic                                 device_go_next_o,
    output srr_ctx_state_e                       state_o,
    output logic                                 drained_o,
    output logic                                 stopped_o
);

  localparam logic [6:0] OpcodeSystem = 7'b1110011;
  localparam int unsigned CountWidth = IntervalWidth + 1;
  localparam int unsigned DeferWidth = $clog2(DeferralCycles + 1);

  // Cycles with every core halted before the commit line counts as empty
  localparam int unsigned QuietCycles = StaggerCycles + 2;
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);

  // Halted cycles before an abort ends in lockstep. Core 0's last records and their parity are
  // still in the stagger line when the cores halt. An error flagged with them belongs to the
  // discarded epoch, so it must fall inside the abort and not restart the restore.
  localparam int unsigned AbortHaltCycles = StaggerCycles;
  localparam int unsigned HaltWidth = $clog2(AbortHaltCycles + 1);

  localparam int unsigned AgeWidth = $clog2(RestoreBeats + 1);

  // Commit records are masked until the commit line has emptied behind the halted cores. The
  // mask must lift before the first core restarts, because core 0 restarts two cycles ahead of
  // the restore-done pulse in lockstep, and so that a parity error during the restore is seen.
  localparam int unsigned CommitReleaseAge = QuietCycles;

  typedef enum logic [2:0] {
    S_HALTED,
    S_RESTORING,
    S_RUNNING,
    S_HALTING,
    S_ABORTING,
    S_DRAIN_WAIT,
    S_DRAINED,
    S_ESCALATED
  } state_e;

  state_e                          state_q;
  state_e                          state_d;
  srr_ctx_state_e                  state_out_q;
  srr_ctx_state_e                  state_out_d;
  logic           [CountWidth-1:0] count_q;
  logic           [CountWidth-1:0] count_d;
  logic           [CountWidth-1:0] count_next;
  logic           [DeferWidth-1:0] defer_count_q;
  logic           [QuietWidth-1:0] quiet_count_q;
  logic           [ HaltWidth-1:0] abort_halted_q;
  logic           [RetryWidth-1:0] retry_count_q;
  logic           [  AgeWidth-1:0] restore_age_q;
  logic           [  AgeWidth-1:0] restore_age_d;
  logic                            system_epoch_q;
  logic                            force_pending_q;
  logic                            drain_pending_q;
  logic                            drain_pending_d;
  logic                            device_done_q;
  logic                            abort_wait_q;
  logic                            journal_discard_q;
  logic                            restore_q;
  logic                            restarted_q;
  logic                            restarted;
  logic                            squash_q;
  logic                            squash_d;
  logic                            commit_squash_q;
  logic                            commit_release_d;

  logic                            live;
  logic                            epoch_open;
  logic                            trap_now;
  logic                            interval_hit;
  logic                            interval_reached;
  logic                            interval_next;
  logic                            device_trigger;
  logic                            quiet;
  logic                            abort_quiet;
  logic                            drain_trigger;
  logic                            system_trigger;
  logic                            trigger;
  logic                            exact_vp;
  logic                            rollback_error;
  logic                            system_window;
  logic                            window_hit;
  logic                            window_late;
  logic                            escalate_window;
  logic                            retry_hit;
  logic                            restart_restore;
  logic                            start_abort;
  logic                            restore_d;
  logic                            boot_d;
  logic                            journal_discard_d;
  logic                            checkpoint_discard_d;

  assign live = state_q == S_RUNNING || state_q == S_HALTING;
  assign epoch_open = live || state_q == S_RESTORING;
  assign trap_now = commit_i.valid && (commit_i.trap || commit_i.insn[6:0] == OpcodeSystem);

  // Retired instructions since the last VP, counting this cycle's commit. The interval compare
  // is made on the count alone, so that the commit reaches the VP through one gate.
  assign count_next = (count_q == '1) ? count_q : count_q + CountWidth'(commit_i.valid);
  assign interval_reached = count_q >= CountWidth'(cfg_interval_i);
  assign interval_next = (CountWidth + 1)'(count_q) + 1'b1 >= (CountWidth + 1)'(cfg_interval_i);
  assign interval_hit = interval_reached || (commit_i.valid && interval_next);

  // Triggers
  assign device_trigger = (device_load_i && !device_done_q) || device_store_i;
  assign quiet = state_q == S_HALTING && quiet_count_q == QuietWidth'(QuietCycles);
  assign drain_trigger = quiet && drain_pending_q;
  assign system_trigger = system_epoch_q || trap_now || (quiet && !drain_pending_q);
  assign trigger = force_pending_q || drain_trigger || system_trigger || device_trigger
                   || watermark_i || interval_hit;

  // Offer the VP when nothing of the context is still in flight. The sequencer takes it unless
  // an error is flagged.
  assign vp_ready_o = live && trigger && queue_ready_i && insert_idle_i && !decode_busy_i
                      && pending_empty_i;
  assign exact_vp = vp_i && quiet;

  always_comb begin
    if (force_pending_q) begin
      vp_cause_o = VP_FORCE;
    end else if (drain_trigger) begin
      vp_cause_o = VP_DRAIN;
    end else if (system_trigger) begin
      vp_cause_o = VP_SYSTEM;
    end else if (device_trigger) begin
      vp_cause_o = VP_DEVICE;
    end else if (watermark_i) begin
      vp_cause_o = VP_WATERMARK;
    end else begin
      vp_cause_o = VP_INTERVAL;
    end
  end

  // Count the trap and SYSTEM reports taken before squash and stagger, because records retired
  // after the error and records still in the stagger line belong to the open epoch as well
  assign system_window = system_epoch_q || system_aligned_i || system_pending_i;

  // A context that waits for its drain, is drained or was never started has no open epoch, and its
  // cores are restored before they run again, so its errors only log
  assign stopped_o = state_q == S_HALTED || state_q == S_DRAIN_WAIT || state_q == S_DRAINED;

  // Classify a rollback error by state, retry count and the trap window
  assign rollback_error = rollback_error_i && epoch_open;
  assign window_hit = epoch_open && system_window;
  assign window_late = state_q == S_ABORTING && system_window;
  assign retry_hit = retry_count_q >= cfg_retry_limit_i;
  assign escalate_window = epoch_open && (system_window || retry_hit);
  assign escalate_request_o = (rollback_error_i && escalate_window) || window_late;
  assign escalate_window_o = escalate_window;
  assign escalate_late_o = window_late;
  assign escalate_cause_o = (window_hit || window_late) ? ERR_SYSTEM_WINDOW : ERR_RETRY_LIMIT;

  // Restart a restore in place while no core of the context has been sent its restart. A
  // restart already registered in the checkpoint is withheld by the new restore pulse.
  assign restarted = restarted_q || restart_i;
  assign restart_restore = state_q == S_RESTORING && rollback_error && !escalate_request_o
                           && !restarted && cores_halted_i;
  assign start_abort = rollback_error && !escalate_request_o && !restart_restore;
  assign rollback_start_o = start_abort && !escalate_i;

  // Next state
  always_comb begin
    state_d = state_q;
    restore_d = 1'b0;
    boot_d = 1'b0;
    journal_discard_d = 1'b0;
    checkpoint_discard_d = 1'b0;

    unique case (state_q)
      S_HALTED: begin
        if (active_i && (command_i.start || command_i.resume)) begin
          state_d = S_RESTORING;
          restore_d = 1'b1;
          boot_d = command_i.start;
        end
      end
      S_RESTORING: begin
        if (start_abort) begin
          state_d = S_ABORTING;
          journal_discard_d = 1'b1;
        end else if (restart_restore) begin
          restore_d = 1'b1;
        end else if (restore_done_i) begin
          state_d = S_RUNNING;
        end
      end
      S_RUNNING: begin
        if (start_abort) begin
          state_d = S_ABORTING;
          journal_discard_d = 1'b1;
        end else if (drain_pending_q || (trap_now && !vp_i)) begin
          state_d = S_HALTING;
        end
      end
      S_HALTING: begin
        if (start_abort) begin
          state_d = S_ABORTING;
          journal_discard_d = 1'b1;
        end else if (exact_vp) begin
          if (drain_pending_q) begin
            state_d = S_DRAIN_WAIT;
          end else begin
            state_d   = S_RESTORING;
            restore_d = 1'b1;
          end
        end
      end
      S_ABORTING: begin
        if (abort_wait_q && cores_halted_i && abort_quiet) begin
          state_d = S_RESTORING;
          restore_d = 1'b1;
          checkpoint_discard_d = 1'b1;
        end
      end
      S_DRAIN_WAIT: begin
        // Open the configuration window only once the cores owe nothing, because the mode change
        // flushes what core 1 is owed and the queues of a port it disables
        if (journal_empty_i && drain_idle_i && answered_i) begin
          state_d = S_DRAINED;
        end
      end
      S_DRAINED: begin
        if (command_i.resume) begin
          state_d   = active_i ? S_RESTORING : S_HALTED;
          restore_d = active_i;
        end
      end
      S_ESCALATED: state_d = S_ESCALATED;
      default: state_d = S_ESCALATED;
    endcase

    // Escalation overrides every other step
    if (escalate_i) begin
      state_d = S_ESCALATED;
      restore_d = 1'b0;
      boot_d = 1'b0;
      journal_discard_d = 1'b0;
      checkpoint_discard_d = 1'b0;
    end
  end

  // Interval count, cleared by the VP that includes this cycle's commit
  always_comb begin
    if (!live || vp_i) begin
      count_d = '0;
    end else begin
      count_d = count_next;
    end
  end

  // State and pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_HALTED;
      count_q <= '0;
      journal_discard_q <= 1'b0;
      restore_q <= 1'b0;
      abort_wait_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      journal_discard_q <= journal_discard_d;
      restore_q <= restore_d;
      abort_wait_q <= state_q == S_ABORTING && state_d == S_ABORTING;
    end
  end

  // Pending software triggers
  always_comb begin
    drain_pending_d = drain_pending_q;
    if (command_i.drain_request && active_i) begin
      drain_pending_d = 1'b1;
    end else if (command_i.resume) begin
      drain_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_pending_q <= 1'b0;
      drain_pending_q <= 1'b0;
    end else begin
      if (command_i.force_vp && active_i) begin
        force_pending_q <= 1'b1;
      end else if (vp_i) begin
        force_pending_q <= 1'b0;
      end
      drain_pending_q <= drain_pending_d;
    end
  end

  // Track trap and SYSTEM records of the open epoch. The record of the VP cycle belongs to the
  // closing epoch, so the VP clears the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      system_epoch_q <= 1'b0;
    end else if (vp_i || restore_d || !epoch_open) begin
      system_epoch_q <= 1'b0;
    end else if (system_aligned_i) begin
      system_epoch_q <= 1'b1;
    end
  end

  // Deferral count of a trigger held off by the conditions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_count_q <= '0;
    end else if (state_q == S_RUNNING && trigger && !vp_i) begin
      if (defer_count_q != DeferWidth'(DeferralCycles)) begin
        defer_count_q <= defer_count_q + 1'b1;
      end
    end else begin
      defer_count_q <= '0;
    end
  end

  assign hold_writes_next_o = state_q == S_RUNNING && state_d == S_RUNNING && trigger && !vp_i
                              && defer_count_q >= DeferWidth'(DeferralCycles - 1);

  // Halted cores and the empty commit line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if (state_q == S_HALTING && state_d == S_HALTING && cores_halted_i) begin
      if (quiet_count_q != QuietWidth'(QuietCycles)) begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end else begin
      quiet_count_q <= '0;
    end
  end

  // Halted cycles of the abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_halted_q <= '0;
    end else if (state_q == S_ABORTING && cores_halted_i) begin
      if (abort_halted_q != HaltWidth'(AbortHaltCycles)) begin
        abort_halted_q <= abort_halted_q + 1'b1;
      end
    end else begin
      abort_halted_q <= '0;
    end
  end

  assign abort_quiet = !lockstep_i || abort_halted_q == HaltWidth'(AbortHaltCycles);

  // Note the first restart of the current restore
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (state_d != S_RESTORING || restore_d) begin
      restarted_q <= 1'b0;
    end else if (restart_i) begin
      restarted_q <= 1'b1;
    end
  end

  // Retries of one epoch, and the age of the current restore
  always_comb begin
    restore_age_d = restore_age_q;
    if (restore_d) begin
      restore_age_d = '0;
    end else if (state_q == S_RESTORING && restore_age_q != '1) begin
      restore_age_d = restore_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_count_q <= '0;
      restore_age_q <= '0;
    end else begin
      if (vp_i || command_i.start || command_i.resume) begin
        retry_count_q <= '0;
      end else if ((start_abort || restart_restore) && !escalate_i && retry_count_q != '1) begin
        retry_count_q <= retry_count_q + 1'b1;
      end
      restore_age_q <= restore_age_d;
    end
  end

  // Device load release once a VP has closed the epoch and the context has drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_done_q <= 1'b0;
    end else if (!device_load_i || state_d != state_q && state_d != S_HALTING) begin
      device_done_q <= 1'b0;
    end else if (vp_i) begin
      device_done_q <= 1'b1;
    end
  end

  assign device_go_next_o = (state_d == S_RUNNING || state_d == S_HALTING) && state_q == state_d
                            && device_load_i && device_done_q && journal_empty_i && drain_idle_i;

  // Squash from the registered error until the restart
  assign squash_start_o = state_d == S_ABORTING || state_d == S_ESCALATED;
  assign squash_d = squash_start_o || (squash_q && state_d == S_RESTORING);
  assign commit_release_d = state_d == S_RESTORING && restore_age_d >= AgeWidth'(CommitReleaseAge);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= 1'b0;
      commit_squash_q <= 1'b0;
    end else begin
      squash_q <= squash_d;
      commit_squash_q <= squash_d && !commit_release_d;
    end
  end

  // Context state as software sees it, registered from the next state
  always_comb begin
    unique case (state_d)
      S_HALTED: state_out_d = CTX_HALTED;
      S_RESTORING: state_out_d = CTX_RESTORING;
      S_RUNNING: state_out_d = CTX_RUNNING;
      S_HALTING: state_out_d = drain_pending_d ? CTX_DRAINING : CTX_RUNNING;
      S_ABORTING: state_out_d = CTX_ABORTING;
      S_DRAIN_WAIT: state_out_d = CTX_DRAINING;
      S_DRAINED: state_out_d = CTX_DRAINED;
      default: state_out_d = CTX_ESCALATED;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_out_q <= CTX_HALTED;
    end else begin
      state_out_q <= state_out_d;
    end
  end

  // Outputs
  assign aborting_o = state_q == S_ABORTING;
  assign abort_end_o = state_q == S_ABORTING && state_d != S_ABORTING;
  assign journal_discard_o = journal_discard_q;
  assign checkpoint_discard_next_o = checkpoint_discard_d;
  assign restore_o = restore_q;
  assign boot_next_o = boot_d;
  // Abort the cores while they wait for the drain, since only an abort obliges a halted core to
  // take the responses it is still owed
  assign abort_next_o = state_d == S_ABORTING || state_d == S_ESCALATED || state_d == S_DRAIN_WAIT;
  assign drain_wait_next_o = state_d == S_DRAIN_WAIT;
  assign halt_next_o = state_d == S_HALTED || state_d == S_HALTING || state_d == S_DRAIN_WAIT
                       || state_d == S_DRAINED || state_d == S_ESCALATED;
  assign squash_next_o = squash_d;
  assign commit_squash_o = commit_squash_q;
  assign state_o = state_out_q;
  assign drained_o = state_q == S_DRAINED;

  // Commit fields the sequencer does not look at
  logic unused_commit;
  assign unused_commit = ^{commit_i.pc, commit_i.next_pc, commit_i.insn[31:7], commit_i.rd,
                           commit_i.rd_value, commit_i.store_valid, commit_i.store_addr,
                           commit_i.store_data, commit_i.store_strb};

endmodule
