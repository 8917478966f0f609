// Tag errors meeting the epoch close

// A store of the closing epoch lands in an entry whose tag has just flipped, while the repair
// starts on a validated entry of the same ring that flipped in the same cycle. The landing
// rewrites the closing tag before the repair can read it, and both upsets must still be logged
// and counted as corrected tag errors. RETRY_LIMIT is 0, so a rollback would escalate.
task automatic test_tag_rewrite_close();
  string what;
  longint unsigned last_vp[NumContexts];
  bit closing[NumContexts][JournalEntries];
  int unsigned seen_vps[NumContexts];
  int unsigned waited;
  bit injected;
  int validated_slot;
  int closing_slot;
  logic [31:0] validated_address;
  logic [31:0] closing_address;
  logic [31:0] corrected_before;
  logic [31:0] corrected_after;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] rollbacks_before;
  logic [31:0] rollbacks_after;
  what = "tag_rewrite_close: split mode, closing entry rewritten while the repair starts elsewhere";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_SPLIT, "t_merge", "t_merge", 16);

  // Validated entries stay for a while behind a slow memory
  srr_tb_top.u_mem.set_write_latency(200);
  srr_tb_top.u_mem.set_ready_percent(100);
  srr_tb_top.reg_write(RegRetryLimit, 32'd0);
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(100);
  clear_error_log();
  srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
  srr_tb_top.u_tests.read_register(RegErrCount, count_before);
  rollbacks(rollbacks_before);

  // Note the unvalidated entries of each ring in the cycle after its VP, which are the closing
  // epoch while the close waits, and watch for a store that lands in one of them
  for (int ctx = 0; ctx < NumContexts; ctx++) begin
    seen_vps[ctx] = vp_cycles[ctx].size();
    last_vp[ctx]  = 0;
    for (int slot = 0; slot < JournalEntries; slot++) begin
      closing[ctx][slot] = 1'b0;
    end
  end
  injected = 1'b0;
  waited = 0;
  validated_slot = -1;
  closing_slot = -1;
  validated_address = '0;
  closing_address = '0;
  while (!injected && waited < 200000 && (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0)
  begin
    int ring;
    logic [31:0] address;
    bit allocate;
    int unsigned slot;
    @(negedge srr_tb_top.clk);
    waited++;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (vp_cycles[ctx].size() != seen_vps[ctx]) begin
        seen_vps[ctx] = vp_cycles[ctx].size();
        last_vp[ctx]  = vp_cycles[ctx][$];
        for (int candidate = 0; candidate < JournalEntries; candidate++) begin
          closing[ctx][candidate] = candidate % NumBanks == ctx &&
              srr_tb_top.u_sites.entry_occupied(32'(candidate)) &&
              !srr_tb_top.u_sites.entry_validated(32'(candidate));
        end
      end
    end
    if (!srr_tb_top.u_sites.store_landing(
            ring, address, allocate, slot
        ) || allocate || srr_tb_top.cycle > last_vp[ring] + 4 || !closing[ring][slot] ||
            srr_tb_top.u_sites.entry_validated(
            slot
        )) begin
      continue;
    end

    // The validated entry must sit in a lower slot, so that the repair picks it first
    validated_slot = -1;
    for (int candidate = int'(slot) - NumBanks; candidate >= 0; candidate -= NumBanks) begin
      if (validated_slot < 0 && srr_tb_top.u_sites.entry_occupied(
              32'(candidate)
          ) && srr_tb_top.u_sites.entry_validated(
              32'(candidate)
          )) begin
        validated_slot = candidate;
      end
    end
    if (validated_slot < 0) begin
      srr_tb_top.u_tests.note(
          $sformatf("%s: store lands in closing entry %0d with no validated entry below", what, slot
          ));
      continue;
    end

    // Flip one word-address bit of each tag in this cycle, apart so that both requests apply
    validated_address = srr_tb_top.u_sites.entry_address(32'(validated_slot));
    closing_slot = int'(slot);
    closing_address = address;
    srr_tb_top.u_sites.flip_tag_address(32'(validated_slot), 32'd2);
    #2ns;
    srr_tb_top.u_sites.flip_tag_address(32'(closing_slot), 32'd3);
    injected = 1'b1;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: VP in cycle %0d, entries %0d (%08x) and %0d (%08x) flipped in cycle %0d",
                            what,
                            last_vp[ring],
                            validated_slot,
                            validated_address,
                            closing_slot,
                            closing_address,
                            srr_tb_top.cycle
                            ));
  end
  srr_tb_top.u_tests.check(injected, {what, ": no store landed in a closing entry"});
  if (!injected) begin
    srr_tb_top.reset();
    end_case(what, 0);
    return;
  end

  // Two corrected tag errors counted in cycles of their own, the repair's logged first, and no
  // rollback
  srr_tb_top.wait_cycles(400);
  srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
  rollbacks(rollbacks_after);
  srr_tb_top.u_tests.check(
      rollbacks_after == rollbacks_before, $sformatf(
      "%s: %0d rollbacks after the upsets", what, rollbacks_after - rollbacks_before));
  srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_after);
  srr_tb_top.u_tests.read_register(RegErrCount, count_after);
  srr_tb_top.u_tests.note($sformatf(
                          "%s: CNT_CORRECTED went up by %0d and ERR_COUNT by %0d",
                          what,
                          corrected_after - corrected_before,
                          count_after - count_before
                          ));
  srr_tb_top.u_tests.check(corrected_after - corrected_before == 2, $sformatf(
                           "%s: CNT_CORRECTED %0d before the upsets, %0d after, expected 2 more",
                           what,
                           corrected_before,
                           corrected_after
                           ));
  srr_tb_top.u_tests.check(count_after - count_before == 2, $sformatf(
                           "%s: ERR_COUNT %0d before the upsets, %0d after, expected 2 more",
                           what,
                           count_before,
                           count_after
                           ));
  check_logged(what, TagParityCause, 1'b0, validated_address);
  if (!srr_tb_top.reset_request) begin
    srr_tb_top.u_tests.finish_program();
  end
  end_case(what, 0);
endtask
