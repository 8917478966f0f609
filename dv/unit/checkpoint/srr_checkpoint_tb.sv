// Register checkpoint testbench

module srr_checkpoint_tb;

  import srr_pkg::*;

  localparam int Words = CheckpointWords;
  localparam int FirstBeatAge = 3;
  localparam int RestartAge = FirstBeatAge + RestoreBeats;
  localparam int LockstepRestartAge = RestartAge + StaggerCycles;
  localparam int Idle = -1;
  localparam int WatchdogCycles = 200_000;

  logic                                clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic                                rst_n = 1'b1;
  srr_config_t                         cfg;
  srr_commit_t       [   NumCores-1:0] commit;
  logic              [   NumCores-1:0] vp;
  logic              [   NumCores-1:0] discard;
  logic              [NumContexts-1:0] restore;
  logic                                boot;
  logic              [   NumCores-1:0] abort;
  srr_restore_beat_t [   NumCores-1:0] beat;
  logic              [NumContexts-1:0] done;
  srr_error_t        [NumContexts-1:0] error;
  logic              [NumContexts-1:0] scrub_busy;

  srr_checkpoint u_dut (
      .clk_i                        (clk),
      .rst_ni                       (rst_n),
      .cfg_i                        (cfg),
      .commit_aligned_i             (commit),
      .seq_checkpoint_vp_i          (vp),
      .seq_checkpoint_discard_i     (discard),
      .seq_checkpoint_restore_i     (restore),
      .seq_checkpoint_boot_i        (boot),
      .seq_checkpoint_abort_i       (abort),
      .checkpoint_core_beat_o       (beat),
      .checkpoint_seq_restore_done_o(done),
      .checkpoint_seq_error_o       (error),
      .checkpoint_seq_scrub_busy_o  (scrub_busy),
      .apb_checkpoint_selftest_i    ('0),
      .checkpoint_apb_selftest_o    ()
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs for the next cycle, applied at the rising edge
  srr_commit_t [NumCores-1:0] commit_next;
  logic [NumCores-1:0] vp_next;
  logic [NumCores-1:0] discard_next;
  logic [NumContexts-1:0] restore_next;
  logic boot_next;
  logic [NumCores-1:0] abort_next;

  // Reference model: checkpoint and newest log value of every register, and its dirty bit
  srr_word_t model_checkpoint[NumCores][Words];
  srr_word_t model_log[NumCores][Words];
  bit model_dirty[NumCores][Words];

  // Stream expectation per ctx: cycles since the restore request, and the words to see
  int age[NumContexts];
  srr_word_t expected[NumContexts][Words];
  bit expected_known[NumContexts][Words];

  // Results
  int failures;
  int checks;
  srr_error_t seen_error[$];
  int seen_error_context[$];

  // Storage probes for upset injection
  logic [NumCores-1:0][Words-1:0][1:0][CheckpointCodeWidth-1:0] probe_slot;
  logic [NumCores-1:0][Words-1:0] probe_select;
  logic [NumCores-1:0][5:0] probe_scrub_position;
  event inject_event;
  int inject_file;
  int inject_word;
  int inject_slot;
  logic [CheckpointCodeWidth-1:0] inject_mask;

  for (genvar file = 0; file < NumCores; file++) begin : g_probe_file
    assign probe_select[file] = u_dut.file_select[file];
    assign probe_scrub_position[file] = u_dut.g_file[file].u_stream.scrub_position_q;
    for (genvar word = 0; word < Words; word++) begin : g_probe_word
      for (genvar slot = 0; slot < 2; slot++) begin : g_probe_slot
        assign probe_slot[file][word][slot] =
            u_dut.g_file[file].u_file.g_word[word].g_slot[slot].slot_q;
        always @(inject_event) begin
          if (inject_file == file && inject_word == word && inject_slot == slot) begin
            u_dut.g_file[file].u_file.g_word[word].g_slot[slot].slot_q =
                probe_slot[file][word][slot] ^ inject_mask;
          end
        end
      end
    end
  end

  function automatic bit lockstep_mode();
    return cfg.mode == MODE_LOCKSTEP;
  endfunction

  function automatic void fail(string what);
    failures++;
    if (failures <= 20) $display("checkpoint: FAIL at %0t: %s", $time, what);
  endfunction

  // Drive one cycle
  task automatic tick();
    @(posedge clk);
    commit  <= commit_next;
    vp      <= vp_next;
    discard <= discard_next;
    restore <= restore_next;
    boot    <= boot_next;
    abort   <= abort_next;
    commit_next  = '0;
    vp_next      = '0;
    discard_next = '0;
    restore_next = '0;
    boot_next    = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  function automatic srr_commit_t make_commit(srr_reg_index_t rd, srr_word_t value,
                                              srr_addr_t next_pc);
    srr_commit_t record = '0;
    record.valid    = 1'b1;
    record.pc       = next_pc - 4;
    record.next_pc  = next_pc;
    record.rd       = rd;
    record.rd_value = value;
    return record;
  endfunction

  // Queue a commit on the file of a ctx; lockstep feeds both files the same record
  task automatic queue_commit(int ctx, srr_commit_t record);
    if (lockstep_mode()) commit_next = {record, record};
    else commit_next[ctx] = record;
  endtask

  task automatic queue_vp(int ctx);
    if (lockstep_mode()) vp_next = '1;
    else vp_next[ctx] = 1'b1;
  endtask

  task automatic queue_discard(int ctx);
    if (lockstep_mode()) discard_next = '1;
    else discard_next[ctx] = 1'b1;
  endtask

  // Request a restore and wait until the stream has ended
  task automatic restore_and_wait(int ctx, bit with_boot);
    restore_next[ctx] = 1'b1;
    boot_next = with_boot;
    tick();
    idle(LockstepRestartAge + 2);
  endtask

  // Flip bits of one slot a moment after the edge, so that no write of the edge hides it
  task automatic inject(int file, int word, bit checkpoint_slot,
                        logic [CheckpointCodeWidth-1:0] mask);
    #1;
    inject_file = file;
    inject_word = word;
    inject_slot = int'(1'(probe_select[file][word] ^ !checkpoint_slot));
    inject_mask = mask;
    ->inject_event;
    #2;
  endtask

  // Apply one cycle of inputs to the model
  function automatic void model_cycle();
    for (int file = 0; file < NumCores; file++) begin
      bit written[Words];
      bit file_boot;
      for (int word = 0; word < Words; word++) written[word] = 0;
      if (commit[file].valid) begin
        written[0] = 1;
        model_log[file][0] = commit[file].next_pc;
        if (commit[file].rd != 0) begin
          written[commit[file].rd] = 1;
          model_log[file][commit[file].rd] = commit[file].rd_value;
        end
      end
      for (int word = 0; word < Words; word++) begin
        model_dirty[file][word] |= written[word];
      end
      if (vp[file]) begin
        for (int word = 0; word < Words; word++) begin
          if (model_dirty[file][word]) model_checkpoint[file][word] = model_log[file][word];
          model_dirty[file][word] = 0;
        end
      end
      if (discard[file]) begin
        for (int word = 0; word < Words; word++) model_dirty[file][word] = 0;
      end
      file_boot = boot && (lockstep_mode() ? restore[0] : restore[file]);
      if (file_boot) begin
        for (int word = 0; word < Words; word++) begin
          model_checkpoint[file][word] = 0;
          model_dirty[file][word] = 0;
        end
        model_checkpoint[file][0] = lockstep_mode() ? cfg.boot_addr[0] : cfg.boot_addr[file];
      end
    end
  endfunction

  // Compare the restore port of one core with the stream expectation
  function automatic void check_core(int core);
    int ctx = lockstep_mode() ? 0 : core;
    int now = age[ctx];
    int restart_age = (lockstep_mode() && core == 1) ? LockstepRestartAge : RestartAge;
    bit beat_expected = now >= FirstBeatAge && now < FirstBeatAge + RestoreBeats;
    int pair = now - FirstBeatAge;
    bit restart_expected;
    checks++;
    if (beat[core].beat_valid != beat_expected) begin
      fail($sformatf(
           "core %0d beat valid %0b, expected %0b at age %0d",
           core,
           beat[core].beat_valid,
           beat_expected,
           now
           ));
    end else if (beat_expected) begin
      if (beat[core].beat_index_a != 5'(2 * pair)
          || beat[core].beat_index_b != 5'(2 * pair + 1)) begin
        fail($sformatf(
             "core %0d beat %0d indices %0d %0d",
             core,
             pair,
             beat[core].beat_index_a,
             beat[core].beat_index_b
             ));
      end
      if (expected_known[ctx][2*pair] && beat[core].beat_value_a != expected[ctx][2*pair]) begin
        fail($sformatf(
             "core %0d word %0d is %h, expected %h",
             core,
             2 * pair,
             beat[core].beat_value_a,
             expected[ctx][2*pair]
             ));
      end
      if (expected_known[ctx][2*pair+1] && beat[core].beat_value_b != expected[ctx][2*pair+1]) begin
        fail($sformatf(
             "core %0d word %0d is %h, expected %h",
             core,
             2 * pair + 1,
             beat[core].beat_value_b,
             expected[ctx][2*pair+1]
             ));
      end
    end
    restart_expected = now == restart_age && !abort[core] && !restore[ctx];
    if (beat[core].restart != restart_expected) begin
      fail($sformatf("core %0d restart %0b at age %0d", core, beat[core].restart, now));
    end else if (beat[core].restart && expected_known[ctx][0]
                 && beat[core].restart_pc != expected[ctx][0]) begin
      fail($sformatf(
           "core %0d restart pc %h, expected %h", core, beat[core].restart_pc, expected[ctx][0]));
    end
  endfunction

  function automatic void check_done();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      bit done_expected;
      if (lockstep_mode()) done_expected = ctx == 0 && age[0] == LockstepRestartAge && !abort[1];
      else done_expected = age[ctx] == RestartAge && !abort[ctx];
      done_expected &= !restore[ctx];
      if (done[ctx] != done_expected) begin
        fail($sformatf("ctx %0d done %0b at age %0d", ctx, done[ctx], age[ctx]));
      end
    end
  endfunction

  // Start or advance the stream expectations
  function automatic void advance_streams();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      bit start = restore[ctx] && (ctx == 0 || !lockstep_mode());
      if (start) begin
        age[ctx] = 1;
        for (int word = 0; word < Words; word++) begin
          expected[ctx][word] = model_checkpoint[ctx][word];
          expected_known[ctx][word] = 1;
        end
        // File 1 takes the restored words of file 0 in lockstep
        if (lockstep_mode()) begin
          for (int word = 0; word < Words; word++) begin
            model_checkpoint[1][word] = model_checkpoint[0][word];
          end
        end
      end else if (age[ctx] != Idle) begin
        age[ctx] = age[ctx] >= LockstepRestartAge ? Idle : age[ctx] + 1;
      end
    end
  endfunction

  // Check and update at the falling edge, when this cycle's inputs and outputs are stable
  always @(negedge clk) begin
    if (rst_n) begin
      check_core(0);
      check_core(1);
      check_done();
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (error[ctx].valid) begin
          seen_error.push_back(error[ctx]);
          seen_error_context.push_back(ctx);
        end
      end
      model_cycle();
      advance_streams();
    end
  end

  // Compare the reported errors with the expected count of identical records, then forget them.
  // The scrubber can visit a slot twice in a window, which extra allows for.
  task automatic expect_errors(string what, int count, int ctx, bit validated, bit uncorrectable,
                               int address, int extra = 0);
    if (seen_error.size() < count || seen_error.size() > count + extra) begin
      fail($sformatf("%s: %0d errors reported, expected %0d", what, seen_error.size(), count));
      foreach (seen_error[index]) begin
        $display("checkpoint: reported ctx %0d validated %0b uncorrectable %0b addr %h",
                 seen_error_context[index], seen_error[index].validated,
                 seen_error[index].uncorrectable, seen_error[index].addr);
      end
    end
    foreach (seen_error[index]) begin
      if (seen_error[index].cause != ERR_CHECKPOINT_ECC || seen_error_context[index] != ctx
          || seen_error[index].validated != validated
          || seen_error[index].uncorrectable != uncorrectable
          || seen_error[index].addr != AddrWidth'(address)) begin
        fail($sformatf(
             "%s: error ctx %0d cause %s validated %0b uncorrectable %0b addr %h",
             what,
             seen_error_context[index],
             seen_error[index].cause.name(),
             seen_error[index].validated,
             seen_error[index].uncorrectable,
             seen_error[index].addr
             ));
      end
    end
    seen_error.delete();
    seen_error_context.delete();
    $display("checkpoint: %s checked", what);
  endtask

  function automatic int error_address(int file, int word, bit checkpoint_slot);
    int slot = int'(1'(probe_select[file][word] ^ !checkpoint_slot));
    return (file << 6) | (slot << 5) | word;
  endfunction

  // Random commits, VPs, discards and restores
  task automatic random_traffic(int cycles);
    int contexts = lockstep_mode() ? 1 : NumContexts;
    int quiet[NumContexts];
    for (int ctx = 0; ctx < NumContexts; ctx++) quiet[ctx] = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int ctx = 0; ctx < contexts; ctx++) begin
        int draw;

        // Keep the file still while it streams, as the sequencer does
        if (quiet[ctx] > 0) begin
          quiet[ctx]--;
          continue;
        end
        draw = $urandom_range(999);
        if (draw < 10) begin
          restore_next[ctx] = 1'b1;
          quiet[ctx] = LockstepRestartAge + 1;
        end else begin
          if (draw < 800) begin
            queue_commit(ctx, make_commit(
                         ($urandom_range(
                             9
                         ) == 0) ? 5'd0 : 5'($urandom_range(
                             31
                         )),
                         $urandom,
                         $urandom & ~32'h3
                         ));
          end
          if ($urandom_range(15) == 0) queue_vp(ctx);
          else if ($urandom_range(63) == 0) queue_discard(ctx);
        end
      end
      tick();
    end
    idle(LockstepRestartAge + 2);
  endtask

  // Boot both contexts in split mode
  task automatic test_boot_split();
    cfg.mode = MODE_SPLIT;
    restore_next = 2'b11;
    boot_next = 1'b1;
    tick();
    idle(LockstepRestartAge + 2);
    expect_errors("split boot", 0, 0, 0, 0, 0);
  endtask

  // A VP cycle that carries a register write, for a register dirty and not dirty original it
  task automatic test_vp_cycle_write();
    for (int ctx = 0; ctx < (lockstep_mode() ? 1 : NumContexts); ctx++) begin
      queue_commit(ctx, make_commit(5'd7, 32'h0707_0001, 32'h100));
      tick();
      queue_vp(ctx);
      tick();
      queue_commit(ctx, make_commit(5'd7, 32'h0707_0002, 32'h104));
      tick();
      queue_commit(ctx, make_commit(5'd7, 32'h0707_0003, 32'h108));
      queue_vp(ctx);
      tick();
      queue_commit(ctx, make_commit(5'd9, 32'h0909_0001, 32'h10c));
      queue_vp(ctx);
      tick();
      queue_commit(ctx, make_commit(5'd7, 32'h0707_0004, 32'h110));
      queue_discard(ctx);
      tick();
      restore_and_wait(ctx, 1'b0);
    end
    expect_errors("VP cycle writes", 0, 0, 0, 0, 0);
  endtask

  // A second restore request during a stream starts it again
  task automatic test_restart_mid_stream();
    for (int ctx = 0; ctx < (lockstep_mode() ? 1 : NumContexts); ctx++) begin
      restore_next[ctx] = 1'b1;
      tick();
      idle(9);
      restore_next[ctx] = 1'b1;
      tick();
      idle(1);
      restore_next[ctx] = 1'b1;
      tick();

      // Restart again with the last beat, with the restart and between the lockstep restarts
      for (
          int restart_age = RestartAge - 1; restart_age <= LockstepRestartAge - 1; restart_age++
      ) begin
        idle(restart_age - 1);
        restore_next[ctx] = 1'b1;
        tick();
      end
      idle(LockstepRestartAge + 2);
    end
    expect_errors("restore restarted mid-stream", 0, 0, 0, 0, 0);
  endtask

  // An abort withholds a restart that is already registered, core 1's included in lockstep
  task automatic test_abort_restart();
    for (int ctx = 0; ctx < (lockstep_mode() ? 1 : NumContexts); ctx++) begin
      for (int core = 0; core < NumCores; core++) begin
        int restart_age;
        if (!lockstep_mode() && core != ctx) continue;
        restart_age = (lockstep_mode() && core == 1) ? LockstepRestartAge : RestartAge;
        restore_next[ctx] = 1'b1;
        tick();
        idle(restart_age - 2);
        abort_next = lockstep_mode() ? '1 : NumCores'(1) << ctx;
        tick();
        idle(3);
        abort_next = '0;
        idle(2);
      end
    end
    expect_errors("restart withheld by an abort", 0, 0, 0, 0, 0);
  endtask

  // Upsets in the checkpoint seen by the restore stream
  task automatic test_restore_ecc();
    int file = lockstep_mode() ? 0 : 1;
    int word = 13;
    int address;
    restore_next[file] = 1'b1;
    tick();
    address = error_address(file, word, 1);
    inject(file, word, 1, 39'h1 << 20);
    idle(LockstepRestartAge + 2);
    expect_errors("single upset in a restored word", 1, file, 1, 0, address);

    word = 0;
    restore_next[file] = 1'b1;
    tick();
    address = error_address(file, word, 1);
    inject(file, word, 1, 39'h1 << 35);
    idle(LockstepRestartAge + 2);
    expect_errors("single upset in the restored PC", 1, file, 1, 0, address);

    word = 22;
    restore_next[file] = 1'b1;
    tick();
    address = error_address(file, word, 1);
    inject(file, word, 1, (39'h1 << 3) | (39'h1 << 30));
    @(negedge clk);
    #1;
    expected_known[file][word] = 0;

    // Repair the word once streamed, before the scrubber resumes
    idle(FirstBeatAge + word / 2);
    inject(file, word, 1, (39'h1 << 3) | (39'h1 << 30));
    idle(LockstepRestartAge + 2);
    expect_errors("double upset in a restored word", 1, file, 1, 1, address);
  endtask

  // Upsets found by the scrubber
  task automatic test_scrub();
    int file = lockstep_mode() ? 1 : 0;
    int ctx = lockstep_mode() ? 0 : file;
    int word = 5;
    int address;
    logic [CheckpointCodeWidth-1:0] original;

    tick();
    address  = error_address(file, word, 1);
    original = probe_slot[file][word][probe_select[file][word]];
    inject(file, word, 1, 39'h1 << 11);
    idle(3 * 2 * Words);
    expect_errors("scrub of a single upset in the checkpoint", 1, ctx, 1, 0, address);
    if (probe_slot[file][word][probe_select[file][word]] !== original) begin
      fail("scrubber did not write the correction back");
    end

    address = error_address(file, word, 1);
    inject(file, word, 1, (39'h1 << 1) | (39'h1 << 2));
    idle(2 * Words + 4);
    expect_errors("scrub of a double upset in the checkpoint", 1, ctx, 1, 1, address, 1);
    inject(file, word, 1, (39'h1 << 1) | (39'h1 << 2));
    idle(2 * Words + 4);
    seen_error.delete();
    seen_error_context.delete();

    // Dirty log slot
    queue_commit(ctx, make_commit(5'(word), 32'h5555_aaaa, 32'h200));
    tick();
    tick();
    address = error_address(file, word, 0);
    inject(file, word, 0, (39'h1 << 7) | (39'h1 << 38));
    idle(2 * Words + 4);
    expect_errors("scrub of a double upset in a dirty log slot", 1, ctx, 0, 0, address, 1);

    // The same slot no longer matters once discarded
    queue_discard(ctx);
    tick();
    idle(2);
    seen_error.delete();
    seen_error_context.delete();
    idle(4 * Words);
    expect_errors("scrub skips a log slot that is not dirty", 0, 0, 0, 0, 0);
  endtask

  // A scrub read of a log slot in the cycle a commit overwrites it must not write the old
  // word back
  task automatic test_scrub_race();
    int word = 9;
    logic [5:0] target;

    queue_commit(0, make_commit(5'(word), 32'h0909_aaaa, 32'h300));
    tick();
    tick();
    target = {5'(word), !probe_select[0][word]};
    do @(negedge clk); while (u_dut.g_file[0].u_stream.scrub_position_q != target - 6'd2);
    tick();
    inject(0, word, 0, 39'h1 << 4);
    queue_commit(0, make_commit(5'(word), 32'h0909_bbbb, 32'h304));
    tick();
    idle(4);
    queue_vp(0);
    tick();
    restore_and_wait(0, 1'b0);
    expect_errors("scrub read racing a commit", 0, 0, 0, 0, 0);
  endtask

  // Try a VP as the sequencer rules it: none while a dirty log slot of the context is in the
  // scrub decode or while an error of the context is reported
  task automatic try_vp(int ctx, output bit taken);
    queue_vp(ctx);
    tick();
    #1;
    taken = !scrub_busy[ctx] && !error[ctx].valid;
    if (!taken) vp = '0;
  endtask

  // Wait until the scrubber of a file is about to read one slot in the next cycle
  task automatic await_scrub(int file, int word, bit slot);
    logic [5:0] target = {5'(word), slot};
    do @(negedge clk); while (probe_scrub_position[file] != target - 6'd1);
  endtask

  // A double upset in a dirty log slot met by a VP. A VP in the scrub read cycle comes before
  // the error flag, so the slot is checkpoint data by then and the error escalates. A VP wanted
  // in the decode cycle must wait, and the error then rolls the epoch back.
  task automatic test_scrub_vp();
    int file = lockstep_mode() ? 1 : 0;
    int ctx = lockstep_mode() ? 0 : file;
    int word = 11;
    int address;
    bit log_slot;
    bit taken;
    logic [CheckpointCodeWidth-1:0] mask = (39'h1 << 6) | (39'h1 << 25);

    // VP in the scrub read cycle
    queue_commit(ctx, make_commit(5'(word), 32'h1111_0001, 32'h400));
    tick();
    tick();
    log_slot = !probe_select[file][word];
    inject(file, word, 0, mask);
    await_scrub(file, word, log_slot);
    queue_vp(ctx);
    tick();
    idle(3);
    address = error_address(file, word, 1);
    expect_errors("VP in the scrub read cycle of a dirty log slot", 1, ctx, 1, 1, address);
    inject(file, word, 1, mask);
    idle(2 * Words + 4);
    seen_error.delete();
    seen_error_context.delete();

    // VP wanted in the scrub decode cycle
    queue_commit(ctx, make_commit(5'(word), 32'h1111_0002, 32'h404));
    tick();
    tick();
    log_slot = !probe_select[file][word];
    inject(file, word, 0, mask);
    await_scrub(file, word, log_slot);
    tick();
    for (int attempt = 0; attempt < 4; attempt++) begin
      try_vp(ctx, taken);
      if (taken) begin
        fail("VP taken while a double error in a dirty log slot was being decoded");
        break;
      end
      if (error[ctx].valid) break;
    end
    idle(1);
    address = error_address(file, word, 0);
    expect_errors("VP wanted in the scrub decode cycle of a dirty log slot", 1, ctx, 0, 0, address);

    // Roll back and restore the previous checkpoint with no further error
    queue_discard(ctx);
    tick();
    restore_and_wait(ctx, 1'b0);
    expect_errors("restore after the scrub rollback", 0, 0, 0, 0, 0);
  endtask

  // Lockstep. The scrubber of file 1 decodes a double error in a dirty log slot in the same cycle
  // as the scrubber of file 0 decodes a single error. The log error must still roll back, so it
  // must be reported before the first VP that the sequencer would take after it.
  task automatic test_scrub_pair();
    int word = 17;
    int neighbour;
    int neighbour_word;
    bit neighbour_checkpoint;
    int address;
    bit log_slot;
    bit taken;
    bit reported;
    logic [CheckpointCodeWidth-1:0] mask = (39'h1 << 6) | (39'h1 << 25);

    // Make every word dirty, so that any slot that file 0 scrubs is live
    for (int rd = 1; rd < Words; rd++) begin
      queue_commit(0, make_commit(5'(rd), 32'h2200_0000 | rd, 32'h600 + 4 * rd));
      tick();
    end
    idle(2);
    seen_error.delete();
    seen_error_context.delete();

    // Double error in the log slot of file 1, single error in the slot file 0 reads with it
    log_slot = !probe_select[1][word];
    address  = error_address(1, word, 0);
    inject(1, word, 0, mask);
    await_scrub(1, word, log_slot);
    neighbour = (int'(probe_scrub_position[0]) + 1) % (2 * Words);
    neighbour_word = neighbour / 2;
    neighbour_checkpoint = 1'(neighbour % 2) == probe_select[0][neighbour_word];
    inject(0, neighbour_word, neighbour_checkpoint, 39'h1 << 9);
    $display("checkpoint: file 1 scrubs the log slot of word %0d, file 0 word %0d slot %0d", word,
             neighbour_word, neighbour % 2);
    tick();

    // Ask for a VP in every cycle from the decode cycle on, as a pending trigger does
    taken = 0;
    reported = 0;
    for (int attempt = 0; attempt < 6 && !taken; attempt++) begin
      try_vp(0, taken);
      foreach (seen_error[index]) begin
        if (seen_error[index].addr == AddrWidth'(address) && !seen_error[index].validated) begin
          reported = 1;
        end
      end
      if (error[0].valid && error[0].addr == AddrWidth'(address) && !error[0].validated) begin
        reported = 1;
      end
      $display("checkpoint: attempt %0d scrub busy %0b error %0b addr %h validated %0b vp %0b",
               attempt, scrub_busy[0], error[0].valid, error[0].addr, error[0].validated, taken);
    end
    if (!reported) begin
      fail($sformatf(
           "double error in the dirty log slot %h of file 1 not reported before the VP", address));
    end

    // Show what the lost error becomes once the VP has made the slot checkpoint data
    idle(4 * Words + 4);
    foreach (seen_error[index]) begin
      $display("checkpoint: reported ctx %0d validated %0b uncorrectable %0b addr %h",
               seen_error_context[index], seen_error[index].validated,
               seen_error[index].uncorrectable, seen_error[index].addr);
    end
    seen_error.delete();
    seen_error_context.delete();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("checkpoint: seed %0d", seed);

    failures = 0;
    checks = 0;
    cfg = '0;
    cfg.mode = MODE_SPLIT;
    cfg.boot_addr[0] = 32'h0000_1000;
    cfg.boot_addr[1] = 32'h0008_0000;
    commit = '0;
    vp = '0;
    discard = '0;
    restore = '0;
    boot = 1'b0;
    abort = '0;
    abort_next = '0;
    commit_next = '0;
    vp_next = '0;
    discard_next = '0;
    restore_next = '0;
    boot_next = 1'b0;
    for (int ctx = 0; ctx < NumContexts; ctx++) age[ctx] = Idle;
    for (int file = 0; file < NumCores; file++) begin
      for (int word = 0; word < Words; word++) begin
        model_checkpoint[file][word] = 'x;
        model_log[file][word] = 'x;
        model_dirty[file][word] = 0;
      end
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    $display("checkpoint: split mode");
    test_boot_split();
    test_vp_cycle_write();
    random_traffic(4000);
    expect_errors("split random traffic", 0, 0, 0, 0, 0);
    test_restart_mid_stream();
    test_abort_restart();
    test_restore_ecc();
    test_scrub();
    test_scrub_race();
    test_scrub_vp();
    random_traffic(1000);
    expect_errors("split random traffic after upsets", 0, 0, 0, 0, 0);

    $display("checkpoint: lockstep mode");
    cfg.mode = MODE_LOCKSTEP;
    restore_and_wait(0, 1'b0);
    expect_errors("lockstep restore", 0, 0, 0, 0, 0);

    // File 1 now holds the checkpoint of file 0, which split mode streams to core 1
    cfg.mode = MODE_SPLIT;
    restore_and_wait(1, 1'b0);
    for (int word = 0; word < Words; word++) begin
      if (expected[1][word] != model_checkpoint[0][word]) fail("file 1 differs from file 0");
    end
    expect_errors("file 1 refreshed by a lockstep restore", 0, 0, 0, 0, 0);
    cfg.mode = MODE_LOCKSTEP;
    test_vp_cycle_write();
    random_traffic(4000);
    expect_errors("lockstep random traffic", 0, 0, 0, 0, 0);
    test_restart_mid_stream();
    test_abort_restart();
    test_restore_ecc();
    test_scrub();
    test_scrub_vp();

    $display("checkpoint: back to split mode, file 1 holds the lockstep checkpoint");
    cfg.mode = MODE_SPLIT;
    restore_next = 2'b11;
    tick();
    idle(LockstepRestartAge + 2);
    random_traffic(1000);
    expect_errors("split after lockstep", 0, 0, 0, 0, 0);

    $display("checkpoint: lockstep boot");
    cfg.mode = MODE_LOCKSTEP;
    restore_and_wait(0, 1'b1);
    expect_errors("lockstep boot", 0, 0, 0, 0, 0);

    $display("checkpoint: lockstep scrub pair");
    cfg.mode = MODE_LOCKSTEP;
    test_scrub_pair();

    $display("checkpoint: %0d cycle checks", checks / 2);
    if (failures == 0) $display("checkpoint: PASS");
    else $display("checkpoint: FAIL, %0d failures", failures);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "checkpoint: FAIL, watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
