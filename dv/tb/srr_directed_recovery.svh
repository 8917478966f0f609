// Directed rollback and restore tests

// An error flagged in the cycle of a VP wins: no VP, the epoch is discarded
task automatic test_vp_error();
  string programs[4] = '{"t_spin", "sort", "sort", "t_spin"};
  srr_mode_e modes[4] = '{MODE_LOCKSTEP, MODE_LOCKSTEP, MODE_SPLIT, MODE_SPLIT};
  int cores[4] = '{0, 1, 0, 1};
  for (int variant = 0; variant < 4; variant++) begin
    longint unsigned reference[$];
    logic [31:0] reference_pc[$];
    longint unsigned start;
    longint unsigned target;
    longint unsigned flag_cycle;
    int unsigned chosen;
    int ctx;
    bit reached;
    bit restarted;
    string what;
    what = $sformatf(
        "vp_error: %s mode, %s, parity on core%0d",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        programs[variant],
        cores[variant]
    );
    ctx = (modes[variant] == MODE_SPLIT) ? cores[variant] : 0;
    chosen = 6;

    // First run: find the cycle of the sixth VP
    begin_case({what, ", reference run"});
    srr_tb_top.u_tests.prepare(modes[variant], programs[variant], programs[variant], 16);
    srr_tb_top.u_mem.set_seed(srr_tb_top.seed);
    track_enable = 1'b1;
    track_core   = (modes[variant] == MODE_SPLIT) ? cores[variant] : 1;
    track_bound  = 1;
    srr_tb_top.boot();
    run_to_vp(ctx, chosen, start, reached);
    srr_tb_top.u_tests.check(reached, {what, ": too few VPs in the reference run"});
    if (!reached) begin
      continue;
    end
    reference = vp_cycles[ctx];
    reference_pc = vp_restart_pc[ctx];
    target = reference[chosen-1] - start;

    // Second run: the same, with a parity error flagged in the cycle of that VP
    begin_case({what, ", run with the error"});
    srr_tb_top.u_tests.prepare(modes[variant], programs[variant], programs[variant], 16);
    srr_tb_top.u_mem.set_seed(srr_tb_top.seed);
    track_enable = 1'b1;
    track_core   = (modes[variant] == MODE_SPLIT) ? cores[variant] : 1;
    track_bound  = 1;
    srr_tb_top.boot();
    start = srr_tb_top.cycle;
    while (srr_tb_top.cycle + 1 + 64'(parity_delay(
        cores[variant]
    )) < start + target) begin
      @(negedge srr_tb_top.clk);
    end
    parity_now(cores[variant], flag_cycle);
    srr_tb_top.u_tests.check(
        flag_cycle == start + target, $sformatf(
        "%s: flag in cycle %0d, VP of the reference run in %0d", what, flag_cycle, start + target));
    wait_restart(ctx, 400, restarted);
    srr_tb_top.u_tests.check(restarted, {what, ": no restart after the error"});

    // Same VPs before the flag as in the reference run, none in the flag cycle
    for (int index = 0; index < int'(chosen) - 1; index++) begin
      srr_tb_top.u_tests.check(
          index < vp_cycles[ctx].size() && vp_cycles[ctx][index] - start ==
              reference[index] - (reference[chosen-1] - target),
          $sformatf("%s: VP %0d of the two runs differ, the case was not reached", what, index));
    end
    foreach (vp_cycles[ctx][index]) begin
      srr_tb_top.u_tests.check(vp_cycles[ctx][index] != flag_cycle, $sformatf(
                               "%s: VP taken in the cycle of the error flag %0d", what, flag_cycle
                               ));
    end
    srr_tb_top.u_tests.check(
        discard_cycles[ctx].size() == 1 && discard_cycles[ctx][0] >= flag_cycle, $sformatf(
        "%s: %0d discards, the first in cycle %0d",
        what,
        discard_cycles[ctx].size(),
        discard_cycles[ctx].size() != 0 ? discard_cycles[ctx][0] : 0
        ));

    // The restart PC is that of the VP before, because nothing of the lost VP was merged
    if (reference_pc[chosen-1] != reference_pc[chosen-2]) begin
      srr_tb_top.u_tests.check(finished_pc[last_core(ctx)] == reference_pc[chosen-2], $sformatf(
                               "%s: restart at %08x, VP %0d left %08x and the lost VP would leave %08x",
                               what,
                               finished_pc[last_core(
                                   ctx
                               )],
                               chosen - 1,
                               reference_pc[chosen-2],
                               reference_pc[chosen-1]
                               ));
    end
    track_enable = 1'b0;
    srr_tb_top.u_tests.finish_program();
    end_case(what, 1);
  end
endtask

// An error during a restore starts the beats again; the bound runs from the latest flag
task automatic test_restore_restart();
  srr_mode_e modes[7] = '{
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_LOCKSTEP,
      MODE_SPLIT,
      MODE_SPLIT
  };
  int victims[7] = '{1, 1, 1, 1, 0, 0, 0};
  int unsigned offsets[7] = '{2, 9, 15, 16, 15, 2, 15};
  for (int variant = 0; variant < 7; variant++) begin
    longint unsigned first_beat;
    longint unsigned first_flag;
    longint unsigned second_flag;
    int unsigned waited;
    bit restarted;
    logic [31:0] earlier;
    logic [31:0] later;
    string what;
    what = $sformatf(
        "restore_restart: %s mode, second error on core%0d flagged %0d cycles after beat 0",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        victims[variant],
        offsets[variant]
    );
    begin_case(what);
    // Short programs, so that the seven cases fit in the bench watchdog
    srr_tb_top.u_tests.prepare(modes[variant], "matmul", "list", 256);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(1500);
    rollbacks(earlier);

    // First error, then wait for beat 0 toward core 0
    @(negedge srr_tb_top.clk);
    parity_now(0, first_flag);
    waited = 0;
    while (!srr_tb_top.dut_core_restore[0].beat_valid && waited < 200) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    first_beat = srr_tb_top.cycle;
    srr_tb_top.u_tests.check(
        srr_tb_top.dut_core_restore[0].beat_valid &&
            srr_tb_top.dut_core_restore[0].beat_index_a == 0,
        {what, ": no restore beat 0"});

    // Second error flagged the chosen number of cycles after beat 0
    while (srr_tb_top.cycle + 1 + 64'(parity_delay(
        victims[variant]
    )) < first_beat + 64'(offsets[variant])) begin
      @(negedge srr_tb_top.clk);
    end
    parity_now(victims[variant], second_flag);
    wait_restart(0, 200, restarted);
    srr_tb_top.u_tests.check(restarted, {what, ": no restart"});
    srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
    srr_tb_top.u_tests.check(
        last_flag[0] == second_flag, $sformatf(
        "%s: recovery measured from cycle %0d, second flag in %0d", what, last_flag[0], second_flag
        ));

    // Both cores halted when the second error came: beats again, no new abort
    if (offsets[variant] < RestoreBeats) begin
      for (int core = 0; core < NumCores; core++) begin
        if (modes[variant] == MODE_SPLIT && core != 0) begin
          continue;
        end
        srr_tb_top.u_tests.check(restore_restarts[core] >= 1, $sformatf(
                                 "%s: the beats to core%0d did not start again", what, core));
        srr_tb_top.u_tests.check(abort_rises[core] == 1, $sformatf(
                                 "%s: %0d aborts toward core%0d", what, abort_rises[core], core));
      end
    end
    srr_tb_top.u_tests.finish_program();
    rollbacks(later);
    srr_tb_top.u_tests.check(later - earlier == 1, $sformatf(
                             "%s: %0d rollbacks counted, expected 1", what, later - earlier));
    end_case(what, 1);
  end
endtask

// A core held at AWVALID by a full journal, memory stalled, then an error
task automatic test_full_journal_error();
  for (int mode = 0; mode < 2; mode++) begin
    int unsigned held;
    int unsigned waited;
    longint unsigned flag_cycle;
    longint unsigned accepted;
    bit restarted;
    string what;
    what =
        $sformatf("full_journal_error: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
    begin_case(what);
    srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_fill", "t_fill", 256);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(300);
    srr_tb_top.u_mem.set_ready_percent(0);

    // Wait until core 0 has held a store at AWREADY for 20 cycles
    held   = 0;
    waited = 0;
    while (held < 20 && waited < 20000) begin
      @(negedge srr_tb_top.clk);
      if (srr_tb_top.dut_core_axi_req[0].aw_valid && !srr_tb_top.dut_core_axi_rsp[0].aw_ready) begin
        held++;
      end else begin
        held = 0;
      end
      waited++;
    end
    srr_tb_top.u_tests.check(held >= 20, {what, ": core 0 never held at AWREADY"});
    parity_now(0, flag_cycle);

    // The held store is taken and answered before the restart, with memory still stalled
    accepted = 0;
    waited   = 0;
    while (waited < 200 && restarts[last_core(
        0
    )] == 1) begin
      @(negedge srr_tb_top.clk);
      #1ns;
      if (accepted == 0 && srr_tb_top.dut_core_axi_req[0].aw_valid &&
            srr_tb_top.dut_core_axi_rsp[0].aw_ready) begin
        accepted = srr_tb_top.cycle;
      end
      waited++;
    end
    srr_tb_top.u_tests.check(restarts[last_core(0)] == 2, {what, ": no restart with memory stalled"
                             });
    srr_tb_top.u_tests.check(accepted != 0, {
                             what, ": the held store was not accepted during the recovery"});
    srr_tb_top.u_tests.note(
        $sformatf(
        "%s: held store accepted in cycle %0d, flag in cycle %0d", what, accepted, flag_cycle));
    srr_tb_top.wait_cycles(200);
    srr_tb_top.u_mem.set_ready_percent(70);
    srr_tb_top.u_tests.finish_program();
    end_case(what, 1);
  end
endtask

// Rollback to a VP whose cycle carried a register write, the register dirty or clean before
task automatic test_vp_register_write();
  for (int mode = 0; mode < 2; mode++) begin
    int unsigned dirty_cases;
    int unsigned clean_cases;
    int unsigned skip;
    int core;
    int unsigned waited;
    string what;
    what = $sformatf("vp_register_write: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
    begin_case(what);
    core = (srr_mode_e'(mode) == MODE_SPLIT) ? 0 : 1;
    srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_regwrite", "t_regwrite", 16);
    track_enable = 1'b1;
    track_core   = core;
    track_bound  = 1;
    srr_tb_top.boot();
    dirty_cases = 0;
    clean_cases = 0;
    skip = 4;
    waited = 0;
    while ((dirty_cases < 3 || clean_cases < 3) && waited < 100000 &&
             !srr_tb_top.reset_request) begin
      @(negedge srr_tb_top.clk);
      waited++;
      if (!track_event) begin
        continue;
      end
      track_event = 1'b0;
      if (skip != 0) begin
        skip--;
        continue;
      end
      if (track_has_commit && track_commit.rd != 0 &&
            ((track_dirty && dirty_cases < 3) || (!track_dirty && clean_cases < 3))) begin
        record_t expected;
        bit dirty;
        longint unsigned flag_cycle;
        bit restarted;
        int unsigned earlier;
        expected = track_commit;
        dirty = track_dirty;
        earlier = finished_restores[core];
        track_ignore = 1'b1;
        parity_now(core, flag_cycle);
        wait_restart(context_of(core), 200, restarted);
        srr_tb_top.u_tests.check(restarted && finished_restores[core] == earlier + 1, $sformatf(
                                 "%s: no restore after the error in cycle %0d", what, flag_cycle));
        srr_tb_top.u_tests.check(finished_words[core][expected.rd] == expected.value, $sformatf(
                                 "%s: x%0d (%s before the VP) restored as %08x, the VP-cycle commit wrote %08x",
                                 what,
                                 expected.rd,
                                 dirty ? "dirty" : "clean",
                                 finished_words[core][expected.rd],
                                 expected.value
                                 ));
        srr_tb_top.u_tests.check(finished_pc[core] == expected.next_pc, $sformatf(
                                 "%s: restart at %08x, the VP-cycle commit has next PC %08x",
                                 what,
                                 finished_pc[core],
                                 expected.next_pc
                                 ));
        if (dirty) begin
          dirty_cases++;
        end else begin
          clean_cases++;
        end
        skip = 3;
        track_event = 1'b0;
      end
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: %0d rollbacks to a VP that wrote a dirty register, %0d to a clean one",
                            what,
                            dirty_cases,
                            clean_cases
                            ));
    srr_tb_top.u_tests.check(dirty_cases == 3 && clean_cases == 3, {
                             what, ": not every case was reached"});
    track_enable = 1'b0;
    srr_tb_top.u_tests.finish_program();
    end_case(what, 6);
  end
endtask

// Split mode: one context rolls back while the other keeps running and draining
task automatic test_split_rollback_drain();
  for (int victim = 0; victim < 2; victim++) begin
    int other;
    int unsigned demanded;
    string what;
    other = 1 - victim;
    what  = $sformatf("split_rollback_drain: core%0d rolls back, core%0d drains", victim, other);
    begin_case(what);
    srr_tb_top.u_tests.prepare(MODE_SPLIT, victim == 0 ? "sort" : "t_fill",
                               victim == 0 ? "t_fill" : "sort", 256);
    srr_tb_top.u_mem.set_write_latency(40);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(600);
    demanded = 0;
    for (int attempt = 0; attempt < 5; attempt++) begin
      longint unsigned flag_cycle;
      longint unsigned other_commits;
      longint unsigned other_writes;
      int unsigned other_discards;
      int unsigned other_aborts;
      int unsigned validated;
      bit restarted;
      if ((srr_tb_top.at_halt & 2'b11) != 0) begin
        break;
      end
      other_commits  = srr_tb_top.commits[other];
      other_discards = discard_cycles[other].size();
      other_aborts   = abort_rises[other];
      @(negedge srr_tb_top.clk);
      parity_now(victim, flag_cycle);

      // Validated entries of the other ring that have not gone out, as the model sees them at
      // the flag; its writes are told apart by their program window
      while (srr_tb_top.cycle < flag_cycle) begin
        @(negedge srr_tb_top.clk);
      end
      validated = 0;
      foreach (srr_tb_top.u_model.journal[other][index]) begin
        if (int'(srr_tb_top.u_model.journal[other][index].state) == EntryValidated) begin
          validated++;
        end
      end
      other_writes = aw_window_handshakes[other];
      wait_restart(victim, 200, restarted);
      srr_tb_top.u_tests.check(restarted, $sformatf("%s: no restart after error %0d", what, attempt
                               ));
      srr_tb_top.u_tests.check(
          discard_cycles[other].size() == other_discards && abort_rises[other] == other_aborts,
          $sformatf("%s: context %0d was disturbed", what, other));
      srr_tb_top.u_tests.check(
          srr_tb_top.commits[other] > other_commits || srr_tb_top.at_halt[other], $sformatf(
          "%s: core%0d retired nothing during the recovery", what, other));
      srr_tb_top.u_tests.note($sformatf(
                              "%s: error %0d, %0d validated entries of ring %0d at the flag, %0d of its writes during the recovery",
                              what,
                              attempt,
                              validated,
                              other,
                              aw_window_handshakes[other] - other_writes
                              ));
      if (validated != 0) begin
        demanded++;
        srr_tb_top.u_tests.check(aw_window_handshakes[other] > other_writes, $sformatf(
                                 "%s: ring %0d held %0d validated entries at the flag of error %0d and drained no write during the recovery",
                                 what,
                                 other,
                                 validated,
                                 attempt
                                 ));
      end
      srr_tb_top.wait_cycles(700);
    end
    srr_tb_top.u_tests.check(demanded != 0, {
                             what, ": the other ring never held validated entries at a flag"});
    srr_tb_top.u_mem.set_ready_percent(70);
    srr_tb_top.u_tests.finish_program();
    end_case(what, 1);
  end
endtask

// Lockstep: core 0 reads a wrong address; core 1's request compare catches it
task automatic test_lockstep_load_address();
  int unsigned caught;
  logic [31:0] earlier;
  logic [31:0] later;
  string what;
  what = "lockstep_load_address: sort, a base register of core 0 flipped before a load";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  srr_tb_top.u_tests.read_register(RollbackAxi, earlier);
  caught = 0;
  for (int attempt = 0; attempt < 3; attempt++) begin
    int unsigned waited;
    logic [31:0] info;
    logic [31:0] next_insn;
    logic [4:0] base;
    bit found;
    bit restarted;
    if (srr_tb_top.at_halt[0]) begin
      break;
    end
    clear_error_log();
    ar_mismatch_cycle = 0;
    ar_mismatch_armed = 1'b1;

    // Flip the base register as the instruction before a load retires
    found = 1'b0;
    waited = 0;
    while (!found && waited < 20000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      if (srr_tb_top.u_core0.retire && !srr_tb_top.u_core0.halted_q &&
            !srr_tb_top.dut_core_restore[0].abort && !srr_tb_top.dut_core_restore[0].halt) begin
        next_insn = srr_tb_top.u_core0.fetch(srr_tb_top.u_core0.retire_record.next_pc);
        base = next_insn[19:15];
        if (next_insn[6:0] == LoadOpcode && base != 0 &&
              base != srr_tb_top.u_core0.retire_record.rd) begin
          srr_tb_top.u_core0.flip_register(int'(base), 2);
          found = 1'b1;
        end
      end
    end
    srr_tb_top.u_tests.check(found, {what, ": no load found"});
    wait_restart(0, 300, restarted);
    ar_mismatch_armed = 1'b0;
    srr_tb_top.u_tests.check(restarted, {what, ": no rollback after the wrong load address"});
    srr_tb_top.u_tests.check(ar_mismatch_cycle != 0, {
                             what, ": core 1 never presented a different read"});
    srr_tb_top.u_tests.read_register(RegErrInfo, info);
    srr_tb_top.u_tests.check(info[31] && info[3:0] == AxiMismatchCause[3:0], $sformatf(
                             "%s: ERR_INFO %08x, expected an AXI mismatch", what, info));
    if (restarted) begin
      caught++;
    end
    srr_tb_top.wait_cycles(600);
  end
  srr_tb_top.u_tests.finish_program();
  srr_tb_top.u_tests.read_register(RollbackAxi, later);
  srr_tb_top.u_tests.check(
      later - earlier == caught, $sformatf(
      "%s: CNT_RB_AXI rose by %0d for %0d errors", what, later - earlier, caught));
  end_case(what, caught);
endtask

// An error flagged one cycle after a VP whose closing stores are still landing in the journal.
// The rollback discards only the next epoch, so the closing stores reach memory once. In
// lockstep a store's commit reaches the aligned stream three cycles after its acceptance, which
// leaves an interval VP time to let the store land, so the lockstep variants force a VP right
// behind every store.
task automatic test_landing_rollback();
  srr_mode_e modes[4] = '{MODE_LOCKSTEP, MODE_LOCKSTEP, MODE_SPLIT, MODE_SPLIT};
  int cores[4] = '{1, 0, 0, 1};
  for (int variant = 0; variant < 4; variant++) begin
    longint unsigned reference[$];
    longint unsigned start;
    longint unsigned target;
    longint unsigned flag_cycle;
    int unsigned chosen;
    int unsigned immediate;
    int unsigned waited;
    int core;
    int ctx;
    bit raised;
    bit restarted;
    string program_name;
    string buffer_name;
    int unsigned words;
    bit forcing;
    logic [31:0] rollbacks_before;
    logic [31:0] rollbacks_after;
    string what;
    core = cores[variant];
    ctx = (modes[variant] == MODE_SPLIT) ? core : 0;
    program_name = (modes[variant] == MODE_SPLIT) ? "t_fill" : "t_landing";
    buffer_name = (modes[variant] == MODE_SPLIT) ? "fill_buffer" : "landing_buffer";
    words = (modes[variant] == MODE_SPLIT) ? 600 : 480;
    forcing = modes[variant] == MODE_LOCKSTEP;
    what = $sformatf(
        "landing_rollback: %s mode, parity on core%0d flagged one cycle after a VP",
        srr_tb_top.u_tests.mode_name(
            modes[variant]
        ),
        core
    );

    // Reference run: the first VP after the fourth with a closing store not yet in the journal
    begin_case({what, ", reference run"});
    srr_tb_top.u_tests.prepare(modes[variant], program_name, program_name, 16);
    srr_tb_top.u_mem.set_seed(srr_tb_top.seed);
    srr_tb_top.boot();
    start = srr_tb_top.cycle;
    chosen = 0;
    waited = 0;
    landing_force_stop = !forcing;
    fork
      force_behind_stores();
      begin
        while (chosen == 0 && waited < WaitLimit && !srr_tb_top.at_halt[core]) begin
          @(negedge srr_tb_top.clk);
          waited++;
          landing_step(ctx);
          if (landing_seen.size() > 4 && landing_seen[$]) begin
            chosen = landing_seen.size();
          end
        end
        landing_force_stop = 1'b1;
      end
    join
    srr_tb_top.u_tests.check(
        chosen != 0, {what, ": no VP with a closing store still landing in the reference run"});
    if (chosen == 0) begin
      continue;
    end
    immediate = 0;
    foreach (landing_seen[index]) begin
      if (!landing_seen[index]) begin
        immediate++;
      end
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: VP %0d chosen, %0d of the VPs before it validated every closing entry at once",
                            what,
                            chosen,
                            immediate
                            ));
    reference = vp_cycles[ctx];
    target = reference[chosen-1] - start;

    // Run with the error: the same up to the VP, with the parity input flagged one cycle later
    begin_case({what, ", run with the error"});
    srr_tb_top.u_tests.prepare(modes[variant], program_name, program_name, 16);
    srr_tb_top.u_mem.set_seed(srr_tb_top.seed);
    rollbacks(rollbacks_before);
    srr_tb_top.boot();
    start = srr_tb_top.cycle;
    raised = 1'b0;
    waited = 0;
    landing_force_stop = !forcing;
    fork
      force_behind_stores();
      begin
        while (waited < WaitLimit && !(raised && srr_tb_top.cycle > start + target)) begin
          @(negedge srr_tb_top.clk);
          waited++;
          landing_step(ctx);
          if (!raised && srr_tb_top.cycle + 1 + 64'(parity_delay(core)) == start + target + 1) begin
            parity_now(core, flag_cycle);
            raised = 1'b1;
          end
        end
        landing_force_stop = 1'b1;
      end
    join
    srr_tb_top.u_tests.check(
        raised && flag_cycle == start + target + 1, $sformatf(
        "%s: flag in cycle %0d, VP of the reference run in %0d", what, flag_cycle, start + target));

    // The VPs of both runs agree up to the chosen one, whose stores were landing again
    for (int index = 0; index < int'(chosen); index++) begin
      srr_tb_top.u_tests.check(
          index < vp_cycles[ctx].size() && vp_cycles[ctx][index] - start ==
              reference[index] - (reference[chosen-1] - target),
          $sformatf("%s: VP %0d of the two runs differ, the case was not reached", what, index));
    end
    srr_tb_top.u_tests.check(landing_seen.size() >= chosen && landing_seen[chosen-1], {
                             what, ": no closing store landing at the VP before the error"});
    srr_tb_top.u_tests.note($sformatf(
                            "%s: VP in cycle %0d, flag in cycle %0d, %0d closing entries not validated (first %08x)",
                            what,
                            start + target,
                            flag_cycle,
                            landing_words.size(),
                            landing_words.size() != 0 ? landing_words[0] : 32'h0
                            ));

    // One rollback, which starts after the VP
    wait_restart(ctx, 400, restarted);
    srr_tb_top.u_tests.check(restarted, {what, ": no restart after the error"});
    srr_tb_top.u_tests.check(
        discard_cycles[ctx].size() == 1 && discard_cycles[ctx][0] >= flag_cycle, $sformatf(
        "%s: %0d discards, the first in cycle %0d",
        what,
        discard_cycles[ctx].size(),
        discard_cycles[ctx].size() != 0 ? discard_cycles[ctx][0] : 0
        ));

    // The program ends as the golden run, and every buffer word reached memory once
    srr_tb_top.u_tests.finish_program();
    rollbacks(rollbacks_after);
    srr_tb_top.u_tests.check(
        rollbacks_after - rollbacks_before == 1, $sformatf(
        "%s: %0d rollbacks counted, expected 1", what, rollbacks_after - rollbacks_before));
    check_written_once(what, {program_name, "_0.hex"}, buffer_name, words);
    if (modes[variant] == MODE_SPLIT) begin
      check_written_once(what, {program_name, "_1.hex"}, buffer_name, words);
    end
    end_case(what, 1);
  end
endtask

// Lockstep: a commit record flipped past the core's parity check. The compare rolls back with
// cause 1 and logs the PC of core 0's record of the compared pair.
task automatic test_commit_mismatch();
  int flipped_cores[3] = '{1, 0, 1};
  string field_names[3] = '{"rd_value", "pc", "pc"};
  int unsigned caught;
  logic [31:0] earlier;
  logic [31:0] later;
  string what;
  what = "commit_mismatch: sort, lockstep";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  srr_tb_top.u_tests.read_register(RollbackCommit, earlier);
  caught = 0;
  for (int attempt = 0; attempt < 3; attempt++) begin
    srr_commit_t mask;
    srr_commit_t leading;
    srr_commit_t flipped;
    srr_commit_t history[StaggerCycles+1];
    longint unsigned flag_cycle;
    int unsigned parity_before[NumCores];
    int unsigned waited;
    int core;
    logic [31:0] info;
    logic [31:0] address;
    bit found;
    bit restarted;
    string step;
    core = flipped_cores[attempt];
    step = $sformatf("%s, %s of core%0d's record flipped", what, field_names[attempt], core);
    if (srr_tb_top.at_halt[0]) begin
      break;
    end
    clear_error_log();
    parity_before[0] = srr_tb_top.u_core0.parity_raised;
    parity_before[1] = srr_tb_top.u_core1.parity_raised;

    // Request the flip of the next record of a running core
    mask = '0;
    if (field_names[attempt] == "pc") begin
      mask.pc = 32'h0000_0100;
    end else begin
      mask.rd_value = 32'h0001_0000;
    end
    // Keep core 0's records of the last cycles, and wait until both cores run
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
    if (core == 0) begin
      srr_tb_top.u_core0.flip_commit_output(mask);
    end else begin
      srr_tb_top.u_core1.flip_commit_output(mask);
    end

    // Find the flipped record and core 0's record of its pair
    found  = 1'b0;
    waited = 0;
    while (!found && waited < 2000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      for (int index = StaggerCycles; index > 0; index--) begin
        history[index] = history[index-1];
      end
      history[0] = srr_tb_top.dut_core_commit[0];
      if (core == 0 && srr_tb_top.u_core0.flip_commit_done == srr_tb_top.u_core0.flip_commit_requests) begin
        found = 1'b1;
        flipped = srr_tb_top.dut_core_commit[0];
        leading = history[0];
        flag_cycle = srr_tb_top.cycle + 1 + 64'(StaggerCycles);
      end
      if (core == 1 && srr_tb_top.u_core1.flip_commit_done == srr_tb_top.u_core1.flip_commit_requests) begin
        found = 1'b1;
        flipped = srr_tb_top.dut_core_commit[1];
        leading = history[StaggerCycles];
        flag_cycle = srr_tb_top.cycle + 1;
      end
    end
    srr_tb_top.u_tests.check(found && flipped.valid && leading.valid, {
                             step, ": no flipped record with a valid record of core 0 ahead"});
    srr_tb_top.u_tests.check(
        core == 0 || (leading.insn == flipped.insn && (leading.pc ^ flipped.pc) == mask.pc),
        $sformatf(
        "%s: core 0's record at pc %08x does not pair with core 1's at pc %08x",
        step,
        leading.pc,
        flipped.pc
        ));
    if (!found) begin
      break;
    end
    add_flag(0, flag_cycle);
    srr_tb_top.u_tests.note($sformatf(
                            "%s: record of pc %08x presented, core 0 record of the pair at pc %08x, flag in cycle %0d",
                            step,
                            flipped.pc,
                            leading.pc,
                            flag_cycle
                            ));

    // A rollback with cause 1, the leading PC in ERR_ADDR, and no parity input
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
    srr_tb_top.u_tests.check(
        address == leading.pc, $sformatf(
        "%s: ERR_ADDR %08x, expected %08x, the PC of core 0's record", step, address, leading.pc));
    if (restarted) begin
      caught++;
    end
    srr_tb_top.wait_cycles(600);
  end
  srr_tb_top.u_tests.check(caught == 3, $sformatf("%s: %0d of 3 flips rolled back", what, caught));
  srr_tb_top.u_tests.finish_program();
  srr_tb_top.u_tests.read_register(RollbackCommit, later);
  srr_tb_top.u_tests.check(
      later - earlier == caught, $sformatf(
      "%s: CNT_RB_COMMIT rose by %0d for %0d errors", what, later - earlier, caught));
  end_case(what, caught);
endtask

