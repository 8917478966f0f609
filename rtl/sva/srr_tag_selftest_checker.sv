// Tag checker self-test assertions

module srr_tag_selftest_checker
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic apb_journal_tag_start_i,
    // verilator lint_off UNUSEDSIGNAL
    input srr_tag_status_t journal_apb_tag_status_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic tag_selftest_busy,
    input logic tag_selftest_write,
    input logic tag_selftest_clear,
    input logic write_land,
    // verilator lint_off UNUSEDSIGNAL
    input srr_tag_t [JournalDepth-1:0] journal_tags_o,
    input srr_ring_t [NumContexts-1:0] journal_rings_o,
    input srr_error_t [NumContexts-1:0] journal_seq_error_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumContexts-1:0][OccupancyWidth-1:0] ring_claimed
);

  localparam int unsigned StepsPerEntry = 49;
  localparam int unsigned RunCycles = StepsPerEntry * JournalDepth + 4;
  localparam int unsigned CycleWidth = $clog2(RunCycles + 2);

  logic [JournalDepth-1:0] written;
  logic                    journal_empty;
  logic                    busy_q;
  logic [  CycleWidth-1:0] busy_cycles_q;

  always_comb begin
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      written[slot] = journal_tags_o[slot].written;
    end
  end

  assign journal_empty = (journal_rings_o[0].count == '0) && (journal_rings_o[1].count == '0) &&
      (ring_claimed[0] == '0) && (ring_claimed[1] == '0) && (written == '0);

  // Count the cycles of each run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      busy_cycles_q <= '0;
    end else begin
      busy_q <= tag_selftest_busy;
      if (apb_journal_tag_start_i) begin
        busy_cycles_q <= '0;
      end else if (tag_selftest_busy) begin
        busy_cycles_q <= busy_cycles_q + 1'b1;
      end
    end
  end

  // A run starts idle with the journal empty
  a_tag_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_journal_tag_start_i |-> !tag_selftest_busy && journal_empty);

  a_tag_status_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    journal_apb_tag_status_o.busy == tag_selftest_busy);

  // The run owns the tag write path and one entry at a time
  a_tag_write_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_selftest_write || tag_selftest_clear |-> tag_selftest_busy);

  a_tag_write_or_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tag_selftest_write && tag_selftest_clear));

  a_tag_no_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_selftest_busy |-> !write_land);

  a_tag_one_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_selftest_busy |-> $onehot0(written));

  a_tag_rings_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_selftest_busy |-> (journal_rings_o[0].count == '0) && (journal_rings_o[1].count == '0));

  // Verdicts stay inside the run
  a_tag_no_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_selftest_busy |-> !journal_seq_error_o[0].valid && !journal_seq_error_o[1].valid);

  // A run ends after its fixed length with every entry cleared
  a_tag_run_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !tag_selftest_busy |-> busy_cycles_q == CycleWidth'(RunCycles));

  a_tag_end_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !tag_selftest_busy |-> journal_empty && journal_apb_tag_status_o.done);

endmodule
