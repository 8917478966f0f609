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
    input  logic            [   NumCores-1:0] port_seq_device_load_i,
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
    input  logic            [   NumCores-1:0] core_halted_i,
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
  // of both context indices, so that lockstep takes reports raised on index 1 as well
  localparam int unsigned NumSources = 11;
  localparam logic [1:0] ClassEscalate = 2'd3;

  logic                                                 lockstep;
  logic             [  NumContexts-1:0]                 active;
  logic                                                 started_q;
  logic                                                 escalated_q;
  logic                                                 drained_q;
  logic                                                 escalate_now;

  // Per-context inputs
  srr_commit_t      [  NumContexts-1:0]                 context_commit;
  logic             [  NumContexts-1:0]                 context_queue_ready;
  logic             [  NumContexts-1:0]                 context_cores_halted;
  logic             [  NumContexts-1:0]                 context_device_load;
  logic             [  NumContexts-1:0]                 context_decode_busy;
  srr_error_t       [  NumContexts-1:0][NumSources-1:0] context_reports;

  // Error merge results
  logic             [  NumContexts-1:0]                 error_any;
  logic             [  NumContexts-1:0]                 error_escalate;
  logic             [  NumContexts-1:0]                 error_rollback;
  srr_error_cause_e [  NumContexts-1:0]                 error_rollback_cause;
  srr_error_t       [  NumContexts-1:0]                 error_selected;
  logic             [  NumContexts-1:0][           1:0] error_selected_class;
  logic             [  NumContexts-1:0]                 error_corrected;
  logic             [  NumContexts-1:0]                 error_uncorrectable;
  logic             [  NumContexts-1:0]                 error_drain_response;

  // Context outputs
  logic             [  NumContexts-1:0]                 escalate_request;
  srr_error_cause_e [  NumContexts-1:0]                 escalate_cause;
  logic             [  NumContexts-1:0]                 rollback_start;
  logic             [  NumContexts-1:0]                 vp;
  srr_vp_cause_e    [  NumContexts-1:0]                 vp_cause;
  logic             [  NumContexts-1:0]                 journal_discard;
  logic             [  NumContexts-1:0]                 checkpoint_discard;
  logic             [  NumContexts-1:0]                 restore;
  logic             [  NumContexts-1:0]                 boot;
  logic             [  NumContexts-1:0]                 abort;
  logic             [  NumContexts-1:0]                 halt;
  logic             [  NumContexts-1:0]                 squash;
  logic             [  NumContexts-1:0]                 commit_squash;
  logic             [  NumContexts-1:0]                 releasing;
  logic             [  NumContexts-1:0]                 hold_writes;
  logic             [  NumContexts-1:0]                 device_go;
  logic             [  NumContexts-1:0]                 drained;

  // Error log selection
  srr_error_t       [  NumContexts-1:0]                 log_report;
  logic             [  NumContexts-1:0][           1:0] log_class;
  srr_error_t                                           log_selected;
  logic                                                 log_context;

  srr_seq_events_t                                      events_d;
  srr_seq_events_t                                      events_q;
  srr_error_t                                           error_q;
  logic                                                 error_context_q;
  logic             [StaggerCycles-1:0]                 lockstep_halt_q;

  assign lockstep = cfg_i.mode == MODE_LOCKSTEP;
  assign active   = lockstep ? NumContexts'(1) : '1;

  // Gather the inputs of each context; lockstep puts both cores in context 0
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      context_commit[ctx] = commit_aligned_i[ctx];
      context_commit[ctx].valid = commit_aligned_i[ctx].valid && active[ctx];
      context_queue_ready[ctx] = 1'b1;
      context_cores_halted[ctx] = 1'b1;
      context_device_load[ctx] = 1'b0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (lockstep ? ctx == 0 : ctx == core) begin
          context_queue_ready[ctx] &= port_seq_queue_empty_i[core] || port_seq_device_load_i[core];
          context_cores_halted[ctx] &= core_halted_i[core];
          context_device_load[ctx] |= port_seq_device_load_i[core];
        end
      end
      context_decode_busy[ctx] = journal_seq_decode_busy_i[ctx] || forward_seq_decode_busy_i[ctx];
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
      if (!active[ctx]) begin
        context_reports[ctx][0] = '0;
      end
    end
  end

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : g_context
    srr_sequencer_error_merge #(
        .NumSources(NumSources)
    ) u_error_merge (
        .reports_i       (context_reports[ctx]),
        .any_o           (error_any[ctx]),
        .escalate_o      (error_escalate[ctx]),
        .rollback_o      (error_rollback[ctx]),
        .rollback_cause_o(error_rollback_cause[ctx]),
        .selected_o      (error_selected[ctx]),
        .selected_class_o(error_selected_class[ctx]),
        .corrected_o     (error_corrected[ctx]),
        .uncorrectable_o (error_uncorrectable[ctx]),
        .drain_response_o(error_drain_response[ctx])
    );

    srr_sequencer_context u_context (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .active_i            (active[ctx]),
        .cfg_interval_i      (cfg_i.interval),
        .cfg_retry_limit_i   (cfg_i.retry_limit),
        .command_i           (apb_seq_command_i),
        .commit_i            (context_commit[ctx]),
        .queue_ready_i       (context_queue_ready[ctx]),
        .insert_idle_i       (journal_seq_insert_idle_i[ctx]),
        .decode_busy_i       (context_decode_busy[ctx]),
        .pending_empty_i     (commit_seq_pending_empty_i[ctx]),
        .watermark_i         (journal_seq_watermark_i[ctx]),
        .device_load_i       (context_device_load[ctx]),
        .journal_empty_i     (journal_seq_empty_i[ctx]),
        .drain_idle_i        (drain_seq_idle_i[ctx]),
        .cores_halted_i      (context_cores_halted[ctx]),
        .restore_done_i      (checkpoint_seq_restore_done_i[ctx]),
        .error_i             (error_any[ctx]),
        .rollback_error_i    (error_rollback[ctx]),
        .escalate_i          (escalate_now),
        .escalate_request_o  (escalate_request[ctx]),
        .escalate_cause_o    (escalate_cause[ctx]),
        .rollback_start_o    (rollback_start[ctx]),
        .vp_o                (vp[ctx]),
        .vp_cause_o          (vp_cause[ctx]),
        .journal_discard_o   (journal_discard[ctx]),
        .checkpoint_discard_o(checkpoint_discard[ctx]),
        .restore_o           (restore[ctx]),
        .boot_o              (boot[ctx]),
        .abort_o             (abort[ctx]),
        .halt_o              (halt[ctx]),
        .squash_o            (squash[ctx]),
        .commit_squash_o     (commit_squash[ctx]),
        .releasing_o         (releasing[ctx]),
        .hold_writes_o       (hold_writes[ctx]),
        .device_go_o         (device_go[ctx]),
        .state_o             (seq_apb_ctx_state_o[ctx]),
        .drained_o           (drained[ctx])
    );
  end

  // Escalate on an error that cannot be recovered, once the cores have been started
  assign escalate_now = !escalated_q && ((started_q && |error_escalate) || |escalate_request);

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

  // Epoch events toward the journal and the checkpoint files
  assign seq_journal_validate_o = vp;
  assign seq_journal_discard_o = journal_discard;
  assign seq_checkpoint_restore_o = restore;
  assign seq_checkpoint_boot_o = |boot;

  always_comb begin
    for (int unsigned file = 0; file < NumCores; file++) begin
      seq_checkpoint_vp_o[file] = lockstep ? vp[0] : vp[file];
      seq_checkpoint_discard_o[file] = lockstep ? checkpoint_discard[0] : checkpoint_discard[file];
    end
  end

  // Core 1 sees halt two cycles late in lockstep, so both cores stop after the same instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lockstep_halt_q <= '1;
    end else begin
      lockstep_halt_q <= {lockstep_halt_q[StaggerCycles-2:0], halt[0]};
    end
  end

  // Core-side controls
  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      automatic logic owner = lockstep ? 1'b0 : 1'(core);
      seq_core_abort_o[core] = abort[owner];
      seq_core_halt_o[core] = (lockstep && core != 0) ? lockstep_halt_q[StaggerCycles-1]
                                                      : halt[owner];
      seq_port_hold_writes_o[core] = hold_writes[owner];
      seq_port_device_go_o[core] = device_go[owner];

      // A port leaves squash when its own core restarts, which drops its halted flag
      seq_port_squash_o[core] = squash[owner] && (!releasing[owner] || core_halted_i[core]);
    end
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      seq_forward_squash_o[ctx] = squash[ctx] && (!releasing[ctx] || core_halted_i[ctx]);
      seq_commit_squash_o[ctx]  = commit_squash[ctx];
    end
  end

  assign seq_drain_stop_o = escalated_q;
  assign seq_reset_request_o = escalated_q;
  assign seq_apb_escalated_o = escalated_q;
  assign seq_apb_drained_o = drained_q;

  // Pick the error to log: escalation first, then rollback, then the rest; context 0 on a tie
  always_comb begin
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      log_report[ctx] = error_selected[ctx];
      log_class[ctx]  = error_selected_class[ctx];
      if (escalate_request[ctx]) begin
        log_report[ctx].cause = escalate_cause[ctx];
        log_class[ctx] = ClassEscalate;
      end
    end
    log_context = log_class[1] > log_class[0];
    log_selected = log_report[log_context];
    log_selected.valid = |error_any;
  end

  // Counter events
  always_comb begin
    events_d = '0;
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      events_d.commit[ctx] = context_commit[ctx].valid;
      events_d.vp[ctx] = vp[ctx];
      events_d.vp_cause[ctx] = vp_cause[ctx];
      events_d.rollback[ctx] = rollback_start[ctx];
      events_d.rollback_cause[ctx] = error_rollback_cause[ctx];
    end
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
