// Directed tests of the error counter

localparam int unsigned ErrCountWriteLatency = 24;
localparam int unsigned ErrCountHoldCycles = 200;
localparam int unsigned ErrCountHoldLimit = 5;
localparam int unsigned ErrCountQuiet = 100;
localparam int unsigned ErrCountScanLimit = 20000;
localparam int unsigned ErrCountDrainFlagDelay = 3;

typedef struct {
  logic [31:0] errors;
  logic [31:0] parity_rollbacks;
  logic [31:0] all_rollbacks;
  logic [31:0] slverr;
} err_count_snapshot_t;

// Error flags seen at the ports while a case runs: a parity input in the cycle its record
// reaches the aligned stream, a failed drain write three cycles after its B handshake
bit err_count_armed;
bit err_count_cycles[longint unsigned];
longint unsigned err_count_parity[NumCores][$];
longint unsigned err_count_slverr[$];
logic [31:0] err_count_pages[NumContexts];

initial begin
  err_count_armed = 1'b0;
end

always @(posedge srr_tb_top.clk) begin
  if (err_count_armed && srr_tb_top.rst_n) begin
    for (int core = 0; core < NumCores; core++) begin
      if (srr_tb_top.dut_core_parity_error[core]) begin
        longint unsigned flag;
        flag = srr_tb_top.cycle + 64'(parity_delay(core));
        err_count_parity[core].push_back(flag);
        err_count_cycles[flag] = 1'b1;
      end
    end
    if (srr_tb_top.mem_axi_rsp.b_valid && srr_tb_top.mem_axi_req.b_ready &&
        srr_tb_top.mem_axi_rsp.b.resp != AxiRespOkay) begin
      err_count_slverr.push_back(srr_tb_top.cycle + 64'(ErrCountDrainFlagDelay));
      err_count_cycles[srr_tb_top.cycle+64'(ErrCountDrainFlagDelay)] = 1'b1;
    end
  end
end

// Flags of the case so far, in order of source
function automatic string err_count_flag_list();
  string text;
  text = "";
  for (int core = 0; core < NumCores; core++) begin
    if (err_count_parity[core].size() > 4) begin
      text = {
        text,
        $sformatf(
            " parity of core%0d in %0d cycles, %0d to %0d",
            core,
            err_count_parity[core].size(),
            err_count_parity[core][0],
            err_count_parity[core][err_count_parity[core].size()-1]
        )
      };
    end else begin
      foreach (err_count_parity[core][index]) begin
        text = {text, $sformatf(" parity of core%0d in %0d", core, err_count_parity[core][index])};
      end
    end
  end
  foreach (err_count_slverr[index]) begin
    text = {text, $sformatf(" SLVERR flagged in %0d", err_count_slverr[index])};
  end
  return (text.len() == 0) ? " none" : text;
endfunction

// Scratch page of a loaded program, where its failing writes go
function automatic logic [31:0] err_count_page(input string hex);
  return (symbol_address(hex, "main") + 32'h0008_0000) & 32'hFFFF_F000;
endfunction

task automatic err_count_read(output err_count_snapshot_t snapshot);
  srr_tb_top.u_tests.read_register(RegErrCount, snapshot.errors);
  srr_tb_top.u_tests.read_register(RollbackParity, snapshot.parity_rollbacks);
  srr_tb_top.u_tests.read_register(RegCntSlverr, snapshot.slverr);
  rollbacks(snapshot.all_rollbacks);
endtask

// Wait for a VP of every context of the mode, then until both cores run
task automatic err_count_settle(input string what);
  int unsigned waited;
  bit seen;
  for (int ctx = 0; ctx < NumContexts; ctx++) begin
    if (srr_tb_top.mode == MODE_SPLIT || ctx == 0) begin
      wait_vp(ctx, 5000, seen);
      srr_tb_top.u_tests.check(seen, $sformatf("%s: no VP of context %0d", what, ctx));
    end
  end
  srr_tb_top.wait_cycles(20);
  waited = 0;
  while ((srr_tb_top.core_halted != 2'b00 || srr_tb_top.dut_core_restore[0].abort ||
          srr_tb_top.dut_core_restore[1].abort || srr_tb_top.dut_core_restore[0].halt ||
          srr_tb_top.dut_core_restore[1].halt) && waited < 2000) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end
  srr_tb_top.u_tests.check(srr_tb_top.core_halted == 2'b00, {what, ": the cores do not run"});
  @(negedge srr_tb_top.clk);
endtask

// Clear the log, take the counters and watch the flags from here on
task automatic err_count_begin(output err_count_snapshot_t first_counts);
  clear_error_log();
  err_count_read(first_counts);
  err_count_cycles.delete();
  err_count_slverr.delete();
  for (int core = 0; core < NumCores; core++) begin
    err_count_parity[core].delete();
    beat_zero_cycles[core].delete();
    first_abort_cycle[core]  = 0;
    first_halted_cycle[core] = 0;
  end
  err_count_armed = 1'b1;
  @(negedge srr_tb_top.clk);
endtask

// Wait until the last core of each given context has restarted since the case began
task automatic err_count_wait_restarts(input string what,
                                       input int unsigned restarts_before[NumCores],
                                       input logic [NumContexts-1:0] contexts);
  int unsigned waited;
  bit done;
  waited = 0;
  forever begin
    done = 1'b1;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (contexts[ctx] && restarts[last_core(ctx)] == restarts_before[last_core(ctx)]) begin
        done = 1'b0;
      end
    end
    if (done || srr_tb_top.reset_request || waited > 400) begin
      break;
    end
    @(negedge srr_tb_top.clk);
    waited++;
  end
  srr_tb_top.u_tests.check(done && !srr_tb_top.reset_request, $sformatf(
                           "%s: contexts %b not restarted after %0d cycles, reset request %0d",
                           what,
                           contexts,
                           waited,
                           srr_tb_top.reset_request
                           ));
endtask

// Abort of a context since the case began: its first cycle and the first cycle of the restore
// that follows it, both 0 when a core of the context has not aborted and halted
function automatic void err_count_abort(input int ctx, output longint unsigned abort_cycle,
                                        output longint unsigned restore_begin);
  longint unsigned acknowledge;
  acknowledge   = 0;
  abort_cycle   = 0;
  restore_begin = 0;
  for (int core = 0; core < NumCores; core++) begin
    if (srr_tb_top.mode == MODE_LOCKSTEP || core == ctx) begin
      if (first_abort_cycle[core] == 0 || first_halted_cycle[core] == 0) begin
        abort_cycle = 0;
        return;
      end
      if (first_abort_cycle[core] > abort_cycle) begin
        abort_cycle = first_abort_cycle[core];
      end
      if (first_halted_cycle[core] > acknowledge) begin
        acknowledge = first_halted_cycle[core];
      end
    end
  end
  restore_begin = acknowledge + ((srr_tb_top.mode == MODE_LOCKSTEP) ? 64'd3 : 64'd1);
  if (restore_begin < abort_cycle + 2) begin
    restore_begin = abort_cycle + 2;
  end
endfunction

// Counters and log after a case: ERR_COUNT rises once per cycle with a flag, the rollback
// counters by the rollbacks given, CNT_SLVERR once per failed drain write, and the log holds the
// first report in flag order
task automatic err_count_check(input string what, input err_count_snapshot_t first_counts,
                               input int unsigned expected_rollbacks,
                               input logic [31:0] expected_info, input logic [31:0] info_mask,
                               input logic [31:0] expected_address);
  err_count_snapshot_t last_counts;
  logic [31:0] info;
  logic [31:0] address;
  logic [31:0] errors;
  logic [31:0] parity_rollbacks;
  logic [31:0] all_rollbacks;
  logic [31:0] slverr;
  srr_tb_top.wait_cycles(ErrCountQuiet);
  err_count_armed = 1'b0;
  err_count_read(last_counts);
  srr_tb_top.u_tests.read_register(RegErrInfo, info);
  srr_tb_top.u_tests.read_register(RegErrAddr, address);
  errors = last_counts.errors - first_counts.errors;
  parity_rollbacks = last_counts.parity_rollbacks - first_counts.parity_rollbacks;
  all_rollbacks = last_counts.all_rollbacks - first_counts.all_rollbacks;
  slverr = last_counts.slverr - first_counts.slverr;
  srr_tb_top.u_tests.note($sformatf(
                          "%s: flags%s; ERR_COUNT +%0d, CNT_RB_PARITY +%0d, CNT_SLVERR +%0d, ERR_INFO %08x, ERR_ADDR %08x",
                          what,
                          err_count_flag_list(),
                          errors,
                          parity_rollbacks,
                          slverr,
                          info,
                          address
                          ));
  srr_tb_top.u_tests.check(errors == 32'(err_count_cycles.num()), $sformatf(
                           "%s: ERR_COUNT rose by %0d, expected %0d, one for each cycle with a flag",
                           what,
                           errors,
                           err_count_cycles.num()
                           ));
  srr_tb_top.u_tests.check(
      parity_rollbacks == 32'(expected_rollbacks) && all_rollbacks == 32'(expected_rollbacks),
      $sformatf(
      "%s: CNT_RB_PARITY rose by %0d and all rollback counters by %0d, expected %0d",
      what,
      parity_rollbacks,
      all_rollbacks,
      expected_rollbacks
      ));
  srr_tb_top.u_tests.check(
      slverr == 32'(err_count_slverr.size()), $sformatf(
      "%s: CNT_SLVERR rose by %0d, expected %0d", what, slverr, err_count_slverr.size()));
  srr_tb_top.u_tests.check((info & info_mask) == expected_info && address == expected_address,
                           $sformatf(
                           "%s: ERR_INFO %08x and ERR_ADDR %08x, expected %08x under mask %08x and %08x (the first report)",
                           what,
                           info,
                           address,
                           expected_info,
                           info_mask,
                           expected_address
                           ));
endtask

// Log entry of a parity error of a context
function automatic logic [31:0] err_count_parity_info(input int ctx);
  return ErrInfoValid | ParityCause | ((ctx == 1) ? ErrInfoContext : 32'h0);
endfunction

// Two parity errors: first_core flagged in cycle f and second_core in f + offset, inside the
// abort of the rollback that the first one starts, or in the same cycle for an offset of 0. Two
// flags in one cycle are one ERR_COUNT step, and the log then takes context 0.
task automatic err_count_parity_case(input string what, input int first_core, input int second_core,
                                     input int unsigned offset, output int unsigned recoveries);
  err_count_snapshot_t first_counts;
  int unsigned restarts_before[NumCores];
  longint unsigned target;
  longint unsigned first_raise;
  longint unsigned second_raise;
  longint unsigned first_flag;
  longint unsigned second_flag;
  longint unsigned abort_cycle;
  longint unsigned restore_begin;
  int first_ctx;
  int second_ctx;
  int logged_ctx;
  bit first_done;
  bit second_done;
  bit reached;
  first_ctx  = context_of(first_core);
  second_ctx = context_of(second_core);
  err_count_settle(what);
  err_count_begin(first_counts);
  restarts_before = restarts;

  // Raise each input in the cycle that puts its flag where the case needs it
  target = srr_tb_top.cycle + 2 + 64'(StaggerCycles);
  first_raise = target - 1 - 64'(parity_delay(first_core));
  second_raise = target + 64'(offset) - 1 - 64'(parity_delay(second_core));
  first_done = 1'b0;
  second_done = 1'b0;
  first_flag = 0;
  second_flag = 0;
  while (!first_done || !second_done) begin
    if (srr_tb_top.cycle == first_raise) begin
      parity_now(first_core, first_flag);
      first_done = 1'b1;
    end
    if (srr_tb_top.cycle == second_raise) begin
      parity_now(second_core, second_flag);
      second_done = 1'b1;
    end
    @(negedge srr_tb_top.clk);
  end
  err_count_wait_restarts(what, restarts_before, 2'(1 << first_ctx) | 2'(1 << second_ctx));

  // The second flag must fall inside the abort of the first context
  err_count_abort(first_ctx, abort_cycle, restore_begin);
  reached = first_flag == target && second_flag == target + 64'(offset) &&
      err_count_parity[0].size() + err_count_parity[1].size() == 2 &&
      err_count_parity[first_core].size() != 0 && err_count_parity[first_core][0] == first_flag &&
      err_count_parity[second_core].size() != 0 &&
      err_count_parity[second_core][err_count_parity[second_core].size()-1] == second_flag &&
      abort_cycle != 0 && (offset == 0 || (abort_cycle <= second_flag && second_flag < restore_begin));
  srr_tb_top.u_tests.note($sformatf(
                          "%s: parity of core%0d flagged in %0d, of core%0d in %0d; context %0d aborts from %0d, restores from %0d",
                          what,
                          first_core,
                          first_flag,
                          second_core,
                          second_flag,
                          first_ctx,
                          abort_cycle,
                          restore_begin
                          ));
  srr_tb_top.u_tests.check(reached, {what, ": case not reached, the flags are not where planned"});
  logged_ctx = (offset == 0 && second_ctx < first_ctx) ? second_ctx : first_ctx;
  err_count_check(what, first_counts, (first_ctx == second_ctx) ? 1 : 2, err_count_parity_info(
                  logged_ctx), 32'hFFFF_FFFF, 32'h0);
  recoveries = (first_ctx == second_ctx) ? 1 : 2;
endtask

// Split mode: a drain write of the other context fails with SLVERR, its B taken offset cycles
// after the flag of the parity error of parity_core. From an offset of 1 on the B falls inside
// the abort of the rollback, at 0 in the cycle of the flag, and at -1 the drain error comes first
// in flag order and is the one logged.
task automatic err_count_slverr_case(input string what, input int parity_core, input int offset,
                                     output int unsigned recoveries);
  err_count_snapshot_t first_counts;
  int unsigned restarts_before[NumCores];
  int unsigned responses;
  int unsigned waited;
  int failing_ctx;
  logic [31:0] base;
  logic [31:0] bytes;
  logic [31:0] expected_info;
  logic [31:0] info_mask;
  logic [31:0] expected_address;
  longint unsigned predicted;
  longint unsigned raise_cycle;
  longint unsigned flag;
  longint unsigned slverr_flag;
  longint planned_cycle;
  longint unsigned abort_cycle;
  longint unsigned restore_begin;
  bit found;
  bit reached;
  failing_ctx = 1 - parity_core;
  recoveries  = 0;
  err_count_settle(what);
  err_count_begin(first_counts);
  restarts_before = restarts;

  // Make memory fail the next write to the scratch page of the other context
  found = 1'b0;
  waited = 0;
  while (!found && waited < ErrCountScanLimit) begin
    if (srr_tb_top.mem_axi_req.aw_valid && srr_tb_top.mem_axi_rsp.aw_ready &&
        (srr_tb_top.mem_axi_req.aw.addr & 32'hFFFF_F000) == err_count_pages[failing_ctx]) begin
      found = 1'b1;
    end else begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
  end
  srr_tb_top.u_tests.check(
      found, $sformatf(
      "%s: case not reached, no write to the scratch page %08x", what, err_count_pages[failing_ctx]
      ));
  if (!found) begin
    err_count_armed = 1'b0;
    return;
  end
  base = {srr_tb_top.mem_axi_req.aw.addr[31:2], 2'b00};
  bytes = 4 * (32'(srr_tb_top.mem_axi_req.aw.len) + 1);
  responses = srr_tb_top.u_mem.error_responses;
  srr_tb_top.u_mem.set_error_range(2'd0, base, bytes, AxiRespSlverr);

  // Its B follows the write latency after its last beat, which memory always presents then, and
  // the block flags it three cycles after the handshake
  waited = 0;
  while (srr_tb_top.u_mem.error_responses == responses && waited < 1000) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end
  srr_tb_top.u_mem.set_error_range(2'd0, 32'h0, 32'h0, AxiRespOkay);
  predicted = srr_tb_top.cycle + 64'(ErrCountWriteLatency) + 64'(ErrCountDrainFlagDelay);

  // Raise the parity input so that the drain error is flagged offset cycles after it
  raise_cycle =
      64'(longint'(predicted) - longint'(offset) - 1 - longint'(parity_delay(parity_core)));
  while (srr_tb_top.cycle < raise_cycle) begin
    @(negedge srr_tb_top.clk);
  end
  parity_now(parity_core, flag);
  err_count_wait_restarts(what, restarts_before, 2'(1 << parity_core));
  waited = 0;
  while (err_count_slverr.size() == 0 && waited < 200) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end

  // From an offset of 1 on the failed write's flag must fall inside the abort
  err_count_abort(parity_core, abort_cycle, restore_begin);
  slverr_flag = (err_count_slverr.size() != 0) ? err_count_slverr[0] : 0;
  planned_cycle = longint'(flag) + longint'(offset);
  reached = err_count_slverr.size() == 1 && longint'(slverr_flag) == planned_cycle &&
      err_count_parity[parity_core].size() == 1 && err_count_parity[parity_core][0] == flag &&
      err_count_parity[failing_ctx].size() == 0 && abort_cycle != 0 &&
      (offset < 1 || (abort_cycle <= slverr_flag && slverr_flag < restore_begin));
  srr_tb_top.u_tests.note($sformatf(
                          "%s: parity of core%0d flagged in %0d, SLVERR of the write to %08x of context %0d flagged in %0d (predicted %0d); context %0d aborts from %0d, restores from %0d",
                          what,
                          parity_core,
                          flag,
                          base,
                          failing_ctx,
                          slverr_flag,
                          predicted,
                          parity_core,
                          abort_cycle,
                          restore_begin
                          ));
  srr_tb_top.u_tests.check(
      reached, {what, ": case not reached, the failed write's flag is not where planned"});

  // The drain error is logged only when it comes first. The specification does not say whether
  // a failed write is uncorrectable, so that bit is left out.
  if (offset < 0) begin
    expected_info = ErrInfoValid | 32'(ERR_DRAIN_RESPONSE) | ErrInfoValidated |
        ((failing_ctx == 1) ? ErrInfoContext : 32'h0);
    info_mask = ~ErrInfoUncorrectable;
    expected_address = base;
  end else begin
    expected_info = err_count_parity_info(parity_core);
    info_mask = 32'hFFFF_FFFF;
    expected_address = 32'h0;
  end
  err_count_check(what, first_counts, 1, expected_info, info_mask, expected_address);
  recoveries = 1;
endtask

// Boot t_err_count in split mode, with every B due exactly the write latency after its last beat
task automatic err_count_split_boot(input string what);
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_SPLIT, "t_err_count", "t_err_count", 256);
  srr_tb_top.u_mem.set_write_latency(ErrCountWriteLatency);
  srr_tb_top.u_mem.set_ready_percent(100);
  err_count_pages[0] = err_count_page("t_err_count_0.hex");
  err_count_pages[1] = err_count_page("t_err_count_1.hex");
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(400);
endtask

// Failed drain writes of one context around the parity error of the other, from first_offset to
// last_offset cycles after its flag
task automatic err_count_slverr_cases(input string what, input int first_offset,
                                      input int last_offset,
                                      inout int unsigned expected_recoveries);
  int unsigned recoveries;
  for (int parity_core = 0; parity_core < NumCores; parity_core++) begin
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      err_count_slverr_case($sformatf(
                            "%s, parity of core%0d, SLVERR of context %0d %0d cycles after it",
                            what,
                            parity_core,
                            1 - parity_core,
                            offset
                            ), parity_core, offset, recoveries);
      expected_recoveries += recoveries;
    end
  end
endtask

// Split mode: two parity errors of two contexts, a failed drain write during a rollback and two
// parity errors of one core, each second error flagged one and two cycles after the first, and
// the first two also in the same cycle
task automatic test_err_count_split();
  int unsigned recoveries;
  int unsigned expected_recoveries;
  string what;
  what = "err_count_split: t_err_count, split mode";
  err_count_split_boot(what);
  expected_recoveries = 0;

  // Both contexts roll back
  for (int first_core = 0; first_core < NumCores; first_core++) begin
    for (int unsigned offset = 0; offset <= 2; offset++) begin
      err_count_parity_case($sformatf(
                            "%s, parity of core%0d, then of core%0d %0d cycles later",
                            what,
                            first_core,
                            1 - first_core,
                            offset
                            ), first_core, 1 - first_core, offset, recoveries);
      expected_recoveries += recoveries;
    end
  end

  // A drain write of one context fails while the other aborts
  err_count_slverr_cases(what, 1, 2, expected_recoveries);

  // One core twice
  for (int core = 0; core < NumCores; core++) begin
    for (int unsigned offset = 1; offset <= 2; offset++) begin
      err_count_parity_case($sformatf(
                            "%s, parity of core%0d twice, %0d cycles apart", what, core, offset),
                            core, core, offset, recoveries);
      expected_recoveries += recoveries;
    end
  end
  srr_tb_top.u_tests.finish_program();
  end_case(what, expected_recoveries);
endtask

// Split mode: a failed drain write is flagged three cycles after its B handshake, so one flagged a
// cycle before a parity flag is two ERR_COUNT steps and is the report logged, and one flagged in
// the cycle of the parity flag is one step
task automatic test_err_count_drain_flag();
  int unsigned expected_recoveries;
  string what;
  what = "err_count_drain_flag: t_err_count, split mode";
  err_count_split_boot(what);
  expected_recoveries = 0;
  err_count_slverr_cases(what, -1, 0, expected_recoveries);
  srr_tb_top.u_tests.finish_program();
  end_case(what, expected_recoveries);
endtask

// Lockstep: two parity errors of one context, the second inside the abort of the first
task automatic test_err_count_lockstep();
  int first_cores[4] = '{0, 1, 1, 0};
  int second_cores[4] = '{0, 1, 0, 1};
  int unsigned recoveries;
  int unsigned expected_recoveries;
  string what;
  what = "err_count_lockstep: t_err_count, lockstep";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "t_err_count", "", 256);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(400);
  expected_recoveries = 0;
  for (int variant = 0; variant < 4; variant++) begin
    for (int unsigned offset = 1; offset <= 2; offset++) begin
      err_count_parity_case($sformatf(
                            "%s, parity of core%0d, then of core%0d %0d cycles later",
                            what,
                            first_cores[variant],
                            second_cores[variant],
                            offset
                            ), first_cores[variant], second_cores[variant], offset, recoveries);
      expected_recoveries += recoveries;
    end
  end
  srr_tb_top.u_tests.finish_program();
  end_case(what, expected_recoveries);
endtask

// Split mode: a parity input held high is one error in every cycle, through the rollback, the
// restarts of its restore and the escalation
task automatic test_err_count_held();
  for (int core = 0; core < NumCores; core++) begin
    err_count_snapshot_t first_counts;
    logic [31:0] status;
    bit reached;
    string what;
    what = $sformatf(
        "err_count_held: t_err_count, split mode, RETRY_LIMIT %0d, parity of core%0d held high for %0d cycles",
        ErrCountHoldLimit,
        core,
        ErrCountHoldCycles
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(MODE_SPLIT, "t_err_count", "t_err_count", 256);
    srr_tb_top.reg_write(RegRetryLimit, 32'(ErrCountHoldLimit));
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(400);
    err_count_settle(what);
    err_count_begin(first_counts);

    // Hold the input for exactly ErrCountHoldCycles cycles
    if (core == 0) begin
      srr_tb_top.u_core0.hold_parity_error(1'b1);
    end else begin
      srr_tb_top.u_core1.hold_parity_error(1'b1);
    end
    repeat (ErrCountHoldCycles) @(negedge srr_tb_top.clk);
    srr_tb_top.u_core0.hold_parity_error(1'b0);
    srr_tb_top.u_core1.hold_parity_error(1'b0);
    srr_tb_top.wait_cycles(4);
    reached = err_count_parity[core].size() == ErrCountHoldCycles &&
        err_count_parity[1-core].size() == 0 && srr_tb_top.reset_request;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: %0d flags of core%0d, escalation flag in cycle %0d",
                            what,
                            err_count_parity[core].size(),
                            core,
                            reset_request_flag()
                            ));
    srr_tb_top.u_tests.check(reached, $sformatf(
                             "%s: case not reached, %0d flags and reset request %0d",
                             what,
                             err_count_parity[core].size(),
                             srr_tb_top.reset_request
                             ));
    err_count_check(what, first_counts, 1, err_count_parity_info(core), 32'hFFFF_FFFF, 32'h0);
    srr_tb_top.u_tests.read_register(RegStatus, status);
    srr_tb_top.u_tests.check((status & StatusEscalated) != 0, $sformatf(
                             "%s: STATUS %08x, expected ESCALATED", what, status));
    reset_after_escalation(what);
    end_case(what, 0);
  end
endtask
