// Sequencer error merge for one context

module srr_sequencer_error_merge
  import srr_pkg::*;
#(
    parameter int unsigned NumSources = 11
) (
    input  srr_error_t       [NumSources-1:0] reports_i,
    input  logic                              started_i,
    input  logic                              rollback_escalates_i,
    output logic                              any_o,
    output logic                              escalate_o,
    output logic                              escalate_request_o,
    output logic                              rollback_o,
    output srr_error_cause_e                  rollback_cause_o,
    output srr_error_t                        selected_o,
    output logic             [           1:0] selected_class_o,
    output logic                              corrected_o,
    output logic                              uncorrectable_o,
    output logic                              drain_response_o
);

  // Error classes, higher wins in the log
  localparam logic [1:0] ClassNone = 2'd0;
  localparam logic [1:0] ClassLog = 2'd1;
  localparam logic [1:0] ClassRollback = 2'd2;
  localparam logic [1:0] ClassEscalate = 2'd3;

  logic [NumSources-1:0][1:0] report_class;
  logic [NumSources-1:0]      report_valid;
  logic [NumSources-1:0]      report_escalate;
  logic [NumSources-1:0]      report_rollback;
  logic [NumSources-1:0]      report_corrected;
  logic [NumSources-1:0]      report_uncorrectable;
  logic [NumSources-1:0]      report_drain_response;

  // Classify each report
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      report_valid[source] = reports_i[source].valid;
      report_escalate[source] = reports_i[source].valid
          && (reports_i[source].uncorrectable || reports_i[source].cause == ERR_JOURNAL_STATE);
      report_rollback[source] = reports_i[source].valid && !reports_i[source].uncorrectable
          && reports_i[source].cause != ERR_JOURNAL_STATE && !reports_i[source].validated;
      report_uncorrectable[source] = reports_i[source].valid && reports_i[source].uncorrectable;
      report_drain_response[source] = reports_i[source].valid
          && reports_i[source].cause == ERR_DRAIN_RESPONSE;

      if (report_escalate[source]) begin
        report_class[source] = ClassEscalate;
      end else if (report_rollback[source]) begin
        report_class[source] = ClassRollback;
      end else if (report_valid[source]) begin
        report_class[source] = ClassLog;
      end else begin
        report_class[source] = ClassNone;
      end

      report_corrected[source] = report_class[source] == ClassLog
          && (reports_i[source].cause == ERR_JOURNAL_SINGLE
              || reports_i[source].cause == ERR_CHECKPOINT_ECC
              || reports_i[source].cause == ERR_TAG_PARITY);
    end
  end

  // Reduce the flags as balanced trees, because the escalation and VP decisions wait on them
  assign any_o = |report_valid;
  assign escalate_o = |report_escalate;
  assign rollback_o = |report_rollback;
  assign corrected_o = |report_corrected;
  assign uncorrectable_o = |report_uncorrectable;
  assign drain_response_o = |report_drain_response;

  // Ask for the escalation in the same tree, so that the VP decision waits on one reduction
  assign escalate_request_o = |{report_escalate & {NumSources{started_i}},
                                report_rollback & {NumSources{rollback_escalates_i}}};

  // Pick the first report of the highest class, and the first rollback cause
  always_comb begin
    rollback_cause_o = ERR_NONE;
    for (int unsigned source = NumSources; source > 0; source--) begin
      if (report_rollback[source-1]) begin
        rollback_cause_o = reports_i[source-1].cause;
      end
    end
  end

  always_comb begin
    selected_o = '0;
    selected_class_o = ClassNone;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (report_class[source] > selected_class_o) begin
        selected_class_o = report_class[source];
        selected_o = reports_i[source];
      end
    end
  end

endmodule
