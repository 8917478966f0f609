// Sequencer state of one context

module srr_sequencer_context
  import srr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 active_i,
    input  logic             [IntervalWidth-1:0] cfg_interval_i,
    input  logic             [   RetryWidth-1:0] cfg_retry_limit_i,
    input  srr_command_t                         command_i,
    input  srr_commit_t                          commit_i,
    input  logic                                 queue_ready_i,
    input  logic                                 insert_idle_i,
    input  logic                                 decode_busy_i,
    input  logic                                 pending_empty_i,
    input  logic                                 watermark_i,
    input  logic                                 device_load_i,
    input  logic                                 journal_empty_i,
    input  logic                                 drain_idle_i,
    input  logic                                 cores_halted_i,
    input  logic                                 restore_done_i,
    input  logic                                 error_i,
    input  logic                                 rollback_error_i,
    input  logic                                 escalate_i,
    output logic                                 escalate_request_o,
    output srr_error_cause_e                     escalate_cause_o,
    output logic                                 rollback_start_o,
    output logic                                 vp_o,
    output srr_vp_cause_e                        vp_cause_o,
    output logic                                 journal_discard_o,
    output logic                                 checkpoint_discard_o,
    output logic                                 restore_o,
    output logic                                 boot_o,
    output logic                                 abort_o,
    output logic                                 halt_o,
    output logic                                 squash_o,
    output logic                                 commit_squash_o,
    output logic                                 releasing_o,
    output logic                                 hold_writes_o,
    output logic                                 device_go_o,
    output srr_ctx_state_e                       state_o,
    output logic                                 drained_o
);

  localparam logic [6:0] OpcodeSystem = 7'b1110011;
  localparam int unsigned CountWidth = IntervalWidth + 1;
  localparam int unsigned DeferWidth = $clog2(DeferralCycles + 1);

  // Cycles with every core halted before the commit line counts as empty
  localparam int unsigned QuietCycles = StaggerCycles + 2;
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);

  // A restore may be restarted without an abort only while no restart can be under way.
  // The first beat comes at least 2 cycles after the pulse, so a restart is at least
  // 2 + RestoreBeats cycles away. Keep a margin of four cycles for the new pulse to land.
  localparam int unsigned RestartSafeAge = RestoreBeats - 2;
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

  state_e                  state_q;
  state_e                  state_d;
  logic   [CountWidth-1:0] count_q;
  logic   [CountWidth-1:0] count_d;
  logic   [CountWidth-1:0] count_next;
  logic   [DeferWidth-1:0] defer_count_q;
  logic   [QuietWidth-1:0] quiet_count_q;
  logic   [RetryWidth-1:0] retry_count_q;
  logic   [  AgeWidth-1:0] restore_age_q;
  logic                    system_window_q;
  logic                    force_pending_q;
  logic                    drain_pending_q;
  logic                    device_done_q;
  logic                    abort_wait_q;
  logic                    journal_discard_q;
  logic                    checkpoint_discard_q;
  logic                    restore_q;
  logic                    boot_q;
  logic                    hold_q;
  logic                    device_go_q;
  logic                    squash_q;

  logic                    live;
  logic                    trap_now;
  logic                    interval_hit;
  logic                    device_trigger;
  logic                    quiet;
  logic                    drain_trigger;
  logic                    system_trigger;
  logic                    trigger;
  logic                    conditions;
  logic                    exact_vp;
  logic                    rollback_error;
  logic                    window_hit;
  logic                    retry_hit;
  logic                    restart_restore;
  logic                    start_abort;
  logic                    commit_release;
  logic                    restore_d;
  logic                    boot_d;
  logic                    journal_discard_d;
  logic                    checkpoint_discard_d;

  assign live = state_q == S_RUNNING || state_q == S_HALTING;
  assign trap_now = commit_i.valid && (commit_i.trap || commit_i.insn[6:0] == OpcodeSystem);

  // Retired instructions since the last VP, counting this cycle's commit
  assign count_next = (count_q == '1) ? count_q : count_q + CountWidth'(commit_i.valid);
  assign interval_hit = count_next >= CountWidth'(cfg_interval_i);

  // Triggers
  assign device_trigger = device_load_i && !device_done_q;
  assign quiet = state_q == S_HALTING && quiet_count_q == QuietWidth'(QuietCycles);
  assign drain_trigger = quiet && drain_pending_q;
  assign system_trigger = system_window_q || trap_now || (quiet && !drain_pending_q);
  assign trigger = force_pending_q || drain_trigger || system_trigger || device_trigger
                   || watermark_i || interval_hit;

  // Take the VP when nothing of the context is still in flight and no error is flagged
  assign conditions = queue_ready_i && insert_idle_i && !decode_busy_i && pending_empty_i
                      && !error_i && !escalate_i;
  assign vp_o = live && trigger && conditions;
  assign exact_vp = vp_o && quiet;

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

  // Classify a rollback error by state, retry count and the trap window
  assign rollback_error = rollback_error_i && (live || state_q == S_RESTORING);
  assign window_hit = live && (system_window_q || trap_now);
  assign retry_hit = retry_count_q >= cfg_retry_limit_i;
  assign escalate_request_o = rollback_error && (window_hit || retry_hit);
  assign escalate_cause_o = window_hit ? ERR_SYSTEM_WINDOW : ERR_RETRY_LIMIT;

  // Restart a restore in place while every core still waits for its restart
  assign restart_restore = state_q == S_RESTORING && rollback_error && !escalate_request_o
                           && !restore_done_i && cores_halted_i
                           && restore_age_q < AgeWidth'(RestartSafeAge);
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
        end else if (drain_pending_q || (trap_now && !vp_o)) begin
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
        if (abort_wait_q && cores_halted_i) begin
          state_d = S_RESTORING;
          restore_d = 1'b1;
          checkpoint_discard_d = 1'b1;
        end
      end
      S_DRAIN_WAIT: begin
        if (journal_empty_i && drain_idle_i) begin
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
    if (!live || vp_o) begin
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
      checkpoint_discard_q <= 1'b0;
      restore_q <= 1'b0;
      boot_q <= 1'b0;
      abort_wait_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      journal_discard_q <= journal_discard_d;
      checkpoint_discard_q <= checkpoint_discard_d;
      restore_q <= restore_d;
      boot_q <= boot_d;
      abort_wait_q <= state_q == S_ABORTING && state_d == S_ABORTING;
    end
  end

  // Pending software triggers and the trap window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_pending_q <= 1'b0;
      drain_pending_q <= 1'b0;
      system_window_q <= 1'b0;
    end else begin
      if (command_i.force_vp && active_i) begin
        force_pending_q <= 1'b1;
      end else if (vp_o) begin
        force_pending_q <= 1'b0;
      end

      if (command_i.drain_request && active_i) begin
        drain_pending_q <= 1'b1;
      end else if (command_i.resume) begin
        drain_pending_q <= 1'b0;
      end

      if (!live || vp_o || state_d != state_q && state_d != S_HALTING) begin
        system_window_q <= 1'b0;
      end else if (trap_now) begin
        system_window_q <= 1'b1;
      end
    end
  end

  // Deferral hold of new writes after a trigger has waited too long
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_count_q <= '0;
      hold_q <= 1'b0;
    end else begin
      if (state_q == S_RUNNING && trigger && !vp_o) begin
        if (defer_count_q != DeferWidth'(DeferralCycles)) begin
          defer_count_q <= defer_count_q + 1'b1;
        end
      end else begin
        defer_count_q <= '0;
      end
      hold_q <= state_q == S_RUNNING && state_d == S_RUNNING && trigger && !vp_o
                && defer_count_q >= DeferWidth'(DeferralCycles - 1);
    end
  end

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

  // Retries of one epoch, and the age of the current restore
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_count_q <= '0;
      restore_age_q <= '0;
    end else begin
      if (vp_o || command_i.start || command_i.resume) begin
        retry_count_q <= '0;
      end else if ((start_abort || restart_restore) && !escalate_i && retry_count_q != '1) begin
        retry_count_q <= retry_count_q + 1'b1;
      end

      if (restore_d) begin
        restore_age_q <= '0;
      end else if (state_q == S_RESTORING && restore_age_q != '1) begin
        restore_age_q <= restore_age_q + 1'b1;
      end
    end
  end

  // Device load release once a VP has closed the epoch and the context has drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_done_q <= 1'b0;
      device_go_q   <= 1'b0;
    end else begin
      if (!device_load_i || state_d != state_q && state_d != S_HALTING) begin
        device_done_q <= 1'b0;
      end else if (vp_o) begin
        device_done_q <= 1'b1;
      end
      device_go_q <= (state_d == S_RUNNING || state_d == S_HALTING) && state_q == state_d
                     && device_load_i && device_done_q && journal_empty_i && drain_idle_i;
    end
  end

  // Squash from the registered error until the restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= 1'b0;
    end else begin
      squash_q <= state_d == S_ABORTING || state_d == S_ESCALATED
                  || (squash_q && state_d == S_RESTORING);
    end
  end

  // Outputs
  assign journal_discard_o = journal_discard_q;
  assign checkpoint_discard_o = checkpoint_discard_q;
  assign restore_o = restore_q;
  assign boot_o = boot_q;
  assign abort_o = state_q == S_ABORTING || state_q == S_ESCALATED;
  assign halt_o = state_q == S_HALTED || state_q == S_HALTING || state_q == S_DRAIN_WAIT
                  || state_q == S_DRAINED || state_q == S_ESCALATED;
  assign squash_o = squash_q;
  assign commit_release = state_q == S_RESTORING && restore_age_q >= AgeWidth'(CommitReleaseAge);
  assign commit_squash_o = squash_q && !commit_release;
  assign releasing_o = state_q == S_RESTORING;
  assign hold_writes_o = hold_q;
  assign device_go_o = device_go_q;
  assign drained_o = state_q == S_DRAINED;

  always_comb begin
    unique case (state_q)
      S_HALTED: state_o = CTX_HALTED;
      S_RESTORING: state_o = CTX_RESTORING;
      S_RUNNING: state_o = CTX_RUNNING;
      S_HALTING: state_o = drain_pending_q ? CTX_DRAINING : CTX_RUNNING;
      S_ABORTING: state_o = CTX_ABORTING;
      S_DRAIN_WAIT: state_o = CTX_DRAINING;
      S_DRAINED: state_o = CTX_DRAINED;
      default: state_o = CTX_ESCALATED;
    endcase
  end

  // Commit fields the sequencer does not look at
  logic unused_commit;
  assign unused_commit = ^{commit_i.pc, commit_i.next_pc, commit_i.insn[31:7], commit_i.rd,
                           commit_i.rd_value, commit_i.store_valid, commit_i.store_addr,
                           commit_i.store_data, commit_i.store_strb};

endmodule
