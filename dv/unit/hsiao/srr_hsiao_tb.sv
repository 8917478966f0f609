// Hsiao encoder and decoder testbench

module srr_hsiao_tb;

  logic journal_done;
  logic checkpoint_done;
  int   journal_errors;
  int   checkpoint_errors;

  srr_hsiao_code_check #(
      .InfoWidth (67),
      .CheckWidth(8)
  ) u_journal (
      .done_o  (journal_done),
      .errors_o(journal_errors)
  );

  srr_hsiao_code_check #(
      .InfoWidth (32),
      .CheckWidth(7)
  ) u_checkpoint (
      .done_o  (checkpoint_done),
      .errors_o(checkpoint_errors)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("hsiao: seed %0d", seed);
    wait (journal_done && checkpoint_done);
    if (journal_errors + checkpoint_errors == 0) begin
      $display("hsiao: PASS");
    end else begin
      $display("hsiao: FAIL, %0d errors", journal_errors + checkpoint_errors);
    end
    $finish;
  end

endmodule
