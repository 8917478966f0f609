// Directed journal upset tests

// Double-bit upset in a validated entry the drain has not read, with writes in flight
task automatic test_containment_ecc();
  for (int variant = 0; variant < 4; variant++) begin
    srr_mode_e mode;
    bit hold;
    int ctx;
    int index;
    int slot;
    logic [31:0] address;
    longint unsigned inject_cycle;
    int unsigned waited;
    int unsigned steps;
    bit escalated;
    bit held_at_flag;
    string what;
    mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
    hold = (variant >= 2);
    ctx = (mode == MODE_SPLIT) ? 1 : 0;
    what = $sformatf(
        "containment_ecc: %s mode, %s",
        srr_tb_top.u_tests.mode_name(
            mode
        ),
        hold ? "AWREADY held low across the flag" : "memory backpressure"
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(mode, "t_fill", "t_fill", 256);
    srr_tb_top.u_mem.set_write_latency(60);
    srr_tb_top.u_mem.set_ready_percent(hold ? 100 : 50);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(400);

    // Writes in flight and a validated entry well behind the drain head
    waited = 0;
    slot   = -1;
    while ((slot < 0 || writes_outstanding < 2) && waited < 20000) begin
      @(negedge srr_tb_top.clk);
      waited++;
      pick_unread_entry(ctx, DrainLookahead, index, slot, address);
    end
    srr_tb_top.u_tests.check(slot >= 0 && writes_outstanding >= 2, {
                             what, ": no validated entry behind the drain with writes in flight"});
    if (slot < 0) begin
      end_case(what, 0);
      continue;
    end
    forbid_from(ctx, index);
    srr_tb_top.u_sites.flip_journal_word(32'(slot), DataDoubleFlip);
    inject_cycle = srr_tb_top.cycle;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: two data bits of entry %0d (%08x) flipped in cycle %0d, %0d writes outstanding",
                            what,
                            slot,
                            address,
                            inject_cycle,
                            writes_outstanding
                            ));

    // Let one AW through at a time, so that the drain meets the entry while AWREADY is low
    held_at_flag = 1'b0;
    if (hold) begin
      srr_tb_top.u_mem.set_aw_hold(1'b1);
      steps = 0;
      while (!srr_tb_top.reset_request && steps < 200) begin
        for (int wait_index = 0; wait_index < 24 && !srr_tb_top.reset_request; wait_index++) begin
          @(negedge srr_tb_top.clk);
        end
        if (srr_tb_top.reset_request) begin
          break;
        end
        srr_tb_top.u_mem.set_aw_hold(1'b0);
        waited = 0;
        do begin
          @(negedge srr_tb_top.clk);
          waited++;
        end while (!(srr_tb_top.mem_axi_req.aw_valid && srr_tb_top.mem_axi_rsp.aw_ready) &&
                   !srr_tb_top.reset_request && waited < 4000);
        srr_tb_top.u_mem.set_aw_hold(1'b1);
        steps++;
      end
      // The flag lies at or before the reset request, which is where AWREADY is seen low
      held_at_flag = srr_tb_top.reset_request && !srr_tb_top.mem_axi_rsp.aw_ready;
      srr_tb_top.u_tests.note($sformatf(
                              "%s: escalation after %0d single AWs, AWREADY %s, AWVALID %0d at the reset request",
                              what,
                              steps,
                              held_at_flag ? "low" : "high",
                              srr_tb_top.mem_axi_req.aw_valid
                              ));
      srr_tb_top.u_tests.check(held_at_flag, {what, ": AWREADY was not low when the block escalated"
                               });
      srr_tb_top.wait_cycles(30);
      srr_tb_top.u_mem.set_aw_hold(1'b0);
    end
    wait_escalation(100000, escalated);
    srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
    if (escalated) begin
      srr_tb_top.u_tests.note($sformatf(
                              "%s: reset request seen by cycle %0d, %0d cycles after the upset",
                              what,
                              srr_tb_top.cycle,
                              srr_tb_top.cycle - inject_cycle
                              ));
      srr_tb_top.wait_cycles(2);
      check_contained(what, reset_request_flag());
      check_escalated(what, JournalDoubleCause);
      check_logged(what, JournalDoubleCause, 1'b1, address);
    end
    srr_tb_top.u_mem.set_aw_hold(1'b0);
    forbidden_armed = 1'b0;
    reset_after_escalation(what);
    end_case(what, 0);
  end
endtask

// Single-bit upset in a protected tag field of a validated entry: repaired, nothing changes.
// The entry may belong to an epoch whose stores are still landing, which is validated data as
// well. RETRY_LIMIT is 0, so a rollback would show as an escalation with cause 11.
task automatic test_tag_repair_top();
  for (int variant = 0; variant < 4; variant++) begin
    srr_mode_e mode;
    bit race;
    string what;
    mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
    race = (variant >= 2);
    what = $sformatf(
        "tag_repair_top: %s mode, %s",
        srr_tb_top.u_tests.mode_name(
            mode
        ),
        race ? "upset as the entry's B response arrives, then the entry reallocated" :
              "upset in a validated entry that loads read"
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(mode, "t_repair", "t_repair", 16);
    srr_tb_top.u_mem.set_write_latency(race ? 40 : 300);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.reg_write(RegRetryLimit, 32'd0);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(1500);
    for (int round = 0; round < 3; round++) begin
      int ctx;
      int index;
      int slot;
      logic [31:0] address;
      logic [31:0] corrected_before;
      logic [31:0] corrected_after;
      logic [31:0] rollbacks_before;
      logic [31:0] rollbacks_after;
      longint unsigned flip_cycle;
      longint unsigned b_before;
      longint unsigned b_cycle;
      int unsigned waited;
      bit reallocated;
      bit freed;
      ctx = (mode == MODE_SPLIT) ? round % 2 : 0;
      if ((srr_tb_top.at_halt & srr_tb_top.running_cores()) != 0) begin
        break;
      end
      clear_error_log();
      srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
      rollbacks(rollbacks_before);

      // Pick the entry: any unread validated one, or the first of the write whose B is due
      slot   = -1;
      waited = 0;
      while (slot < 0 && waited < 20000) begin
        @(negedge srr_tb_top.clk);
        waited++;
        if (!race) begin
          pick_unread_entry(ctx, 0, index, slot, address);
        end else if (srr_tb_top.u_mem.b_queue.size() != 0 && !srr_tb_top.u_mem.b_valid_q &&
                       srr_tb_top.u_mem.b_queue[0].due <= srr_tb_top.u_mem.cycle &&
                       srr_tb_top.u_model.txn_q.size() != 0 &&
                       srr_tb_top.u_model.txn_q[0].ctx == ctx) begin
          logic [31:0] first;
          first = {srr_tb_top.u_model.txn_q[0].addr[31:2], 2'b00};
          foreach (srr_tb_top.u_model.journal[ctx][position]) begin
            if (slot < 0 &&
                  int'(srr_tb_top.u_model.journal[ctx][position].state) == EntryIssued &&
                  {srr_tb_top.u_model.journal[ctx][position].word_addr, 2'b00} == first) begin
              slot = slot_of_entry(ctx, srr_tb_top.u_model.journal[ctx][position].position, first);
              address = first;
            end
          end
        end
      end
      srr_tb_top.u_tests.check(slot >= 0, $sformatf(
                               "%s: no entry to upset in round %0d", what, round));
      if (slot < 0) begin
        break;
      end

      // One word-address bit of the tag, a field that the tag code protects
      b_before = b_handshakes;
      load_watch_core = (mode == MODE_SPLIT) ? ctx : 0;
      load_watch_address = address;
      load_watch_count = 0;
      load_watch_armed = 1'b1;
      srr_tb_top.u_sites.flip_tag_address(32'(slot), 32'(2 + round));
      flip_cycle = srr_tb_top.cycle;
      srr_tb_top.u_tests.note($sformatf(
                              "%s: tag address bit %0d of entry %0d (%08x, validated %0d) flipped in cycle %0d",
                              what,
                              2 + round,
                              slot,
                              address,
                              srr_tb_top.u_sites.entry_validated(
                                  slot
                              ),
                              flip_cycle
                              ));

      // The B of the raced write, then the entry's slot taken by a new store
      b_cycle = 0;
      freed = 1'b0;
      reallocated = 1'b0;
      waited = 0;
      while (waited < 20000 && !srr_tb_top.reset_request &&
               (race ? !reallocated : (load_watch_count == 0 || waited < 400))) begin
        @(negedge srr_tb_top.clk);
        waited++;
        if (b_cycle == 0 && b_handshakes != b_before) begin
          b_cycle = srr_tb_top.cycle;
        end
        if (race && b_cycle != 0 && !srr_tb_top.u_sites.entry_occupied(slot)) begin
          freed = 1'b1;
        end
        if (race && freed && !reallocated && srr_tb_top.u_sites.entry_occupied(slot)) begin
          reallocated = 1'b1;
          srr_tb_top.u_tests.note($sformatf(
                                  "%s: entry %0d reallocated to %08x in cycle %0d",
                                  what,
                                  slot,
                                  srr_tb_top.u_sites.entry_address(
                                      slot
                                  ),
                                  srr_tb_top.cycle
                                  ));
        end
      end
      load_watch_armed = 1'b0;
      srr_tb_top.wait_cycles(100);
      srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
      rollbacks(rollbacks_after);
      srr_tb_top.u_tests.check(
          rollbacks_after == rollbacks_before, $sformatf(
          "%s: %0d rollbacks after the tag upset", what, rollbacks_after - rollbacks_before));
      srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_after);
      if (race) begin
        srr_tb_top.u_tests.check(reallocated, {what, ": the entry was not reallocated"});
        srr_tb_top.u_tests.note(
            $sformatf(
            "%s: B of the raced write %0d cycles after the upset", what, b_cycle - flip_cycle));
      end else begin
        srr_tb_top.u_tests.check(load_watch_count != 0, $sformatf(
                                 "%s: no load of %08x after the upset", what, address));
      end

      // An entry freed in the cycle of the upset is not repaired
      if (!race || b_cycle > flip_cycle + 1) begin
        srr_tb_top.u_tests.check(corrected_after > corrected_before, $sformatf(
                                 "%s: CNT_CORRECTED %0d before the upset, %0d after",
                                 what,
                                 corrected_before,
                                 corrected_after
                                 ));
        check_logged(what, TagParityCause, 1'b0, address);
      end
      srr_tb_top.wait_cycles(500);
    end
    srr_tb_top.u_tests.finish_program();
    end_case(what, 0);
  end
endtask

// Upset of an open entry's tag in the cycle of a VP: the error wins, so the epoch rolls back
task automatic test_tag_open_vp();
  for (int variant = 0; variant < 4; variant++) begin
    srr_mode_e mode;
    int ctx;
    int unsigned bits;
    int slot;
    int unsigned waited;
    int unsigned discards_before;
    longint unsigned flip_cycle;
    logic [31:0] address;
    logic [31:0] flipped_address;
    logic [31:0] tag_rollbacks_before;
    bit vp_taken;
    bit rolled;
    string flip_name;
    string what;
    mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
    ctx  = (mode == MODE_SPLIT) ? variant / 2 : 0;
    bits = (variant < 2) ? 2 : 1;
    if (bits == 1) begin
      flip_name = "one word address bit";
    end else begin
      flip_name = "two word address bits";
    end
    what = $sformatf(
        "tag_open_vp: %s mode, context %0d, %s of an open tag flipped in the VP cycle",
        srr_tb_top.u_tests.mode_name(
            mode
        ),
        ctx,
        flip_name
    );
    begin_case(what);
    srr_tb_top.u_tests.prepare(mode, "t_repair", "t_repair", 16);
    srr_tb_top.u_mem.set_write_latency(100);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(300);
    clear_error_log();
    srr_tb_top.u_tests.read_register(RollbackTag, tag_rollbacks_before);

    // Wait for a VP of the context with an open entry in its ring, then flip that tag
    slot   = -1;
    waited = 0;
    while (slot < 0 && waited < 20000 && (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
      @(negedge srr_tb_top.clk);
      waited++;
      if (!srr_tb_top.validate[ctx]) begin
        continue;
      end
      for (int candidate = 0; candidate < JournalEntries; candidate++) begin
        if (slot < 0 && (mode == MODE_LOCKSTEP || candidate % NumBanks == ctx) &&
              srr_tb_top.u_sites.entry_occupied(
                32'(candidate)
            ) && !srr_tb_top.u_sites.entry_validated(
                32'(candidate)
            )) begin
          slot = candidate;
        end
      end
    end
    srr_tb_top.u_tests.check(slot >= 0, {what, ": no VP with an open entry"});
    if (slot < 0) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end
    address = srr_tb_top.u_sites.entry_address(32'(slot));
    flipped_address = address ^ ((bits == 1) ? 32'h0000_0010 : 32'h0000_0030);
    discards_before = discard_cycles[ctx].size();
    flip_cycle = srr_tb_top.cycle;
    srr_tb_top.u_sites.flip_journal_tag(32'(slot), TagBits'((bits == 1) ? 30'h4 : 30'hc));
    srr_tb_top.u_tests.note($sformatf(
                            "%s: entry %0d (%08x) flipped to %08x in cycle %0d",
                            what,
                            slot,
                            address,
                            flipped_address,
                            flip_cycle
                            ));

    // No VP in the flip cycle, then a rollback with cause 7 in open data
    srr_tb_top.wait_cycles(2);
    vp_taken = 1'b0;
    foreach (vp_cycles[ctx][index]) begin
      if (vp_cycles[ctx][index] == flip_cycle) begin
        vp_taken = 1'b1;
      end
    end
    srr_tb_top.u_tests.check(
        !vp_taken, $sformatf(
        "%s: the VP of cycle %0d was taken with the tag error", what, flip_cycle));
    rolled = 1'b0;
    waited = 0;
    while (!rolled && !srr_tb_top.reset_request && waited < 200) begin
      @(negedge srr_tb_top.clk);
      waited++;
      rolled = discard_cycles[ctx].size() != discards_before;
    end
    srr_tb_top.wait_cycles(100);
    srr_tb_top.u_tests.check(rolled, {what, ": no rollback"});
    check_open_tag_rollback(what, flipped_address, tag_rollbacks_before);
    if (srr_tb_top.reset_request) begin
      srr_tb_top.reset();
    end else begin
      srr_tb_top.u_tests.finish_program();
    end
    end_case(what, 0);
  end
endtask

// Upset of an open tag in the cycle in which a store of the ring lands. The store keeps the
// entry it chose, so a coalesce lands in the flipped entry, and an allocation lands while
// another open entry reads the store's word after its flip. The epoch rolls back in both cases.
// In the last two variants a load of that word is presented in the landing cycle. It belongs to
// the discarded epoch, so it is answered before the restart with data of no meaning.
task automatic test_tag_open_land();
  for (int variant = 0; variant < 6; variant++) begin
    srr_mode_e mode;
    int ctx;
    int port;
    bit duplicate;
    bit with_load;
    int slot;
    int ring;
    int unsigned waited;
    int unsigned discards_before;
    int unsigned most_open;
    int unsigned store_slot;
    bit allocate;
    bit rolled;
    logic [31:0] store_address;
    logic [31:0] flipped_address;
    logic [TagBits-1:0] tag_mask;
    logic [31:0] tag_rollbacks_before;
    longint unsigned load_cycle;
    longint unsigned discard_cycle;
    int unsigned protocol_before;
    string flip_name;
    string what;
    mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
    ctx = (mode == MODE_SPLIT) ? 1 : 0;
    port = (mode == MODE_SPLIT) ? ctx : 0;
    duplicate = variant >= 2;
    with_load = variant >= 4;
    if (with_load) begin
      flip_name = "open tag flipped onto the word of an allocating store as it lands, a load of the word presented";
    end else if (duplicate) begin
      flip_name = "open tag flipped onto the word of an allocating store as it lands";
    end else begin
      flip_name = "coalesce target flipped as the landing store writes it again";
    end
    what = $sformatf("tag_open_land: %s mode, %s", srr_tb_top.u_tests.mode_name(mode), flip_name);
    begin_case(what);
    srr_tb_top.u_tests.prepare(mode, with_load ? "t_open_load" : "t_merge",
                               with_load ? "t_open_load" : "t_merge", 256);
    srr_tb_top.u_mem.set_write_latency(100);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(200);
    clear_error_log();
    srr_tb_top.u_tests.read_register(RollbackTag, tag_rollbacks_before);
    protocol_before = srr_tb_top.u_core0.protocol_errors + srr_tb_top.u_core1.protocol_errors;

    // Find a store of the context landing in this cycle and the tag to flip
    slot = -1;
    waited = 0;
    tag_mask = '0;
    flipped_address = '0;
    while (slot < 0 && waited < 20000 &&
             (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
      @(negedge srr_tb_top.clk);
      waited++;
      if (!srr_tb_top.u_sites.store_landing(
              ring, store_address, allocate, store_slot
          ) || ring != ctx || allocate != duplicate) begin
        continue;
      end
      if (with_load && !(srr_tb_top.dut_core_axi_req[port].ar_valid &&
                         {srr_tb_top.dut_core_axi_req[port].ar.addr[31:2], 2'b00} ==
                         store_address)) begin
        continue;
      end
      if (!duplicate) begin
        if (!srr_tb_top.u_sites.entry_occupied(
                store_slot
            ) || srr_tb_top.u_sites.entry_validated(
                store_slot
            )) begin
          continue;
        end
        slot = int'(store_slot);
        tag_mask = TagBits'(30'h18);
        flipped_address = store_address ^ 32'h0000_0060;
        continue;
      end
      for (int candidate = 0; candidate < JournalEntries; candidate++) begin
        logic [31:0] address;
        address = srr_tb_top.u_sites.entry_address(32'(candidate));
        if (slot < 0 && (mode == MODE_LOCKSTEP || candidate % NumBanks == ctx) &&
              srr_tb_top.u_sites.entry_occupied(
                32'(candidate)
            ) && !srr_tb_top.u_sites.entry_validated(
                32'(candidate)
            ) && $countones(
                address ^ store_address
            ) inside {1, 2}) begin
          slot = candidate;
          tag_mask = TagBits'(address[31:2] ^ store_address[31:2]);
          flipped_address = store_address;
        end
      end
    end
    srr_tb_top.u_tests.check(slot >= 0, {what, ": no landing store to meet"});
    if (slot < 0) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end
    discards_before = discard_cycles[ctx].size();
    srr_tb_top.u_tests.note($sformatf(
                            "%s: store to %08x landing in entry %0d, entry %0d (%08x) flipped to %08x in cycle %0d",
                            what,
                            store_address,
                            store_slot,
                            slot,
                            srr_tb_top.u_sites.entry_address(
                                32'(slot)
                            ),
                            flipped_address,
                            srr_tb_top.cycle
                            ));
    srr_tb_top.u_sites.flip_journal_tag(32'(slot), tag_mask);

    // Count the open entries of the flipped word until the rollback discards them, and note
    // when the load of that word is accepted
    most_open = 0;
    rolled = 1'b0;
    waited = 0;
    load_cycle = 0;
    discard_cycle = 0;
    while (!rolled && !srr_tb_top.reset_request && waited < 200) begin
      int unsigned open_entries;
      if (with_load && load_cycle == 0 && srr_tb_top.dut_core_axi_req[port].ar_valid &&
          srr_tb_top.dut_core_axi_rsp[port].ar_ready) begin
        load_cycle = srr_tb_top.cycle;
      end
      @(negedge srr_tb_top.clk);
      waited++;
      open_entries = 0;
      for (int candidate = 0; candidate < JournalEntries; candidate++) begin
        if ((mode == MODE_LOCKSTEP || candidate % NumBanks == ctx) &&
              srr_tb_top.u_sites.entry_occupied(
                32'(candidate)
            ) && !srr_tb_top.u_sites.entry_validated(
                32'(candidate)
            ) && srr_tb_top.u_sites.entry_address(
                32'(candidate)
            ) == flipped_address) begin
          open_entries++;
        end
      end
      most_open = (open_entries > most_open) ? open_entries : most_open;
      rolled = discard_cycles[ctx].size() != discards_before;
    end
    srr_tb_top.u_tests.check(rolled, {what, ": no rollback"});
    if (rolled) begin
      discard_cycle = discard_cycles[ctx][discards_before];
      @(negedge srr_tb_top.clk);
      srr_tb_top.u_tests.check(!srr_tb_top.u_sites.entry_occupied(32'(slot)), $sformatf(
                               "%s: entry %0d kept by the rollback", what, slot));
      srr_tb_top.u_tests.check(!srr_tb_top.u_sites.entry_occupied(store_slot), $sformatf(
                               "%s: entry %0d kept by the rollback", what, store_slot));
      if (duplicate) begin
        srr_tb_top.u_tests.note($sformatf(
                                "%s: at most %0d open entries of %08x before the rollback",
                                what,
                                most_open,
                                flipped_address
                                ));
        srr_tb_top.u_tests.check(most_open >= 2, $sformatf(
                                 "%s: the store did not land beside the flipped entry", what));
      end
    end

    // The load of the word was accepted in the cycles that two open entries held it, and was
    // answered before the restart (the core model flags a response owed at its restart)
    if (with_load) begin
      srr_tb_top.u_tests.note($sformatf(
                              "%s: load of %08x accepted in cycle %0d, discard in cycle %0d",
                              what,
                              flipped_address,
                              load_cycle,
                              discard_cycle
                              ));
      srr_tb_top.u_tests.check(
          load_cycle != 0 && load_cycle < discard_cycle, $sformatf(
          "%s: the load was not accepted before the discard, case not reached", what));
    end

    // Cause 7 in open data with the flipped address, and the program ends as the golden run
    srr_tb_top.wait_cycles(100);
    check_open_tag_rollback(what, flipped_address, tag_rollbacks_before);
    srr_tb_top.u_tests.check(
        srr_tb_top.u_core0.protocol_errors + srr_tb_top.u_core1.protocol_errors == protocol_before,
        {what, ": a core saw a protocol error in the rollback"});
    if (srr_tb_top.reset_request) begin
      srr_tb_top.reset();
    end else begin
      srr_tb_top.u_tests.finish_program();
    end
    end_case(what, 0);
  end
endtask

// Upsets in an entry of the epoch that a VP has just closed, 1 or 2 cycles after the VP, while
// its stores may still be landing. The entry is validated data from the cycle after the VP, so
// a single error is corrected or repaired and a double error escalates. RETRY_LIMIT is 0, so a
// rollback would show as an escalation with cause 11. Tag upsets run in split mode here, because
// no lockstep run of t_sources left a closing entry unvalidated 1 or 2 cycles after its VP in 40
// VPs. close_window_lockstep places them in lockstep.
task automatic test_close_window_error();
  for (int variant = 0; variant < 12; variant++) begin
    srr_mode_e mode;
    int unsigned offset;
    int unsigned bits;
    bit tag;
    int ctx;
    longint unsigned open_serials[$];
    longint unsigned closing[$];
    int unsigned seen_vps;
    int unsigned attempts;
    int unsigned waited;
    bit injected;
    logic [31:0] address;
    logic [31:0] logged_address;
    logic [JournalRamWidth-1:0] mask;
    logic [31:0] corrected_before;
    logic [31:0] corrected_after;
    logic [31:0] rollbacks_before;
    logic [31:0] rollbacks_after;
    logic [31:0] cause;
    string what;
    tag = variant >= 8;
    if (tag) begin
      mode   = MODE_SPLIT;
      offset = 1 + (variant - 8) % 2;
      bits   = 1 + (variant - 8) / 2;
    end else begin
      mode   = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      offset = 1 + (variant / 2) % 2;
      bits   = 1 + variant / 4;
    end
    ctx = 0;
    mask = (bits == 1) ? DataSingleFlip : DataDoubleFlip;
    cause = tag ? TagParityCause : ((bits == 1) ? JournalSingleCause : JournalDoubleCause);
    what = $sformatf(
        "close_window_error: %s mode, %s %s upset %0d cycle%s after the VP",
        srr_tb_top.u_tests.mode_name(
            mode
        ),
        bits == 1 ? "single" : "double",
        tag ? "tag" : "ECC",
        offset,
        offset == 1 ? "" : "s"
    );
    begin_case(what);
    // A split-mode epoch closed by a CSR write of t_sources holds one store, which reaches the
    // journal 2 cycles after the VP, so split mode runs epochs of several stores instead
    if (mode == MODE_SPLIT) begin
      srr_tb_top.u_tests.prepare(mode, "t_repair", "t_repair", 16);
    end else begin
      srr_tb_top.u_tests.prepare(mode, "t_sources", "t_sources", 256);
    end

    // Validated entries stay for the loads behind them
    srr_tb_top.u_mem.set_write_latency(200);
    srr_tb_top.u_mem.set_ready_percent(100);
    srr_tb_top.reg_write(RegRetryLimit, 32'd0);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(100);
    clear_error_log();
    srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
    rollbacks(rollbacks_before);

    // Track the open entries; at a VP they are the closing epoch
    injected = 1'b0;
    attempts = 0;
    waited = 0;
    address = '0;
    logged_address = '0;
    seen_vps = vp_cycles[ctx].size();
    open_serials.delete();
    while (!injected && attempts < 40 && waited < 200000 &&
             (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
      @(negedge srr_tb_top.clk);
      waited++;
      if (vp_cycles[ctx].size() != seen_vps) begin
        int slot;
        int entry_index;
        logic [JournalRamWidth-1:0] original;
        logic [31:0] flipped;
        bit held;
        seen_vps = vp_cycles[ctx].size();
        closing  = open_serials;
        open_serials.delete();
        if (closing.size() == 0) begin
          continue;
        end
        attempts++;

        // The newest entry of the closing epoch that the block holds; a tag upset needs it
        // still unvalidated in the block, which is the close window
        repeat (offset - 1) @(negedge srr_tb_top.clk);
        slot = -1;
        entry_index = -1;
        for (int index = srr_tb_top.u_model.journal[ctx].size() - 1; index >= 0; index--) begin
          bit closing_entry;
          int candidate;
          logic [31:0] word;
          closing_entry = 1'b0;
          foreach (closing[item]) begin
            if (closing[item] == srr_tb_top.u_model.journal[ctx][index].serial) begin
              closing_entry = 1'b1;
            end
          end
          if (slot >= 0 || !closing_entry) begin
            continue;
          end
          word = {srr_tb_top.u_model.journal[ctx][index].word_addr, 2'b00};
          candidate =
              slot_of_entry(ctx, 32'(srr_tb_top.u_model.journal[ctx][index].position), word);
          if (candidate >= 0 && (!tag || !srr_tb_top.u_sites.entry_validated(candidate))) begin
            slot = candidate;
            entry_index = index;
            address = word;
          end
          if (!tag) begin
            break;
          end
        end
        if (slot < 0) begin
          srr_tb_top.u_tests.note($sformatf(
                                  "%s: VP in cycle %0d, no closing entry %s",
                                  what,
                                  vp_cycles[ctx][$],
                                  tag ? "held unvalidated in the journal" : "yet in the journal"
                                  ));
          continue;
        end
        if (bits == 2) begin
          forbid_from(ctx, entry_index);
        end

        // Flip a word-address bit of the tag (two for a double upset) or SRAM data bits
        if (tag) begin
          logic [WordAddrWidth-1:0] word_flips;
          word_flips = (bits == 1) ? WordAddrWidth'(32'h4) : WordAddrWidth'(32'h28);
          flipped = address ^ {word_flips, 2'b00};
          logged_address = (bits == 1) ? address : flipped;
          srr_tb_top.u_sites.flip_journal_tag(32'(slot),
                                              (TagInfoWidth + TagCheckWidth)'(word_flips));
        end else begin
          logged_address = address;
          original = srr_tb_top.u_sites.journal_word(32'(slot));
          srr_tb_top.u_sites.flip_journal_word(32'(slot), mask);
        end
        srr_tb_top.u_tests.note($sformatf(
                                "%s: VP in cycle %0d, entry %0d (%08x, validated %0d) flipped in cycle %0d",
                                what,
                                vp_cycles[ctx][$],
                                slot,
                                address,
                                srr_tb_top.u_sites.entry_validated(
                                    slot
                                ),
                                srr_tb_top.cycle
                                ));

        // A store landing after the flip writes the entry again. For a single tag flip every
        // order of landing and repair gives the same log, so only the other upsets retry.
        held = 1'b1;
        if (!tag) begin
          repeat (3) begin
            @(negedge srr_tb_top.clk);
            if (srr_tb_top.u_sites.journal_word(32'(slot)) != (original ^ mask)) begin
              held = 1'b0;
            end
          end
        end else if (bits == 2) begin
          for (int step = 0; step < 20; step++) begin
            @(negedge srr_tb_top.clk);
            if (srr_tb_top.u_sites.entry_address(32'(slot)) != flipped) begin
              held = 1'b0;
              break;
            end
            if (srr_tb_top.reset_request || srr_tb_top.u_sites.entry_validated(slot)) begin
              break;
            end
          end
        end
        if (!held) begin
          srr_tb_top.u_tests.note(
              $sformatf("%s: the flip of entry %0d was overwritten by its store", what, slot));
          if (bits == 2) begin
            forbidden_armed = 1'b0;
          end

          // A double tag flip that a landing ended may still have been decoded
          if (tag) begin
            srr_tb_top.wait_cycles(50);
            if (srr_tb_top.reset_request) begin
              srr_tb_top.u_tests.note({what, ": escalated on the overwritten flip, run again"});
              if (mode == MODE_SPLIT) begin
                srr_tb_top.u_tests.prepare(mode, "t_repair", "t_repair", 16);
              end else begin
                srr_tb_top.u_tests.prepare(mode, "t_sources", "t_sources", 256);
              end
              srr_tb_top.u_mem.set_write_latency(200);
              srr_tb_top.u_mem.set_ready_percent(100);
              srr_tb_top.reg_write(RegRetryLimit, 32'd0);
              srr_tb_top.boot();
              srr_tb_top.wait_cycles(100);
              seen_vps = vp_cycles[ctx].size();
            end
            clear_error_log();
            srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
            rollbacks(rollbacks_before);
          end
          continue;
        end
        injected = 1'b1;
        continue;
      end
      foreach (srr_tb_top.u_model.journal[ctx][index]) begin
        if (int'(srr_tb_top.u_model.journal[ctx][index].state) == EntryOpen &&
              !srr_tb_top.u_model.journal[ctx][index].device) begin
          bit known;
          known = 1'b0;
          foreach (open_serials[item]) begin
            if (open_serials[item] == srr_tb_top.u_model.journal[ctx][index].serial) begin
              known = 1'b1;
            end
          end
          if (!known) begin
            open_serials.push_back(srr_tb_top.u_model.journal[ctx][index].serial);
          end
        end
      end
    end
    srr_tb_top.u_tests.check(injected, $sformatf("%s: no upset held in %0d attempts", what, attempts
                             ));
    if (!injected) begin
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end

    if (bits == 1) begin
      // Corrected or repaired and logged, no rollback, memory as the golden run
      srr_tb_top.wait_cycles(400);
      srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
      rollbacks(rollbacks_after);
      srr_tb_top.u_tests.check(
          rollbacks_after == rollbacks_before, $sformatf(
          "%s: %0d rollbacks after the upset", what, rollbacks_after - rollbacks_before));
      srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_after);
      srr_tb_top.u_tests.check(corrected_after > corrected_before, $sformatf(
                               "%s: CNT_CORRECTED %0d before the upset, %0d after",
                               what,
                               corrected_before,
                               corrected_after
                               ));
      check_logged(what, cause, 1'b0, logged_address);
      if (!srr_tb_top.reset_request) begin
        srr_tb_top.u_tests.finish_program();
      end
      end_case(what, 0);
    end else begin
      bit escalated;
      wait_escalation(20000, escalated);
      srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
      if (escalated) begin
        srr_tb_top.wait_cycles(2);
        check_contained(what, reset_request_flag());
        check_escalated(what, cause);
        check_logged(what, cause, 1'b1, logged_address);
      end
      srr_tb_top.reset();
      end_case(what, 0);
    end
  end
endtask

// VPs of the start-up code, and missed tries reported in full
localparam int unsigned StartupVps = 8;
localparam int unsigned ReportedTries = 6;

// Memory setups of the load test, tried in turn until a load reads in the close window. The
// slower ones keep the drain reading while stores land, which can delay a landing.
localparam int unsigned MemorySetups = 3;
localparam int unsigned SetupLatencies[MemorySetups] = '{40, 150, 40};
localparam int unsigned SetupReadyPercents[MemorySetups] = '{100, 100, 50};

// Forced VPs behind the stores of one port
bit close_force_stop;
bit close_force_running;

// Write COMMAND.FORCE_VP right behind every store accepted on a port, until stopped. An
// escalation in the middle of a write makes the write fail, and that failure is expected.
task automatic force_behind_port(input int port);
  while (!close_force_stop) begin
    @(negedge srr_tb_top.clk);
    if (!close_force_stop && !srr_tb_top.reset_request &&
        srr_tb_top.dut_core_axi_req[port].aw_valid && srr_tb_top.dut_core_axi_rsp[port].aw_ready) begin
      logic slverr;
      srr_tb_top.u_apb.write(RegCommand, CommandForceVp, slverr);
      if (slverr && !srr_tb_top.reset_request) begin
        srr_tb_top.error("COMMAND.FORCE_VP got PSLVERR");
      end
    end
  end
  close_force_running = 1'b0;
endtask

task automatic start_forcing(input int port);
  close_force_stop = 1'b0;
  close_force_running = 1'b1;
  fork
    force_behind_port(port);
  join_none
endtask

// Stop the forced VPs and wait until the last APB write is done, so that the test can use APB
task automatic stop_forcing();
  close_force_stop = 1'b1;
  while (close_force_running) begin
    @(negedge srr_tb_top.clk);
  end
endtask

function automatic bit serial_listed(input longint unsigned serials[$],
                                     input longint unsigned serial);
  foreach (serials[item]) begin
    if (serials[item] == serial) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Boot t_close_window with RETRY_LIMIT 0 and a clean error log, then force a VP behind every
// store of the port
task automatic close_window_boot(input srr_mode_e mode, input int port,
                                 input int unsigned write_latency, input int unsigned ready_percent,
                                 output logic [31:0] corrected_before,
                                 output logic [31:0] rollbacks_before);
  srr_tb_top.u_tests.prepare(mode, "t_close_window", "t_close_window", 256);
  srr_tb_top.u_mem.set_write_latency(write_latency);
  srr_tb_top.u_mem.set_ready_percent(ready_percent);
  srr_tb_top.reg_write(RegRetryLimit, 32'd0);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(50);
  clear_error_log();
  srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
  rollbacks(rollbacks_before);
  start_forcing(port);
endtask

// Outcome of a correctable error in the closing epoch: no escalation, no rollback, one more
// correction, the log, and the program ends as the golden run
task automatic check_closing_corrected(
    input string what, input logic [31:0] cause, input logic [31:0] address,
    input logic [31:0] corrected_before, input logic [31:0] rollbacks_before);
  logic [31:0] corrected_after;
  logic [31:0] rollbacks_after;
  srr_tb_top.wait_cycles(200);
  stop_forcing();
  srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
  rollbacks(rollbacks_after);
  srr_tb_top.u_tests.check(
      rollbacks_after == rollbacks_before, $sformatf(
      "%s: %0d rollbacks after the upset", what, rollbacks_after - rollbacks_before));
  srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_after);
  srr_tb_top.u_tests.check(
      corrected_after > corrected_before, $sformatf(
      "%s: CNT_CORRECTED %0d before the upset, %0d after", what, corrected_before, corrected_after
      ));
  check_logged(what, cause, 1'b0, address);
  if (!srr_tb_top.reset_request) begin
    srr_tb_top.u_tests.finish_program();
  end
endtask

// Outcome of an uncorrectable error in the closing epoch: escalation, nothing written after the
// flag, and the log
task automatic check_closing_escalated(input string what, input logic [31:0] cause,
                                       input logic [31:0] address);
  bit escalated;
  wait_escalation(2000, escalated);
  stop_forcing();
  srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
  if (escalated) begin
    srr_tb_top.u_tests.note($sformatf("%s: reset request seen by cycle %0d", what, srr_tb_top.cycle
                            ));
    srr_tb_top.wait_cycles(2);
    check_contained(what, reset_request_flag());
    check_escalated(what, cause);
    check_logged(what, cause, 1'b1, address);
  end
  forbidden_armed = 1'b0;
  srr_tb_top.reset();
endtask

// Tag upsets in lockstep, in an entry of the epoch that a VP has just closed, 1 cycle after the
// VP while the entry is still unvalidated. A VP is forced behind every store, so that the last
// store of a group lands in the VP cycle and its epoch is validated a cycle later. The first VPs
// close entries of the start-up code and are skipped. RETRY_LIMIT is 0, so a rollback would show
// as an escalation with cause 11.
task automatic test_close_window_lockstep();
  for (int variant = 0; variant < 4; variant++) begin
    int unsigned bits;
    bit oldest;
    longint unsigned closing[$];
    int unsigned vps;
    int unsigned waited;
    bit injected;
    int slot;
    logic [31:0] address;
    logic [31:0] flipped;
    logic [31:0] corrected_before;
    logic [31:0] rollbacks_before;
    logic [WordAddrWidth-1:0] word_flips;
    string what;
    bits = 1 + variant % 2;
    oldest = variant >= 2;
    what = $sformatf(
        "close_window_lockstep: %s tag upset in the %s closing entry 1 cycle after the VP",
        bits == 1 ? "single" : "double",
        oldest ? "oldest" : "newest"
    );
    begin_case(what);
    close_window_boot(MODE_LOCKSTEP, 0, 40, 100, corrected_before, rollbacks_before);

    // At each VP note the closing entries, then look for one still unvalidated
    injected = 1'b0;
    vps = 0;
    waited = 0;
    slot = -1;
    address = '0;
    flipped = '0;
    while (!injected && waited < WaitLimit && (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
      int entry_index;
      @(negedge srr_tb_top.clk);
      waited++;
      if (!srr_tb_top.validate[0]) begin
        continue;
      end
      vps++;
      if (vps <= StartupVps) begin
        continue;
      end
      closing.delete();
      foreach (srr_tb_top.u_model.journal[0][index]) begin
        if (int'(srr_tb_top.u_model.journal[0][index].state) == EntryOpen &&
            !srr_tb_top.u_model.journal[0][index].device) begin
          closing.push_back(srr_tb_top.u_model.journal[0][index].serial);
        end
      end
      @(negedge srr_tb_top.clk);
      waited++;

      // The newest or the oldest closing entry, if the block holds it and has not validated it
      entry_index = -1;
      for (int index = 0; index < srr_tb_top.u_model.journal[0].size(); index++) begin
        int candidate;
        logic [31:0] word;
        if ((oldest && slot >= 0) || !serial_listed(
                closing, srr_tb_top.u_model.journal[0][index].serial
            )) begin
          continue;
        end
        word = {srr_tb_top.u_model.journal[0][index].word_addr, 2'b00};
        candidate = slot_of_entry(0, srr_tb_top.u_model.journal[0][index].position, word);
        slot = -1;
        if (candidate >= 0 && !srr_tb_top.u_sites.entry_validated(candidate)) begin
          slot = candidate;
          entry_index = index;
          address = word;
        end
      end
      if (slot < 0) begin
        continue;
      end

      // One word-address bit of the tag, or two
      word_flips = (bits == 1) ? WordAddrWidth'(32'h4) : WordAddrWidth'(32'h28);
      flipped = address ^ {word_flips, 2'b00};
      if (bits == 2) begin
        forbid_from(0, entry_index);
      end
      srr_tb_top.u_sites.flip_journal_tag(32'(slot), TagBits'(word_flips));
      injected = 1'b1;
      srr_tb_top.u_tests.note($sformatf(
                              "%s: VP %0d in cycle %0d, entry %0d (%08x, %0d closing entries) flipped to %08x while unvalidated",
                              what,
                              vps,
                              srr_tb_top.cycle - 1,
                              slot,
                              address,
                              closing.size(),
                              flipped
                              ));
    end
    srr_tb_top.u_tests.check(
        injected, $sformatf(
        "%s: no such entry unvalidated 1 cycle after any of %0d VPs, case not reached", what, vps));
    if (!injected) begin
      stop_forcing();
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end

    // Repaired and logged with the corrected address, or escalated with the address in the tag
    if (bits == 1) begin
      check_closing_corrected(what, TagParityCause, address, corrected_before, rollbacks_before);
    end else begin
      check_closing_escalated(what, TagParityCause, flipped);
    end
    end_case(what, 0);
  end
endtask

// ECC upsets in an entry of the epoch that a VP has just closed, read by a load before the entry
// is marked validated. The SRAM word is flipped in the VP cycle and watched. When the entry is
// validated before any access to its row, the flip is taken back and the test waits for the next
// VP, so only a load read inside the close window counts. The load must get the corrected word
// of a single upset, and a double upset escalates.
task automatic test_close_window_load(input srr_mode_e mode);
  for (int variant = 0; variant < 2; variant++) begin
    int unsigned bits;
    int ctx;
    int port;
    logic [JournalRamWidth-1:0] mask;
    logic [31:0] cause;
    int unsigned attempts;
    int unsigned waited;
    bit reached;
    bit load_open;
    logic [31:0] load_word;
    longint unsigned load_cycle;
    longint unsigned store_cycle;
    int unsigned vps;
    int unsigned unread;
    int unsigned rewritten;
    logic [31:0] address;
    logic [31:0] expected;
    longint unsigned flip_cycle;
    longint unsigned read_cycle;
    bit answer_watched;
    int flipped_slot;
    logic [31:0] corrected_before;
    logic [31:0] rollbacks_before;
    string what;
    bits = 1 + variant;
    ctx = (mode == MODE_SPLIT && bits == 2) ? 1 : 0;
    port = (mode == MODE_SPLIT) ? ctx : 0;
    mask = (bits == 1) ? DataSingleFlip : DataDoubleFlip;
    cause = (bits == 1) ? JournalSingleCause : JournalDoubleCause;
    what = $sformatf(
        "close_window_load_%s: context %0d, %s ECC upset read by a load in the close window",
        srr_tb_top.u_tests.mode_name(
            mode
        ),
        ctx,
        bits == 1 ? "single" : "double"
    );
    begin_case(what);

    reached = 1'b0;
    attempts = 0;
    waited = 0;
    load_open = 1'b0;
    load_word = '0;
    load_cycle = 0;
    store_cycle = 0;
    vps = 0;
    unread = 0;
    rewritten = 0;
    address = '0;
    expected = '0;
    flip_cycle = 0;
    read_cycle = 0;
    answer_watched = 1'b0;
    flipped_slot = -1;
    for (int setup = 0; setup < MemorySetups && !reached; setup++) begin
      int unsigned setup_tries;
      if (setup > 0) begin
        stop_forcing();
      end
      srr_tb_top.u_tests.note($sformatf(
                              "%s: memory write latency %0d, ready %0d%%",
                              what,
                              SetupLatencies[setup],
                              SetupReadyPercents[setup]
                              ));
      close_window_boot(mode, port, SetupLatencies[setup], SetupReadyPercents[setup],
                        corrected_before, rollbacks_before);
      setup_tries = 0;
      vps = 0;
      waited = 0;
      load_open = 1'b0;
      while (!reached && waited < WaitLimit && (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
        int slot;
        int entry_index;
        bit validated;
        bit presented;
        @(negedge srr_tb_top.clk);
        waited++;
        track_port_load(port, load_open, load_word, load_cycle, store_cycle);
        if (!srr_tb_top.validate[ctx]) begin
          continue;
        end
        vps++;
        if (vps <= StartupVps) begin
          continue;
        end

        // A closing entry that the block holds unvalidated, preferably the word of the load in
        // flight, else the oldest one, which is the word that the program loads next
        presented = srr_tb_top.dut_core_axi_req[port].ar_valid;
        slot = -1;
        entry_index = -1;
        for (int pass = 0; pass < 2 && slot < 0; pass++) begin
          foreach (srr_tb_top.u_model.journal[ctx][index]) begin
            logic [31:0] word;
            int candidate;
            bit wanted;
            if (slot >= 0 || int'(srr_tb_top.u_model.journal[ctx][index].state) != EntryOpen ||
              srr_tb_top.u_model.journal[ctx][index].device) begin
              continue;
            end
            word = {srr_tb_top.u_model.journal[ctx][index].word_addr, 2'b00};
            if (pass == 0) begin
              wanted = (load_open && load_word == word) ||
                (presented && {srr_tb_top.dut_core_axi_req[port].ar.addr[31:2], 2'b00} == word);
            end else begin
              wanted = 1'b1;
            end
            candidate = slot_of_entry(ctx, srr_tb_top.u_model.journal[ctx][index].position, word);
            if (wanted && candidate >= 0 && !srr_tb_top.u_sites.entry_validated(candidate)) begin
              slot = candidate;
              entry_index = index;
              address = word;
              expected = srr_tb_top.u_model.journal[ctx][index].data;
            end
          end
        end
        if (slot < 0) begin
          continue;
        end
        attempts++;
        setup_tries++;

        // Flip, then wait for the first access to the row or for the validate
        if (bits == 2) begin
          forbid_from(ctx, entry_index);
        end
        srr_tb_top.u_sites.flip_journal_word(32'(slot), mask);
        srr_tb_top.u_sites.watch_journal_word(32'(slot));
        flipped_slot = slot;
        flip_cycle = srr_tb_top.cycle;
        validated = 1'b0;
        for (int step = 0; step < 64 && !validated; step++) begin
          @(negedge srr_tb_top.clk);
          waited++;
          track_port_load(port, load_open, load_word, load_cycle, store_cycle);
          if (srr_tb_top.u_sites.journal_word_read()) begin
            reached = 1'b1;
            read_cycle = srr_tb_top.cycle - 1;
            break;
          end
          if (srr_tb_top.u_sites.journal_word_rewritten()) begin
            break;
          end
          validated = srr_tb_top.u_sites.entry_validated(slot);
        end
        if (reached) begin
          break;
        end

        // Not read in the window: take the flip back before the drain can read the word
        srr_tb_top.u_sites.unwatch_journal_word();
        if (srr_tb_top.u_sites.journal_word_rewritten()) begin
          rewritten++;
        end else begin
          srr_tb_top.u_sites.flip_journal_word(32'(slot), mask);
          unread++;
        end
        forbidden_armed = 1'b0;
        if (setup_tries <= ReportedTries) begin
          srr_tb_top.u_tests.note($sformatf(
                                  "%s: try %0d missed, VP in cycle %0d, last store in cycle %0d, load of %08x accepted in cycle %0d%s, entry %0d (%08x) %s in cycle %0d",
                                  what,
                                  attempts,
                                  flip_cycle,
                                  store_cycle,
                                  load_word,
                                  load_cycle,
                                  load_open ? " and waiting" : "",
                                  slot,
                                  address,
                                  validated ? "validated with no access" : "written again or not validated",
                                  srr_tb_top.cycle - 1
                                  ));

          // Report the next access to the row, a read by the load or the drain, and the answer of
          // the load
          begin
            longint unsigned access_cycle;
            longint unsigned answer_cycle;
            string access_kind;
            access_cycle = 0;
            answer_cycle = 0;
            access_kind  = "no access";
            srr_tb_top.u_sites.watch_journal_word(32'(slot));
            for (int step = 0; step < 24; step++) begin
              if (answer_cycle == 0 && srr_tb_top.dut_core_axi_rsp[port].r_valid &&
                srr_tb_top.dut_core_axi_req[port].r_ready) begin
                answer_cycle = srr_tb_top.cycle;
              end
              @(negedge srr_tb_top.clk);
              waited++;
              track_port_load(port, load_open, load_word, load_cycle, store_cycle);
              if (access_cycle == 0 && srr_tb_top.u_sites.journal_word_read()) begin
                access_cycle = srr_tb_top.cycle - 1;
                access_kind  = "read";
              end else if (access_cycle == 0 && srr_tb_top.u_sites.journal_word_rewritten()) begin
                access_cycle = srr_tb_top.cycle - 1;
                access_kind  = "write";
              end
            end
            srr_tb_top.u_sites.unwatch_journal_word();
            srr_tb_top.u_tests.note($sformatf(
                                    "%s: try %0d, next access to the row: %s in cycle %0d, load answered in cycle %0d",
                                    what,
                                    attempts,
                                    access_kind,
                                    access_cycle,
                                    answer_cycle
                                    ));
          end
        end
      end
    end
    srr_tb_top.u_tests.check(reached, $sformatf(
                             "%s: no load read a flipped closing entry before its validate in %0d tries with %0d memory setups (%0d validated unread, %0d written again), case not reached",
                             what,
                             attempts,
                             MemorySetups,
                             unread,
                             rewritten
                             ));
    if (!reached) begin
      stop_forcing();
      srr_tb_top.reset();
      end_case(what, 0);
      continue;
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: try %0d, entry %0d (%08x) flipped in the VP cycle %0d, read in cycle %0d while unvalidated, last store in cycle %0d, load of %08x accepted in cycle %0d",
                            what,
                            attempts,
                            flipped_slot,
                            address,
                            flip_cycle,
                            read_cycle,
                            store_cycle,
                            load_word,
                            load_cycle
                            ));

    // A single upset: the answer of the load that read the entry carries the corrected word
    if (bits == 1) begin
      answer_watched = load_open && load_word == address;
      srr_tb_top.u_tests.check(answer_watched, $sformatf(
                               "%s: no load of %08x in flight at the read", what, address));
      if (answer_watched) begin
        int unsigned step;
        step = 0;
        while (step < 200 && !(srr_tb_top.dut_core_axi_rsp[port].r_valid &&
                               srr_tb_top.dut_core_axi_req[port].r_ready)) begin
          @(negedge srr_tb_top.clk);
          step++;
        end
        srr_tb_top.u_tests.check(step < 200, {what, ": the load was not answered"});
        if (step < 200) begin
          srr_tb_top.u_tests.note($sformatf(
                                  "%s: load answered %08x, RRESP %0d, stored word %08x",
                                  what,
                                  srr_tb_top.dut_core_axi_rsp[port].r.data,
                                  srr_tb_top.dut_core_axi_rsp[port].r.resp,
                                  expected
                                  ));
          srr_tb_top.u_tests.check(
              srr_tb_top.dut_core_axi_rsp[port].r.data == expected &&
                                       srr_tb_top.dut_core_axi_rsp[port].r.resp == AxiRespOkay,
              {what, ": the load did not get the corrected word"});
        end
      end
      check_closing_corrected(what, cause, address, corrected_before, rollbacks_before);
    end else begin
      check_closing_escalated(what, cause, address);
    end
    end_case(what, 0);
  end
endtask

// One load at a time on a core port: the word of the last one accepted and whether it waits,
// and the cycle of the last store accepted
function automatic void track_port_load(input int port, inout bit open, inout logic [31:0] word,
                                        inout longint unsigned accepted,
                                        inout longint unsigned stored);
  if (srr_tb_top.dut_core_axi_rsp[port].r_valid && srr_tb_top.dut_core_axi_req[port].r_ready) begin
    open = 1'b0;
  end
  if (srr_tb_top.dut_core_axi_req[port].ar_valid && srr_tb_top.dut_core_axi_rsp[port].ar_ready) begin
    open = 1'b1;
    word = {srr_tb_top.dut_core_axi_req[port].ar.addr[31:2], 2'b00};
    accepted = srr_tb_top.cycle;
  end
  if (srr_tb_top.dut_core_axi_req[port].aw_valid && srr_tb_top.dut_core_axi_rsp[port].aw_ready) begin
    stored = srr_tb_top.cycle;
  end
endfunction
