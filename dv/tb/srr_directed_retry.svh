// Directed retry and escalation tests

// Escalation with writes in flight: no AWVALID after the flag, presented writes complete
task automatic test_containment();
  for (int mode = 0; mode < 2; mode++) begin
    longint unsigned flag_cycle;
    bit escalated;
    string what;
    what = $sformatf("containment: %s mode, RETRY_LIMIT 0",
                     srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
    begin_case(what);
    start_with_writes(what, srr_mode_e'(mode), 0);
    containment_armed = 1'b1;
    parity_now(0, flag_cycle);
    srr_tb_top.u_tests.note($sformatf(
                            "%s: error flag in cycle %0d with %0d writes outstanding",
                            what,
                            flag_cycle,
                            writes_outstanding
                            ));
    wait_escalation(200, escalated);
    srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});

    // Presented writes complete; nothing new is presented; the request holds
    srr_tb_top.wait_cycles(2000);
    srr_tb_top.u_tests.check(containment_flag == flag_cycle, $sformatf(
                             "%s: flag seen in cycle %0d", what, containment_flag));
    srr_tb_top.u_tests.check(
        late_aw == 0, $sformatf(
        "%s: %0d writes presented after the flag, first: %s", what, late_aw, late_aw_message));
    check_write_side(what);
    srr_tb_top.u_tests.check(restarts[0] == 1 && restarts[1] == 1, $sformatf(
                             "%s: a core restarted after the escalation (%0d, %0d restarts)",
                             what,
                             restarts[0],
                             restarts[1]
                             ));
    check_escalated(what, RetryLimitCause);
    check_writes_stopped(what);
    srr_tb_top.u_tests.check(
        srr_tb_top.dut_core_restore[0].halt || srr_tb_top.dut_core_restore[0].abort ||
            srr_tb_top.core_halted[0],
        {what, ": core 0 runs after the escalation"});
    reset_after_escalation(what);
    end_case(what, 0);
  end
endtask

// An error after a CSR write and before its VP escalates; after the VP it rolls back
task automatic test_csr_window();
  for (int mode = 0; mode < 2; mode++) begin
    for (int delay = 0; delay < 6; delay++) begin
      longint unsigned flag_cycle;
      longint unsigned csr_cycle;
      longint unsigned vp_cycle;
      int unsigned waited;
      int core;
      bit escalated;
      bit restarted;
      bit expect_escalation;
      string what;
      core = 0;
      what = $sformatf(
          "csr_window: %s mode, parity %0d cycles after the CSR write retires",
          srr_tb_top.u_tests.mode_name(
              srr_mode_e'(mode)
          ),
          delay
      );
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_system", "t_spin", 256);
      srr_tb_top.boot();
      srr_tb_top.u_tests.wait_system_issue(core, 400);
      csr_cycle = srr_tb_top.cycle + 1;

      // The CSR record is presented in csr_cycle; the parity input follows it by delay
      repeat (delay) @(negedge srr_tb_top.clk);
      parity_now(core, flag_cycle);

      // Escalation is due unless a VP of the context came before the flag
      waited = 0;
      while (srr_tb_top.cycle < flag_cycle + 1 && waited < 100) begin
        @(negedge srr_tb_top.clk);
        waited++;
      end
      vp_cycle = 0;
      foreach (vp_cycles[0][index]) begin
        if (vp_cycles[0][index] > csr_cycle && vp_cycle == 0) begin
          vp_cycle = vp_cycles[0][index];
        end
      end
      expect_escalation = (vp_cycle == 0 || vp_cycle >= flag_cycle);
      srr_tb_top.u_tests.note($sformatf(
                              "%s: CSR record in cycle %0d, VP in cycle %0d, flag in cycle %0d",
                              what,
                              csr_cycle,
                              vp_cycle,
                              flag_cycle
                              ));
      if (expect_escalation) begin
        wait_escalation(200, escalated);
        srr_tb_top.u_tests.check(escalated, {what, ": no escalation for an error inside the window"
                                 });
        if (escalated) begin
          check_escalated(what, SystemWindowCause);
        end
      end else begin
        wait_restart(0, 200, restarted);
        srr_tb_top.u_tests.check(restarted && !srr_tb_top.reset_request, {
                                 what, ": no rollback for an error after the VP"});
        srr_tb_top.u_tests.finish_program();
      end
      end_case(what, expect_escalation ? 0 : 1);
      srr_tb_top.reset();
    end
  end
endtask

// RETRY_LIMIT rollbacks of one epoch pass, the next error escalates; a VP starts a new count
task automatic test_retry_limit();
  for (int mode = 0; mode < 2; mode++) begin
    for (int limit = 0; limit < 3; limit++) begin
      longint unsigned flag_cycle;
      bit restarted;
      bit escalated;
      bit seen;
      int unsigned vps;
      logic [31:0] count;
      string what;
      what = $sformatf(
          "retry_limit: %s mode, RETRY_LIMIT %0d",
          srr_tb_top.u_tests.mode_name(
              srr_mode_e'(mode)
          ),
          limit
      );
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_spin", "t_spin", 1024);
      srr_tb_top.reg_write(RegRetryLimit, 32'(limit));
      srr_tb_top.boot();
      wait_vp(0, 5000, seen);
      srr_tb_top.u_tests.check(seen, {what, ": no first VP"});
      srr_tb_top.wait_cycles(20);
      vps = vp_cycles[0].size();

      // limit rollbacks of the same epoch, each injected right after the restart
      for (int attempt = 0; attempt < limit; attempt++) begin
        @(negedge srr_tb_top.clk);
        parity_now(0, flag_cycle);
        wait_restart(0, 200, restarted);
        srr_tb_top.u_tests.check(restarted, $sformatf(
                                 "%s: rollback %0d did not restart", what, attempt + 1));
        srr_tb_top.wait_cycles(10);
      end
      srr_tb_top.u_tests.check(vp_cycles[0].size() == vps, {what, ": a VP came between the errors"
                               });
      clear_error_log();
      @(negedge srr_tb_top.clk);
      parity_now(0, flag_cycle);
      wait_escalation(200, escalated);
      srr_tb_top.u_tests.check(escalated, {what, ": the error past the limit did not escalate"});
      if (escalated) begin
        check_escalated(what, RetryLimitCause);
      end
      srr_tb_top.u_tests.read_register(RollbackParity, count);
      srr_tb_top.u_tests.check(count == 32'(limit), $sformatf("%s: CNT_RB_PARITY %0d", what, count
                               ));
      end_case(what, limit);
      srr_tb_top.reset();
    end

    // With limit 1 a VP between two errors starts a new count
    begin
      longint unsigned flag_cycle;
      bit restarted;
      bit seen;
      string what;
      what = $sformatf(
          "retry_limit: %s mode, RETRY_LIMIT 1, VP between two errors",
          srr_tb_top.u_tests.mode_name(
              srr_mode_e'(mode)
          )
      );
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_spin", "t_spin", 64);
      srr_tb_top.reg_write(RegRetryLimit, 32'd1);
      srr_tb_top.boot();
      for (int attempt = 0; attempt < 4; attempt++) begin
        wait_vp(0, 5000, seen);
        srr_tb_top.wait_cycles(5);
        @(negedge srr_tb_top.clk);
        parity_now(0, flag_cycle);
        wait_restart(0, 200, restarted);
        srr_tb_top.u_tests.check(restarted, $sformatf(
                                 "%s: rollback %0d did not restart", what, attempt + 1));
      end
      srr_tb_top.u_tests.finish_program();
      end_case(what, 4);
    end
  end
endtask

// A core's parity input held high. The rollback and every restart of its restore count once
// each, errors flagged during the abort do not, and the error that finds the count at
// RETRY_LIMIT escalates. The abort lasts until every core of the context has raised
// core_halted_i, in lockstep until the cores have been halted for three cycles, and each error
// flagged from the first cycle of the restore up to the escalation flag is a restart. No core
// restarts, and no write issues after the escalation flag.
task automatic test_parity_stuck();
  srr_mode_e modes[4] = '{MODE_LOCKSTEP, MODE_LOCKSTEP, MODE_SPLIT, MODE_SPLIT};
  int cores[4] = '{0, 1, 1, 0};
  int unsigned limits[4] = '{3, 0, 3, 0};
  for (int variant = 0; variant < 4; variant++) begin
    longint unsigned first_flag;
    longint unsigned flag;
    int unsigned limit;
    int unsigned bound;
    int unsigned restarts_before[NumCores];
    int unsigned counted;
    int unsigned restore_restarts_seen;
    longint unsigned acknowledge;
    longint unsigned restore_begin;
    longint unsigned abort_cycle;
    int unsigned early_writes;
    int core;
    int ctx;
    bit escalated;
    string early_first;
    string beat_list;
    string acknowledge_list;
    logic [31:0] expected_cause;
    logic [31:0] info;
    logic [31:0] address;
    logic [31:0] count;
    logic [31:0] parity_rollbacks;
    logic [31:0] all_rollbacks;
    string what;
    core = cores[variant];
    limit = limits[variant];
    ctx = (modes[variant] == MODE_SPLIT) ? core : 0;
    bound = (limit == 0) ? 0 :
        limit + ((modes[variant] == MODE_SPLIT) ? HeldErrorSlackSplit : HeldErrorSlackLockstep);
    expected_cause = (limit == 0) ? RetryLimitCause : ParityCause;
    what = $sformatf(
        "parity_stuck: %s mode, parity of core%0d held high, RETRY_LIMIT %0d",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        core,
        limit
    );
    begin_case(what);
    start_with_writes(what, modes[variant], limit);
    clear_error_log();
    srr_tb_top.reg_write(RegErrCount, 32'h0);
    srr_tb_top.u_tests.read_register(RollbackParity, parity_rollbacks);
    srr_tb_top.u_tests.check(parity_rollbacks == 0, $sformatf(
                             "%s: CNT_RB_PARITY %0d before the fault", what, parity_rollbacks));
    rollbacks(all_rollbacks);
    srr_tb_top.u_tests.check(all_rollbacks == 0, $sformatf(
                             "%s: %0d rollbacks before the fault", what, all_rollbacks));
    @(negedge srr_tb_top.clk);
    restarts_before = restarts;
    for (int index = 0; index < NumCores; index++) begin
      beat_zero_cycles[index].delete();
      first_abort_cycle[index]  = 0;
      first_halted_cycle[index] = 0;
    end
    first_flag = srr_tb_top.cycle + 1 + 64'(parity_delay(core));
    if (core == 0) begin
      srr_tb_top.u_core0.hold_parity_error(1'b1);
    end else begin
      srr_tb_top.u_core1.hold_parity_error(1'b1);
    end
    wait_escalation(400, escalated);

    // No core restarts while the input is high
    for (int index = 0; index < NumCores; index++) begin
      srr_tb_top.u_tests.check(restarts[index] == restarts_before[index], $sformatf(
                               "%s: core%0d restarted while the parity input was high", what, index
                               ));
    end
    srr_tb_top.wait_cycles(2);
    srr_tb_top.u_core0.hold_parity_error(1'b0);
    srr_tb_top.u_core1.hold_parity_error(1'b0);
    srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
    if (!escalated) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end

    // Escalation within the bound from the first flag
    flag = reset_request_flag();
    early_writes = writes_after(first_flag, early_first) - writes_after(flag, early_first);
    srr_tb_top.u_tests.note($sformatf(
                            "%s: first error flag in cycle %0d, escalation flag in cycle %0d, %0d AWs presented between them",
                            what,
                            first_flag,
                            flag,
                            early_writes
                            ));
    srr_tb_top.u_tests.check(flag >= first_flag && flag <= first_flag + 64'(bound), $sformatf(
                             "%s: escalation flag %0d cycles after the first error flag, the bound is %0d",
                             what,
                             flag - first_flag,
                             bound
                             ));

    // Rollbacks from the counters, restore restarts from the abort acknowledge on the ports
    srr_tb_top.u_tests.read_register(RollbackParity, parity_rollbacks);
    rollbacks(all_rollbacks);
    acknowledge = 0;
    abort_cycle = 0;
    acknowledge_list = "";
    beat_list = "";
    for (int index = 0; index < NumCores; index++) begin
      if (modes[variant] == MODE_LOCKSTEP || index == core) begin
        if (first_halted_cycle[index] > acknowledge) begin
          acknowledge = first_halted_cycle[index];
        end
        if (first_abort_cycle[index] > abort_cycle) begin
          abort_cycle = first_abort_cycle[index];
        end
        acknowledge_list = {
          acknowledge_list,
          $sformatf(
              " core%0d abort %0d halted %0d",
              index,
              first_abort_cycle[index],
              first_halted_cycle[index]
          )
        };
        foreach (beat_zero_cycles[index][beat]) begin
          beat_list = {beat_list, $sformatf(" %0d", beat_zero_cycles[index][beat])};
        end
      end
    end
    restore_restarts_seen = 0;
    if (all_rollbacks != 0) begin
      srr_tb_top.u_tests.check(acknowledge != 0 && flag > acknowledge, $sformatf(
                               "%s: escalation flag %0d not after the abort acknowledge in cycle %0d",
                               what,
                               flag,
                               acknowledge
                               ));
      if (acknowledge != 0 && flag > acknowledge) begin
        restore_begin = acknowledge + ((modes[variant] == MODE_LOCKSTEP) ? 64'd3 : 64'd1);
        if (restore_begin < abort_cycle + 2) begin
          restore_begin = abort_cycle + 2;
        end
        restore_restarts_seen = (flag > restore_begin) ? int'(flag - restore_begin) : 0;
      end
    end
    counted = int'(all_rollbacks) + restore_restarts_seen + 1;
    srr_tb_top.u_tests.note($sformatf(
                            "%s:%s, %0d rollbacks, %0d restore restarts, beat 0 in cycles%s",
                            what,
                            acknowledge_list,
                            all_rollbacks,
                            restore_restarts_seen,
                            beat_list.len() != 0 ? beat_list : " none"
                            ));
    srr_tb_top.u_tests.check(counted == limit + 1, $sformatf(
                             "%s: escalation on counted error %0d (%0d rollbacks, %0d restore restarts), expected on error %0d",
                             what,
                             counted,
                             all_rollbacks,
                             restore_restarts_seen,
                             limit + 1
                             ));
    srr_tb_top.u_tests.check(parity_rollbacks == ((limit == 0) ? 32'd0 : 32'd1), $sformatf(
                             "%s: CNT_RB_PARITY %0d", what, parity_rollbacks));
    if (limit != 0) begin
      srr_tb_top.u_tests.check(abort_rises[last_core(ctx)] != 0, {
                               what, ": no rollback before the escalation"});
    end

    // No write after the flag, and the log, counters and request as the error outcome table says
    check_contained(what, flag);
    check_escalated(what, expected_cause);
    srr_tb_top.u_tests.read_register(RegErrInfo, info);
    srr_tb_top.u_tests.read_register(RegErrAddr, address);
    srr_tb_top.u_tests.check(
        ((info & ErrInfoContext) != 0) == (ctx == 1) && (info & ErrInfoValidated) == 0, $sformatf(
        "%s: ERR_INFO %08x, expected context %0d in open state", what, info, ctx));
    srr_tb_top.u_tests.check(address == 32'h0, $sformatf(
                             "%s: ERR_ADDR %08x, expected 0 for a parity error", what, address));
    srr_tb_top.u_tests.read_register(RegErrCount, count);
    srr_tb_top.u_tests.check(count >= 32'(limit + 1), $sformatf(
                             "%s: ERR_COUNT %0d, expected at least %0d", what, count, limit + 1));
    reset_after_escalation(what);
    end_case(what, 0);
  end
endtask

// A trap or SYSTEM record retired while a rollback's abort is under way turns it into an
// escalation; no new AW may follow the cycle after that record
task automatic test_system_abort_escalate();
  srr_mode_e modes[8] = '{
      MODE_SPLIT,
      MODE_SPLIT,
      MODE_SPLIT,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP
  };
  int victims[8] = '{0, 0, 0, 1, 1, 1, 0, 0};
  int unsigned offsets[8] = '{1, 2, 3, 1, 2, 3, 3, 4};
  for (int variant = 0; variant < 8; variant++) begin
    logic [31:0] point;
    longint unsigned flag_cycle;
    logic [NumCores-1:0] cores;
    logic [NumCores-1:0] halted;
    bit system_seen;
    longint unsigned system_cycle;
    longint unsigned escalation_flag;
    bit escalated;
    bit restarted;
    int unsigned waited;
    int core;
    string what;
    core = victims[variant];
    what = $sformatf(
        "system_abort_escalate: %s mode, parity on core%0d %0d cycles before its CSR write retires",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        core,
        offsets[variant]
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(modes[variant], "t_sysdrain", "t_sysdrain", 256);
    srr_tb_top.u_mem.set_write_latency(30);
    srr_tb_top.u_mem.set_ready_percent(60);
    point = symbol_address(
        {
          "t_sysdrain_", core == 1 && modes[variant] == MODE_SPLIT ? "1" : "0", ".hex"
        },
        "sysdrain_point"
    );
    srr_tb_top.u_tests.check(point != 0, {what, ": no symbol sysdrain_point"});
    srr_tb_top.boot();

    // Wait for the instruction offset records ahead of the CSR write
    waited = 0;
    forever begin
      @(negedge srr_tb_top.clk);
      #1ns;
      waited++;
      if (waited > 200000) begin
        break;
      end
      if (core == 0 && !srr_tb_top.u_core0.halted_q &&
            srr_tb_top.u_core0.pc_q == point - 32'(4 * offsets[variant])) begin
        break;
      end
      if (core == 1 && !srr_tb_top.u_core1.halted_q &&
            srr_tb_top.u_core1.pc_q == point - 32'(4 * offsets[variant])) begin
        break;
      end
    end
    srr_tb_top.u_tests.check(waited <= 200000, {what, ": the CSR write was never reached"});
    parity_now(core, flag_cycle);

    // A trap or SYSTEM record presented before its core halts counts for the rollback
    cores = (modes[variant] == MODE_SPLIT) ? 2'(1 << core) : 2'b11;
    halted = '0;
    system_seen = 1'b0;
    system_cycle = 0;
    waited = 0;
    while ((halted & cores) != cores && waited < 100 && !srr_tb_top.reset_request) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = 0; index < NumCores; index++) begin
        if (cores[index] && !halted[index]) begin
          if (srr_tb_top.dut_core_commit[index].valid &&
                (srr_tb_top.dut_core_commit[index].insn[6:0] == SystemOpcode ||
                 srr_tb_top.dut_core_commit[index].trap)) begin
            if (!system_seen) begin
              system_cycle = srr_tb_top.cycle;
            end
            system_seen = 1'b1;
          end
          if (srr_tb_top.core_halted[index]) begin
            halted[index] = 1'b1;
          end
        end
      end
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: flag in cycle %0d, SYSTEM record %s before the halt (cycle %0d)",
                            what,
                            flag_cycle,
                            system_seen ? "presented" : "not presented",
                            system_cycle
                            ));

    // A record retired during the abort escalates in the cycle after the record
    escalation_flag = (system_cycle + 1 > flag_cycle) ? system_cycle + 1 : flag_cycle;
    if (system_seen) begin
      wait_escalation(200, escalated);
      srr_tb_top.u_tests.check(escalated, {
                               what, ": no escalation with a SYSTEM record in the rollback"});
      if (escalated) begin
        check_contained(what, escalation_flag);
        check_escalated(what, SystemWindowCause);
      end
      srr_tb_top.reset();
      end_case(what, 0);
    end else begin
      // The core stopped before the CSR write: an ordinary rollback
      wait_restart(context_of(core), 200, restarted);
      srr_tb_top.u_tests.check(restarted && !srr_tb_top.reset_request, {what, ": no rollback"});
      srr_tb_top.u_tests.finish_program();
      end_case(what, 1);
    end
  end
endtask
