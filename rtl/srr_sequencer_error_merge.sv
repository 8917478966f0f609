// Sequencer error merge for one context

module srr_sequencer_error_merge
  import srr_pkg::*;
#(
    parameter int unsigned NumSources = 11
) (
    input  srr_error_t       [NumSources-1:0] reports_i,
    output logic                              any_o,
    output logic                              escalate_o,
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

  // Classify each report
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (!reports_i[source].valid) begin
        report_class[source] = ClassNone;
      end else if (reports_i[source].uncorrectable
                   || reports_i[source].cause == ERR_JOURNAL_STATE) begin
        report_class[source] = ClassEscalate;
      end else if (!reports_i[source].validated) begin
        report_class[source] = ClassRollback;
      end else begin
        report_class[source] = ClassLog;
      end
    end
  end

  // Pick the first report of the highest class, and the first rollback cause
  always_comb begin
    any_o = 1'b0;
    escalate_o = 1'b0;
    rollback_o = 1'b0;
    rollback_cause_o = ERR_NONE;
    selected_o = '0;
    selected_class_o = ClassNone;
    corrected_o = 1'b0;
    uncorrectable_o = 1'b0;
    drain_response_o = 1'b0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      any_o |= reports_i[source].valid;
      escalate_o |= report_class[source] == ClassEscalate;
      if (report_class[source] == ClassRollback && !rollback_o) begin
        rollback_o = 1'b1;
        rollback_cause_o = reports_i[source].cause;
      end
      if (report_class[source] > selected_class_o) begin
        selected_class_o = report_class[source];
        selected_o = reports_i[source];
      end
      uncorrectable_o |= reports_i[source].valid && reports_i[source].uncorrectable;
      drain_response_o |= reports_i[source].valid && reports_i[source].cause == ERR_DRAIN_RESPONSE;
      corrected_o |= report_class[source] == ClassLog
                     && (reports_i[source].cause == ERR_JOURNAL_SINGLE
                         || reports_i[source].cause == ERR_CHECKPOINT_ECC
                         || reports_i[source].cause == ERR_TAG_PARITY);
    end
  end

endmodule
