// Journal errors and status

module srr_journal_status
  import srr_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic           [   NumContexts-1:0]                     state_error_i,
    input  logic           [   NumContexts-1:0]                     pointer_error_i,
    input  logic                                                    tag_selftest_busy_i,
    input  logic                                                    selftest_enable_i,
    input  logic                                                    repair_report_valid_i,
    input  logic                                                    repair_report_ring_i,
    input  srr_error_t                                              repair_report_i,
    output logic                                                    repair_report_taken_o,
    input  srr_error_t     [   NumContexts-1:0]                     merge_error_i,
    input  logic           [   NumContexts-1:0]                     tag_open_error_i,
    input  srr_word_addr_t [   NumContexts-1:0]                     tag_word_addr_i,
    input  srr_ring_t      [   NumContexts-1:0]                     rings_i,
    input  logic           [   NumContexts-1:0][OccupancyWidth-1:0] claimed_i,
    input  logic           [   NumContexts-1:0]                     space_i,
    input  logic           [   NumContexts-1:0]                     watermark_i,
    input  logic           [   NumContexts-1:0]                     inflight_busy_i,
    input  logic           [   NumContexts-1:0]                     validate_pending_i,
    input  logic           [   NumContexts-1:0]                     insert_decode_busy_i,
    input  logic                                                    match_valid_i,
    input  logic                                                    match_write_i,
    input  logic                                                    match_ring_i,
    input  logic           [      NumCores-1:0]                     core_ring_i,
    output srr_error_t     [   NumContexts-1:0]                     error_o,
    output logic           [      NumCores-1:0]                     store_space_o,
    output logic           [   NumContexts-1:0]                     insert_idle_o,
    output logic           [   NumContexts-1:0]                     decode_busy_o,
    output logic           [   NumContexts-1:0]                     watermark_o,
    output logic           [   NumContexts-1:0]                     empty_o,
    output srr_error_t     [   NumContexts-1:0]                     seq_error_o,
    output logic           [OccupancyWidth-1:0]                     occupancy_o
);

  logic       [   NumContexts-1:0] state_error_q;
  srr_error_t [   NumContexts-1:0] error_d;
  srr_error_t [   NumContexts-1:0] error_q;
  logic                            error_masked;
  logic       [OccupancyWidth-1:0] occupancy_q;

  // Register the state cross-check before ranking it, since the range compare over every entry
  // fills most of a cycle. A state error escalates, so the extra cycle costs nothing. Self-test
  // tags are written outside the ring pointers, so their mismatch is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_error_q <= '0;
    end else begin
      state_error_q <= (state_error_i & ~{NumContexts{tag_selftest_busy_i}}) | pointer_error_i;
    end
  end

  // Rank the errors of each ring, state errors first. A repair outcome waits until it is
  // ranked first, and a corrected one comes last because it only logs.
  always_comb begin
    repair_report_taken_o = 1'b0;
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      error_d[ring] = '0;
      error_d[ring].cause = ERR_NONE;
      if (state_error_q[ring]) begin
        error_d[ring].valid = 1'b1;
        error_d[ring].cause = ERR_JOURNAL_STATE;
        error_d[ring].validated = 1'b1;
      end else if (repair_report_valid_i && (repair_report_ring_i == 1'(ring)) &&
                   repair_report_i.uncorrectable) begin
        error_d[ring] = repair_report_i;
        repair_report_taken_o = 1'b1;
      end else if (merge_error_i[ring].valid) begin
        error_d[ring] = merge_error_i[ring];
      end else if (tag_open_error_i[ring]) begin
        error_d[ring].valid = 1'b1;
        error_d[ring].cause = ERR_TAG_PARITY;
        error_d[ring].addr  = {tag_word_addr_i[ring], 2'b00};
      end else if (repair_report_valid_i && (repair_report_ring_i == 1'(ring))) begin
        error_d[ring] = repair_report_i;
        repair_report_taken_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      occupancy_q <= '0;
    end else begin
      error_q <= error_d;
      occupancy_q <= rings_i[0].count + rings_i[1].count;
    end
  end

  assign error_o = error_q;

  // Report status per context
  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_status
    assign insert_idle_o[ring] = !(match_valid_i && match_write_i && (match_ring_i == 1'(ring)));

    // Count an open tag that fails its check as a busy decode. Its report is registered, and a
    // VP in the cycle of the upset would validate the flipped entry before the rollback. The tag
    // array classes entries as closing from the pending validate alone, not from the VP, so this
    // term does not depend on the VP it holds off.
    assign decode_busy_o[ring] = insert_decode_busy_i[ring] || tag_open_error_i[ring];
    assign empty_o[ring] = (claimed_i[ring] == '0) && !inflight_busy_i[ring] &&
        !validate_pending_i[ring] && !(match_valid_i && (match_ring_i == 1'(ring)));
    assign watermark_o[ring] = watermark_i[ring];
  end

  for (genvar core = 0; core < NumCores; core++) begin : g_space
    assign store_space_o[core] = space_i[core_ring_i[core]];
  end

  // Keep every journal report from the sequencer while the checkers are in self-test
  assign error_masked = selftest_enable_i || tag_selftest_busy_i;
  assign seq_error_o  = error_masked ? '0 : error_q;
  assign occupancy_o  = occupancy_q;

endmodule
