// Device replay entry testbench

module srr_device_replay_tb;
  import srr_pkg::*;

  localparam logic [6:0] OpcodeLoad = 7'b0000011;
  localparam logic [6:0] OpcodeAlu = 7'b0010011;
  localparam srr_word_addr_t Device = srr_word_addr_t'(32'h4000_0008 >> 2);
  localparam srr_word_addr_t Other = srr_word_addr_t'(32'h4000_0004 >> 2);

  logic           clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic           rst_n = 1'b1;
  logic           lockstep;
  logic           squash;
  logic           issue;
  srr_word_addr_t issue_addr;
  logic           fill;
  srr_load_rsp_t  fill_rsp;
  logic           fill_live;
  logic           head_valid;
  srr_word_addr_t head_addr;
  logic           answer_allowed;
  srr_commit_t    commit;
  logic           vp;
  logic           free;
  logic           committed;
  logic           claim;
  logic           answer;
  srr_load_rsp_t  answer_rsp;
  srr_error_t     error;

  int unsigned    passed;
  int unsigned    failed;
  int unsigned    cycle;
  int unsigned    answers;
  int unsigned    errors;

  srr_device_replay u_dut (
      .clk_i                           (clk),
      .rst_ni                          (rst_n),
      .lockstep_i                      (lockstep),
      .squash_i                        (squash),
      .forward_replay_issue_i          (issue),
      .forward_replay_issue_word_addr_i(issue_addr),
      .forward_replay_fill_i           (fill),
      .forward_replay_fill_rsp_i       (fill_rsp),
      .forward_replay_fill_forwarded_i (fill_live),
      .port_replay_head_valid_i        (head_valid),
      .port_replay_head_word_addr_i    (head_addr),
      .port_replay_answer_allowed_i    (answer_allowed),
      .commit_replay_aligned_i         (commit),
      .seq_replay_vp_i                 (vp),
      .replay_port_free_o              (free),
      .replay_port_committed_o         (committed),
      .replay_port_claim_o             (claim),
      .replay_port_answer_o            (answer),
      .replay_port_answer_rsp_o        (answer_rsp),
      .replay_seq_error_o              (error)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Count answers and error reports at the clock edge
  always @(posedge clk) begin
    if (rst_n && answer) answers <= answers + 1;
    if (rst_n && error.valid) errors <= errors + 1;
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic idle_inputs();
    squash = 1'b0;
    issue = 1'b0;
    issue_addr = '0;
    fill = 1'b0;
    fill_rsp = '0;
    fill_live = 1'b0;
    head_valid = 1'b0;
    head_addr = '0;
    answer_allowed = 1'b1;
    commit = '0;
    vp = 1'b0;
  endtask

  task automatic reset_block(input bit mode_lockstep);
    rst_n = 1'b0;
    lockstep = mode_lockstep;
    idle_inputs();
    answers = 0;
    errors  = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // One-cycle stimulus pulses, applied at the falling edge
  task automatic pulse_issue(input srr_word_addr_t addr);
    issue = 1'b1;
    issue_addr = addr;
    @(negedge clk);
    issue = 1'b0;
  endtask

  task automatic pulse_fill(input logic [31:0] data, input bit live);
    fill = 1'b1;
    fill_rsp = '{data: data, resp: AxiRespOkay};
    fill_live = live;
    @(negedge clk);
    fill = 1'b0;
    fill_live = 1'b0;
  endtask

  task automatic pulse_commit(input logic [6:0] opcode);
    commit = '0;
    commit.valid = 1'b1;
    commit.insn = {25'h0, opcode};
    @(negedge clk);
    commit = '0;
  endtask

  task automatic pulse_vp();
    vp = 1'b1;
    @(negedge clk);
    vp = 1'b0;
  endtask

  task automatic rollback();
    squash = 1'b1;
    repeat (4) @(negedge clk);
    squash = 1'b0;
    @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Present the re-executed load and wait for its answer from the entry
  task automatic expect_replay(input logic [31:0] data, input int limit, input string what);
    int waited;
    head_valid = 1'b1;
    head_addr  = Device;
    #1;
    waited = 0;
    while (!answer && waited < limit) begin
      check(claim && !free, $sformatf("%s: entry holds the load while it waits", what));
      @(negedge clk);
      waited++;
    end
    check(answer && answer_rsp.data == data, $sformatf(
          "%s: answer 0x%08h from the entry, expected 0x%08h", what, answer_rsp.data, data));
    @(negedge clk);
    head_valid = 1'b0;
  endtask

  // First execution: issue, fill to a live load, commit, then the releasing VP
  task automatic first_execution(input logic [31:0] data);
    pulse_issue(Device);
    check(!free, "entry allocated with the read");
    wait_cycles(3);
    pulse_fill(data, 1'b1);
  endtask

  // Rollback before the read issues: nothing is held, the load goes to the device
  task automatic test_before_issue();
    $display("test: rollback before the read issues");
    reset_block(1'b0);
    rollback();
    head_valid = 1'b1;
    head_addr  = Device;
    #1;
    check(free && !claim && !answer, "no entry, the load goes to the device");
    head_valid = 1'b0;
    @(negedge clk);
  endtask

  // Read outstanding at the rollback and slower than the restart
  task automatic test_slow_read();
    $display("test: read outstanding, slower than the restart");
    reset_block(1'b0);
    pulse_issue(Device);
    rollback();
    head_valid = 1'b1;
    head_addr  = Device;
    wait_cycles(5);
    check(claim && !answer && !free && errors == 0, "re-executed load waits for the fill");
    // The squashed load is gone, so the fill is not live
    fill = 1'b1;
    fill_rsp = '{data: 32'hA5A5_0001, resp: AxiRespOkay};
    #1;
    check(!answer, "no answer in the cycle of the fill");
    @(negedge clk);
    fill = 1'b0;
    check(answer && answer_rsp.data == 32'hA5A5_0001, "answered from the fill");
    @(negedge clk);
    head_valid = 1'b0;
    check(answers == 1, $sformatf("%0d answers from the entry, expected 1", answers));
    check(!free && !claim, "consumed entry held until its VP");
    pulse_commit(OpcodeLoad);
    pulse_vp();
    check(free, "released at the VP after the commit");
  endtask

  // Rollback after the response, before the commit
  task automatic test_after_response();
    $display("test: rollback after the response, before the commit");
    reset_block(1'b1);
    first_execution(32'h0000_0011);
    wait_cycles(2);
    rollback();
    check(!free, "entry kept through the rollback");
    expect_replay(32'h0000_0011, 2, "after response");
    check(answers == 1, "one answer from the entry");
  endtask

  // Rollback after the commit, before the VP
  task automatic test_after_commit();
    $display("test: rollback after the commit, before the VP");
    reset_block(1'b1);
    first_execution(32'h0000_0022);
    wait_cycles(4);
    pulse_commit(OpcodeLoad);
    wait_cycles(2);
    rollback();
    check(!free, "entry kept, the VP after the commit was not taken");
    // The VP the rollback returns to comes before the load, so no commit is seen yet
    pulse_vp();
    check(!free, "a VP without the re-executed commit keeps the entry");
    expect_replay(32'h0000_0022, 2, "after commit");
    wait_cycles(4);
    pulse_commit(OpcodeLoad);
    pulse_vp();
    check(free, "released at the VP after the re-executed commit");
  endtask

  // A forced VP between the issue and the commit
  task automatic test_vp_before_commit();
    $display("test: VP between issue and commit");
    reset_block(1'b0);
    pulse_issue(Device);
    pulse_vp();
    check(!free, "VP before the fill keeps the entry");
    pulse_fill(32'h0000_0033, 1'b1);
    pulse_vp();
    check(!free, "VP after the answer but before the commit keeps the entry");
    rollback();
    expect_replay(32'h0000_0033, 2, "after early VPs");
    wait_cycles(1);
    pulse_commit(OpcodeLoad);
    // The commit of the VP cycle counts, so a VP together with the commit releases
    vp = 1'b1;
    commit.valid = 1'b1;
    commit.insn = {25'h0, OpcodeLoad};
    @(negedge clk);
    vp = 1'b0;
    commit = '0;
    check(free, "released");
  endtask

  // Older records still in the stagger line do not count as the load's commit
  task automatic test_stagger();
    $display("test: lockstep stagger line");
    reset_block(1'b1);
    pulse_issue(Device);
    // The fill cycle's answer is followed by two older load records on the aligned stream
    fill = 1'b1;
    fill_rsp = '{data: 32'h0000_0044, resp: AxiRespOkay};
    fill_live = 1'b1;
    @(negedge clk);
    fill = 1'b0;
    fill_live = 1'b0;
    vp = 1'b1;
    commit.valid = 1'b1;
    commit.insn = {25'h0, OpcodeLoad};
    @(negedge clk);
    @(negedge clk);
    vp = 1'b0;
    commit = '0;
    check(!free, "older load records in the stagger line release nothing");
    pulse_commit(OpcodeAlu);
    pulse_vp();
    check(!free, "a commit that is not a load releases nothing");
    pulse_commit(OpcodeLoad);
    pulse_vp();
    check(free, "released after the load's own commit");
  endtask

  // A consumed entry answers nothing and holds back a new device load until its release
  task automatic test_consumed();
    $display("test: consumed entry and the next device load");
    reset_block(1'b0);
    first_execution(32'h0000_0055);
    head_valid = 1'b1;
    head_addr  = Device;
    wait_cycles(3);
    check(!claim && !answer && !free && errors == 0, "next load waits, not answered, no error");
    pulse_commit(OpcodeLoad);
    pulse_vp();
    check(free && !claim, "released, the next load goes to the device");
    head_valid = 1'b0;
    @(negedge clk);
  endtask

  // A device load right behind the last one waits for that load's commit before it asks for a VP
  task automatic test_back_to_back();
    $display("test: back-to-back device loads in lockstep");
    reset_block(1'b1);
    first_execution(32'h0000_0077);
    head_valid = 1'b1;
    head_addr  = Device;
    wait_cycles(1);
    check(!committed && !free && !claim, "next load waits, the entry cannot be released yet");
    pulse_vp();
    check(!free, "a VP ahead of the load's aligned commit keeps the entry");
    wait_cycles(2);
    pulse_commit(OpcodeLoad);
    check(committed && !free, "commit seen, the next VP releases the entry");
    pulse_vp();
    check(free && !committed, "released");
    head_valid = 1'b0;
    @(negedge clk);
  endtask

  // A re-executed load that does not match the entry is an error, reported once
  task automatic test_mismatch();
    $display("test: re-executed load that does not match");
    reset_block(1'b0);
    first_execution(32'h0000_0066);
    rollback();
    head_valid = 1'b1;
    head_addr  = Other;
    #1;
    check(
        error.valid && error.cause == ERR_DEVICE_REPLAY && !error.validated &&
          error.addr == 32'h4000_0004,
        $sformatf("mismatch reported, cause %0d address 0x%08h", error.cause, error.addr));
    check(claim && !answer && !free, "the mismatching load is neither answered nor sent");
    wait_cycles(4);
    check(errors == 1, $sformatf("%0d reports, expected 1", errors));
    head_valid = 1'b0;
    rollback();
    expect_replay(32'h0000_0066, 2, "after the mismatch rollback");
    check(errors == 1, "no further report");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    test_before_issue();
    test_slow_read();
    test_after_response();
    test_after_commit();
    test_vp_before_commit();
    test_stagger();
    test_consumed();
    test_back_to_back();
    test_mismatch();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "replay unit test failed");
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "watchdog expired");
  end

endmodule
