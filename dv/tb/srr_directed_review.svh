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
