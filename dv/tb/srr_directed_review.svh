// Directed tests of the design review

// Wait for the drain VP after a DRAIN write: every running core halted, then a VP of the context
task automatic wait_drain_vp(input string what, input int ctx, output bit reached);
  logic [NumCores-1:0] cores;
  int unsigned waited;
  int unsigned count;
  bit seen;
  cores   = srr_tb_top.running_cores();
  waited  = 0;
  reached = 1'b0;
  while ((srr_tb_top.core_halted & cores) != cores && waited < 20000 &&
         !srr_tb_top.reset_request) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end
  if ((srr_tb_top.core_halted & cores) != cores) begin
    srr_tb_top.u_tests.check(1'b0, {what, ": the cores never halted after DRAIN"});
    return;
  end
  count = vp_cycles[ctx].size();
  wait_vp(ctx, 2000, seen);
  srr_tb_top.u_tests.check(seen, {what, ": no VP after the cores halted"});

  // A VP taken before the commit line has emptied leaves the context halting, and the drain VP
  // follows within a few cycles
  srr_tb_top.wait_cycles(12);
  reached = seen && vp_cycles[ctx].size() > count;
endtask

// Parity input of a halted core while its context waits for the drain of a DRAIN handshake. The
// context does not run then, so each error is logged and counted in ERR_COUNT and nothing else
// happens: no rollback, no escalation, and the drain goes on until STATUS.DRAINED rises, whether
// the input is held high or pulsed once.
task automatic test_parity_drain_wait();
  srr_mode_e modes[3] = '{MODE_LOCKSTEP, MODE_SPLIT, MODE_LOCKSTEP};
  int cores[3] = '{1, 0, 1};
  bit holds[3] = '{1'b1, 1'b1, 1'b0};
  int unsigned limit;
  int unsigned hold_cycles;
  limit = 3;
  hold_cycles = 1000;
  for (int variant = 0; variant < 3; variant++) begin
    int core;
    int ctx;
    bit hold;
    bit reached;
    bit escalated;
    logic [31:0] status;
    logic [31:0] occupancy;
    logic [31:0] count;
    logic [31:0] rollbacks_before;
    logic [31:0] rollbacks_after;
    longint unsigned first_flag;
    longint unsigned aw_before;
    longint unsigned aw_during;
    int unsigned abort_before;
    int unsigned waited;
    string what;
    core = cores[variant];
    hold = holds[variant];
    ctx = (modes[variant] == MODE_SPLIT) ? core : 0;
    what = $sformatf(
        "parity_drain_wait: %s mode, parity of core%0d %s while the context drains",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        core,
        hold ? "held high" : "pulsed"
    );
    begin_case(what);

    // Writes held long enough that the drain still has entries after the drain VP
    srr_tb_top.u_tests.prepare(modes[variant], "t_fill", "t_fill", 256);
    srr_tb_top.u_mem.set_write_latency(150);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.reg_write(RegRetryLimit, 32'(limit));
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(500);
    waited = 0;
    while (writes_outstanding < 4 && waited < 20000) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    srr_tb_top.reg_write(RegCommand, CommandDrain);
    wait_drain_vp(what, ctx, reached);

    // The case needs the context draining with entries left in the journal
    srr_tb_top.u_tests.read_register(RegStatus, status);
    srr_tb_top.u_tests.read_register(RegOccupancy, occupancy);
    reached = reached && (status & StatusDrained) == 0 && occupancy != 0 &&
        status[StatusContextShift+StatusContextStride*ctx+:3] == 3'd4;
    srr_tb_top.u_tests.note(
        $sformatf("%s: STATUS %08x and OCCUPANCY %0d after the drain VP", what, status, occupancy));
    srr_tb_top.u_tests.check(reached, {
                             what, ": case not reached, no draining context with entries left"});
    if (!reached) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end

    // Raise the parity input and watch the drain and the outcome
    clear_error_log();
    srr_tb_top.reg_write(RegErrCount, 32'h0);
    rollbacks(rollbacks_before);
    @(negedge srr_tb_top.clk);
    aw_before = aw_handshakes;
    abort_before = abort_rises[last_core(ctx)];
    first_flag = srr_tb_top.cycle + 1 + 64'(parity_delay(core));
    if (hold) begin
      if (core == 0) begin
        srr_tb_top.u_core0.hold_parity_error(1'b1);
      end else begin
        srr_tb_top.u_core1.hold_parity_error(1'b1);
      end
      wait_escalation(hold_cycles, escalated);
      aw_during = aw_handshakes - aw_before;
      srr_tb_top.u_tests.read_register(RegStatus, status);
      srr_tb_top.u_tests.read_register(RegOccupancy, occupancy);
      srr_tb_top.u_tests.read_register(RegErrCount, count);
      srr_tb_top.u_core0.hold_parity_error(1'b0);
      srr_tb_top.u_core1.hold_parity_error(1'b0);
      srr_tb_top.u_tests.note($sformatf(
                              "%s: first flag in cycle %0d; after %0d cycles: escalated %0d, STATUS %08x, OCCUPANCY %0d, ERR_COUNT %0d, %0d AW handshakes, %0d aborts",
                              what,
                              first_flag,
                              hold_cycles,
                              escalated,
                              status,
                              occupancy,
                              count,
                              aw_during,
                              abort_rises[last_core(
                                  ctx
                              )] - abort_before
                              ));
      srr_tb_top.u_tests.check(!escalated && (status & StatusDrained) != 0, $sformatf(
                               "%s: %0d cycles after the first flag, escalated %0d and STATUS %08x, expected drained",
                               what,
                               hold_cycles,
                               escalated,
                               status
                               ));
      srr_tb_top.u_tests.check(abort_rises[last_core(ctx)] == abort_before, {
                               what, ": abort raised for an error of a context that does not run"});
      srr_tb_top.u_tests.check(count != 0, {what, ": the held error was not counted in ERR_COUNT"});
      flag_queue[ctx].delete();
      srr_tb_top.reset();
      end_case(what, 0);
    end else begin
      // One error: logged only, then the handshake completes
      srr_tb_top.u_tests.raise_parity_now(core);
      srr_tb_top.wait_cycles(200);
      rollbacks(rollbacks_after);
      srr_tb_top.u_tests.read_register(RegErrCount, count);
      srr_tb_top.u_tests.note($sformatf(
                              "%s: flag in cycle %0d, %0d rollbacks and %0d aborts after it",
                              what,
                              first_flag,
                              rollbacks_after - rollbacks_before,
                              abort_rises[last_core(
                                  ctx
                              )] - abort_before
                              ));
      srr_tb_top.u_tests.check(rollbacks_after == rollbacks_before && abort_rises[last_core(ctx
                               )] == abort_before, $sformatf(
                               "%s: %0d rollbacks after a parity error while the context drains, expected none",
                               what,
                               rollbacks_after - rollbacks_before
                               ));
      srr_tb_top.u_tests.check(count != 0, {what, ": the error was not counted in ERR_COUNT"});
      flag_queue[ctx].delete();
      srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
      srr_tb_top.reg_write(RegCommand, CommandResume);
      srr_tb_top.u_tests.wait_status(StatusDrained, 32'h0, {what, ": resume"});
      srr_tb_top.u_tests.finish_program();
      end_case(what, 0);
    end
  end
endtask

// Two word-address bits of a validated entry's tag in lockstep, with writes in flight and AWREADY
// held low: the repair decode is uncorrectable, the block escalates with cause 7, and every write
// that memory accepted gets its B (Escalation section)
task automatic test_tag_repair_fail();
  for (int variant = 0; variant < 2; variant++) begin
    srr_mode_e mode;
    int ctx;
    int index;
    int slot;
    logic [31:0] address;
    logic [31:0] flopped;
    longint unsigned inject_cycle;
    int unsigned waited;
    bit escalated;
    string what;
    mode = (variant == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
    ctx = (mode == MODE_SPLIT) ? 1 : 0;
    what = $sformatf(
        "tag_repair_fail: %s mode, two tag address bits of a validated entry, AWREADY held low",
        srr_tb_top.u_tests.mode_name(
            mode
        )
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(mode, "t_fill", "t_fill", 256);
    srr_tb_top.u_mem.set_write_latency(80);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(400);

    // A validated entry well behind the drain head, with writes in flight
    waited = 0;
    slot   = -1;
    while ((slot < 0 || writes_outstanding < 4) && waited < 20000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      pick_unread_entry(ctx, DrainLookahead, index, slot, address);
    end
    srr_tb_top.u_tests.check(slot >= 0 && writes_outstanding >= 4, {
                             what, ": no validated entry behind the drain with writes in flight"});
    if (slot < 0) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end
    forbid_from(ctx, index);

    // Hold AWREADY low, so that an AW waits at the port when the block escalates
    srr_tb_top.u_mem.set_aw_hold(1'b1);
    waited = 0;
    while (!srr_tb_top.mem_axi_req.aw_valid && waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    flopped = address ^ 32'h0000_0030;
    srr_tb_top.u_sites.flip_journal_tag(32'(slot), TagBits'(32'h0000_000c));
    inject_cycle = srr_tb_top.cycle;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: tag address bits 2 and 3 of entry %0d (%08x) flipped in cycle %0d, %0d writes outstanding, AWVALID %0d",
                            what,
                            slot,
                            address,
                            inject_cycle,
                            writes_outstanding,
                            srr_tb_top.mem_axi_req.aw_valid
                            ));
    wait_escalation(200, escalated);
    srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
    srr_tb_top.wait_cycles(30);
    srr_tb_top.u_mem.set_aw_hold(1'b0);
    if (escalated) begin
      srr_tb_top.wait_cycles(2);
      check_contained(what, reset_request_flag());
      check_escalated(what, TagParityCause);
      check_logged(what, TagParityCause, 1'b1, flopped);
    end
    forbidden_armed = 1'b0;
    reset_after_escalation(what);
    end_case(what, 0);
  end
endtask

// Lockstep: the valid bit of one core's record flipped past its parity check, so that only one
// record of the compared pair is valid. The mismatch rolls back with cause 1, and ERR_ADDR holds
// the PC of core 0's record, or of core 1's record when core 0 presents none (Error log section).
task automatic test_commit_valid_mismatch();
  int flipped_cores[2] = '{0, 1};
  int unsigned caught;
  string what;
  what = "commit_valid_mismatch: sort, lockstep";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  caught = 0;
  for (int attempt = 0; attempt < 2; attempt++) begin
    srr_commit_t mask;
    srr_commit_t history[StaggerCycles+1];
    srr_commit_t flipped;
    srr_commit_t partner;
    logic [31:0] expected;
    logic [31:0] info;
    logic [31:0] address;
    longint unsigned flip_cycle;
    int unsigned parity_before[NumCores];
    int unsigned waited;
    int core;
    bit found;
    bit restarted;
    string step;
    core = flipped_cores[attempt];
    step = $sformatf("%s, valid bit of core%0d's record cleared", what, core);
    clear_error_log();
    parity_before[0] = srr_tb_top.u_core0.parity_raised;
    parity_before[1] = srr_tb_top.u_core1.parity_raised;

    // Wait until both cores run, keeping core 0's last records
    history = '{default: '0};
    waited = 0;
    while ((waited <= StaggerCycles || srr_tb_top.core_halted != 2'b00 ||
            srr_tb_top.dut_core_restore[0].abort || srr_tb_top.dut_core_restore[0].halt) &&
           waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = StaggerCycles; index > 0; index--) begin
        history[index] = history[index-1];
      end
      history[0] = srr_tb_top.dut_core_commit[0];
    end

    // Clear the valid bit of the next record of the chosen core
    mask = '0;
    mask.valid = 1'b1;
    if (core == 0) begin
      srr_tb_top.u_core0.flip_commit_output(mask);
    end else begin
      srr_tb_top.u_core1.flip_commit_output(mask);
    end

    // Find the dropped record and the record of the other core in its pair
    found = 1'b0;
    waited = 0;
    flip_cycle = 0;
    while (!found && waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = StaggerCycles; index > 0; index--) begin
        history[index] = history[index-1];
      end
      history[0] = srr_tb_top.dut_core_commit[0];
      if (core == 0 &&
          srr_tb_top.u_core0.flip_commit_done == srr_tb_top.u_core0.flip_commit_requests) begin
        found = 1'b1;
        flipped = srr_tb_top.dut_core_commit[0];
        flip_cycle = srr_tb_top.cycle;
      end
      if (core == 1 &&
          srr_tb_top.u_core1.flip_commit_done == srr_tb_top.u_core1.flip_commit_requests) begin
        found = 1'b1;
        flipped = srr_tb_top.dut_core_commit[1];
        partner = history[StaggerCycles];
        flip_cycle = srr_tb_top.cycle;
      end
    end
    srr_tb_top.u_tests.check(found && !flipped.valid, {step, ": no dropped record seen"});
    if (!found) begin
      break;
    end

    // Core 1 presents core 0's dropped instruction two cycles later
    if (core == 0) begin
      partner = '0;
      for (int index = 0; index < StaggerCycles && !partner.valid; index++) begin
        @(negedge srr_tb_top.clk);
        if (srr_tb_top.dut_core_commit[1].valid && srr_tb_top.dut_core_commit[1].pc == flipped.pc) begin
          partner = srr_tb_top.dut_core_commit[1];
        end
      end
      expected = partner.pc;
      srr_tb_top.u_tests.check(partner.valid && partner.pc == flipped.pc, $sformatf(
                               "%s: core 1's record of the pair at pc %08x, valid %0d, expected pc %08x",
                               step,
                               partner.pc,
                               partner.valid,
                               flipped.pc
                               ));
      add_flag(0, flip_cycle + 1 + 64'(StaggerCycles));
    end else begin
      expected = partner.pc;
      srr_tb_top.u_tests.check(partner.valid && partner.pc == flipped.pc, $sformatf(
                               "%s: core 0's record of the pair at pc %08x, valid %0d, expected pc %08x",
                               step,
                               partner.pc,
                               partner.valid,
                               flipped.pc
                               ));
      add_flag(0, flip_cycle + 1);
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: record of pc %08x dropped in cycle %0d, expected ERR_ADDR %08x",
                            step,
                            flipped.pc,
                            flip_cycle,
                            expected
                            ));

    // Expect a rollback with cause 1 and the PC of the valid record
    wait_restart(0, 300, restarted);
    srr_tb_top.u_tests.check(restarted && !srr_tb_top.reset_request, {
                             step, ": no rollback after the commit mismatch"});
    srr_tb_top.u_tests.check(
        srr_tb_top.u_core0.parity_raised == parity_before[0] &&
            srr_tb_top.u_core1.parity_raised == parity_before[1],
        {step, ": a parity input rose with the flip"});
    srr_tb_top.u_tests.read_register(RegErrInfo, info);
    srr_tb_top.u_tests.read_register(RegErrAddr, address);
    srr_tb_top.u_tests.check(
        (info & ErrInfoValid) != 0 && info[3:0] == CommitMismatchCause[3:0] &&
            (info & (ErrInfoContext | ErrInfoValidated | ErrInfoUncorrectable)) == 0,
        $sformatf(
        "%s: ERR_INFO %08x, expected cause %0d of context 0 in open state",
        step,
        info,
        CommitMismatchCause
        ));
    srr_tb_top.u_tests.check(address == expected, $sformatf(
                             "%s: ERR_ADDR %08x, expected %08x", step, address, expected));
    if (restarted) begin
      caught++;
    end
    srr_tb_top.wait_cycles(600);
  end
  srr_tb_top.u_tests.check(caught == 2, $sformatf("%s: %0d of 2 flips rolled back", what, caught));
  srr_tb_top.u_tests.finish_program();
  end_case(what, caught);
endtask

// Lockstep, RETRY_LIMIT 1: core 1's parity input starts a rollback, and core 0's parity input is
// raised once, 3, 4 or 5 cycles after the first flag when its stagger delay is counted. The abort
// lasts at least two cycles and until both cores have been halted for three cycles, and an error
// flagged inside it is not counted (Retry limit section). The first two cases must restart the
// cores with no escalation. In the third the second flag falls in the first restore cycle, where
// it restarts the restore and escalates.
task automatic test_abort_stagger_parity();
  int unsigned offsets[3] = '{3, 4, 5};
  string what;
  what = "abort_stagger_parity: sort, lockstep, RETRY_LIMIT 1";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.reg_write(RegRetryLimit, 32'd1);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  for (int variant = 0; variant < 3; variant++) begin
    longint unsigned first_flag;
    longint unsigned second_flag;
    longint unsigned halted_cycle;
    longint unsigned abort_end;
    logic [31:0] rollbacks_before;
    logic [31:0] rollbacks_after;
    logic [31:0] info;
    int unsigned waited;
    bit within_abort;
    bit restarted;
    bit seen;
    string step;
    step   = $sformatf("%s, core 0's flag %0d cycles after the first", what, offsets[variant]);

    // Wait until both cores run
    waited = 0;
    while ((waited < 4 || srr_tb_top.core_halted != 2'b00 ||
            srr_tb_top.dut_core_restore[0].abort || srr_tb_top.dut_core_restore[0].halt) &&
           waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    clear_error_log();
    rollbacks(rollbacks_before);
    @(negedge srr_tb_top.clk);

    // Raise core 1's parity now and core 0's so that its flag lands at the chosen offset, and note
    // the first cycle in which both cores are halted
    parity_now(1, first_flag);
    second_flag  = 0;
    halted_cycle = 0;
    for (int index = 0; index < 12; index++) begin
      if (index == int'(offsets[variant]) - 2) begin
        parity_now(0, second_flag);
      end
      @(negedge srr_tb_top.clk);
      if (halted_cycle == 0 && srr_tb_top.core_halted == 2'b11) begin
        halted_cycle = srr_tb_top.cycle;
      end
    end
    srr_tb_top.u_tests.check(second_flag == first_flag + 64'(offsets[variant]), $sformatf(
                             "%s: flags in cycles %0d and %0d", step, first_flag, second_flag));
    abort_end = (halted_cycle + 2 > first_flag + 2) ? halted_cycle + 2 : first_flag + 2;
    within_abort = second_flag <= abort_end;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: first flag in cycle %0d, cores halted from %0d, abort ends in %0d, second flag in %0d (%s the abort)",
                            step,
                            first_flag,
                            halted_cycle,
                            abort_end,
                            second_flag,
                            within_abort ? "inside" : "after"
                            ));
    srr_tb_top.u_tests.check(halted_cycle != 0, {step, ": the cores never halted"});

    // Expect a restart for an error inside the abort, and an escalation otherwise
    wait_restart(0, 300, restarted);
    rollbacks(rollbacks_after);
    if (within_abort) begin
      srr_tb_top.u_tests.check(restarted && !srr_tb_top.reset_request, {
                               step, ": escalated, expected the second error inside the abort"});
      srr_tb_top.u_tests.check(
          rollbacks_after - rollbacks_before == 1, $sformatf(
          "%s: %0d rollbacks counted, expected 1", step, rollbacks_after - rollbacks_before));
      srr_tb_top.u_tests.read_register(RegErrInfo, info);
      srr_tb_top.u_tests.check((info & ErrInfoValid) != 0 && info[3:0] == ParityCause[3:0],
                               $sformatf(
                               "%s: ERR_INFO %08x, expected cause %0d", step, info, ParityCause));

      // Wait for a VP, which starts a new retry count
      wait_vp(0, 5000, seen);
      srr_tb_top.u_tests.check(seen, {step, ": no VP after the restart"});
      srr_tb_top.wait_cycles(50);
    end else begin
      srr_tb_top.u_tests.check(!restarted && srr_tb_top.reset_request, {
                               step, ": no escalation, expected the second error to be counted"});
      flag_queue[0].delete();
    end
  end
  if (srr_tb_top.reset_request) begin
    srr_tb_top.reset();
  end
  end_case(what, 2);
endtask

// Lockstep: core 1's record flipped past its parity check gives a commit mismatch, and a parity
// input is flagged a few cycles later while the context aborts. The log must keep the first error
// reported since it was cleared, the mismatch with the PC of core 0's record (Error log section).
// The parity flags fall 1 cycle after the first (core 1), 3 cycles after it (core 0's record still
// in the stagger line) and in the last cycle of the abort (core 0, 4 cycles after it).
task automatic test_abort_log_first();
  int parity_cores[3] = '{1, 0, 0};
  int unsigned offsets[3] = '{1, 3, 4};
  string what;
  what = "abort_log_first: sort, lockstep";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  for (int variant = 0; variant < 3; variant++) begin
    srr_commit_t mask;
    srr_commit_t history[StaggerCycles+1];
    srr_commit_t flipped;
    srr_commit_t leading;
    longint unsigned first_flag;
    longint unsigned second_flag;
    logic [31:0] info;
    logic [31:0] address;
    int unsigned waited;
    bit found;
    bit restarted;
    string step;
    step = $sformatf(
        "%s, parity of core%0d flagged %0d cycles after the mismatch",
        what,
        parity_cores[variant],
        offsets[variant]
    );
    clear_error_log();

    // Wait until both cores run, keeping core 0's last records
    history = '{default: '0};
    waited  = 0;
    while ((waited <= StaggerCycles || srr_tb_top.core_halted != 2'b00 ||
            srr_tb_top.dut_core_restore[0].abort || srr_tb_top.dut_core_restore[0].halt) &&
           waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = StaggerCycles; index > 0; index--) begin
        history[index] = history[index-1];
      end
      history[0] = srr_tb_top.dut_core_commit[0];
    end

    // Flip core 1's next record past its parity check
    mask = '0;
    mask.rd_value = 32'h0001_0000;
    srr_tb_top.u_core1.flip_commit_output(mask);
    found  = 1'b0;
    waited = 0;
    while (!found && waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = StaggerCycles; index > 0; index--) begin
        history[index] = history[index-1];
      end
      history[0] = srr_tb_top.dut_core_commit[0];
      if (srr_tb_top.u_core1.flip_commit_done == srr_tb_top.u_core1.flip_commit_requests) begin
        found   = 1'b1;
        flipped = srr_tb_top.dut_core_commit[1];
        leading = history[StaggerCycles];
      end
    end
    srr_tb_top.u_tests.check(found && flipped.valid && leading.valid, {
                             step, ": no flipped record with a valid record of core 0 ahead"});
    if (!found) begin
      break;
    end
    first_flag = srr_tb_top.cycle + 1;
    add_flag(0, first_flag);

    // Raise the parity input so that its flag lands at the chosen offset
    while (srr_tb_top.cycle + 1 + 64'(parity_delay(
        parity_cores[variant]
    )) < first_flag + 64'(offsets[variant])) begin
      @(negedge srr_tb_top.clk);
    end
    parity_now(parity_cores[variant], second_flag);
    srr_tb_top.u_tests.note($sformatf(
                            "%s: mismatch of pc %08x flagged in cycle %0d, parity flagged in cycle %0d",
                            step,
                            leading.pc,
                            first_flag,
                            second_flag
                            ));
    srr_tb_top.u_tests.check(second_flag == first_flag + 64'(offsets[variant]), $sformatf(
                             "%s: parity flag in cycle %0d, expected %0d",
                             step,
                             second_flag,
                             first_flag + 64'(offsets[variant])
                             ));

    // Expect one rollback, and the mismatch in the log
    wait_restart(0, 300, restarted);
    srr_tb_top.u_tests.check(restarted && !srr_tb_top.reset_request, {
                             step, ": no rollback after the commit mismatch"});
    srr_tb_top.u_tests.read_register(RegErrInfo, info);
    srr_tb_top.u_tests.read_register(RegErrAddr, address);
    srr_tb_top.u_tests.check(
        (info & ErrInfoValid) != 0 && info[3:0] == CommitMismatchCause[3:0] &&
            address == leading.pc,
        $sformatf(
        "%s: ERR_INFO %08x and ERR_ADDR %08x, expected cause %0d and %08x",
        step,
        info,
        address,
        CommitMismatchCause,
        leading.pc
        ));
    srr_tb_top.wait_cycles(600);
  end
  srr_tb_top.u_tests.finish_program();
  end_case(what, 3);
endtask
