// Shared helpers of the directed tests

// Address of a symbol of a loaded program
function automatic logic [31:0] symbol_address(input string hex, input string name);
  int fd;
  logic [31:0] value;
  string kind;
  string symbol;
  string base;
  base = hex.substr(0, hex.len() - 5);
  fd   = $fopen({base, ".sym"}, "r");
  if (fd == 0) begin
    return '0;
  end
  while ($fscanf(
      fd, "%h %s %s\n", value, kind, symbol
  ) == 3) begin
    if (symbol == name) begin
      $fclose(fd);
      return value;
    end
  end
  $fclose(fd);
  return '0;
endfunction

// Wait helpers
task automatic wait_restart(input int ctx, input int unsigned limit, output bit restarted);
  int core;
  int unsigned count;
  int unsigned waited;
  core = last_core(ctx);
  count = restarts[core];
  waited = 0;
  restarted = 1'b0;
  while (waited < limit) begin
    @(negedge srr_tb_top.clk);
    if (restarts[core] != count) begin
      restarted = 1'b1;
      return;
    end
    if (srr_tb_top.reset_request) begin
      return;
    end
    waited++;
  end
endtask

task automatic wait_vp(input int ctx, input int unsigned limit, output bit seen);
  int unsigned count;
  int unsigned waited;
  count  = vp_cycles[ctx].size();
  waited = 0;
  seen   = 1'b0;
  while (waited < limit) begin
    @(negedge srr_tb_top.clk);
    if (vp_cycles[ctx].size() != count) begin
      seen = 1'b1;
      return;
    end
    waited++;
  end
endtask

task automatic wait_escalation(input int unsigned limit, output bit escalated);
  int unsigned waited;
  waited = 0;
  while (!srr_tb_top.reset_request && waited < limit) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end
  escalated = srr_tb_top.reset_request;
endtask

// Raise a parity input now; call at a falling edge. Returns the cycle of its flag.
task automatic parity_now(input int core, output longint unsigned flag_cycle);
  flag_cycle = srr_tb_top.cycle + 1 + 64'(parity_delay(core));
  srr_tb_top.u_tests.raise_parity_now(core);
endtask

task automatic clear_error_log();
  srr_tb_top.reg_write(RegErrInfo, ErrInfoValid);
endtask

// Check the state an escalation must leave, and that it holds
task automatic check_escalated(input string what, input logic [31:0] cause);
  logic [31:0] info;
  logic [31:0] status;
  logic [31:0] irq_status;
  srr_tb_top.u_tests.read_register(RegErrInfo, info);
  srr_tb_top.u_tests.read_register(RegStatus, status);
  srr_tb_top.u_tests.read_register(RegIrqStatus, irq_status);
  srr_tb_top.u_tests.check(srr_tb_top.reset_request, $sformatf("%s: no reset request", what));
  srr_tb_top.u_tests.check(srr_tb_top.irq, $sformatf("%s: irq_o low after escalation", what));
  srr_tb_top.u_tests.check((status & StatusEscalated) != 0, $sformatf(
                           "%s: STATUS %08x", what, status));
  srr_tb_top.u_tests.check((irq_status & IrqEscalation) != 0, $sformatf(
                           "%s: IRQ_STATUS %08x", what, irq_status));
  srr_tb_top.u_tests.check(info[31] && info[3:0] == cause[3:0], $sformatf(
                           "%s: ERR_INFO %08x, expected cause %0d", what, info, cause));
endtask

// Sum of the rollback counters
task automatic rollbacks(output logic [31:0] total);
  srr_tb_top.u_tests.read_rollbacks(total);
endtask

// Record VP cycles of one run, relative to the start
task automatic run_to_vp(input int ctx, input int unsigned count, output longint unsigned start,
                         output bit reached);
  int unsigned waited;
  start   = srr_tb_top.cycle;
  waited  = 0;
  reached = 1'b0;
  while (waited < WaitLimit) begin
    @(negedge srr_tb_top.clk);
    if (vp_cycles[ctx].size() >= count) begin
      reached = 1'b1;
      return;
    end
    waited++;
  end
endtask

// Run t_fill with slow writes and the given RETRY_LIMIT until writes are outstanding and a new
// one is presented
task automatic start_with_writes(input string what, input srr_mode_e mode,
                                 input int unsigned limit);
  int unsigned waited;
  srr_tb_top.u_tests.prepare(mode, "t_fill", "t_fill", 256);
  srr_tb_top.u_mem.set_write_latency(60);
  srr_tb_top.u_mem.set_ready_percent(100);
  srr_tb_top.reg_write(RegRetryLimit, 32'(limit));
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(300);
  waited = 0;
  while (!(writes_outstanding >= 4 && srr_tb_top.mem_axi_req.aw_valid) && waited < 20000) begin
    @(negedge srr_tb_top.clk);
    waited++;
  end
  srr_tb_top.u_tests.check(writes_outstanding >= 4, {what, ": fewer than 4 writes in flight"});
endtask

// Wait until every running core reaches halt; an escalation first fails the case
task automatic wait_halt_unless_escalated(input string what, output bit escalated);
  fork
    srr_tb_top.wait_halt();
    wait (srr_tb_top.reset_request);
  join_any
  disable fork;
  escalated = srr_tb_top.reset_request;
  srr_tb_top.u_tests.check(!escalated, {what, ": the block escalated"});
endtask

// Note the closing epoch at each VP of a context and whether some of its entries were not yet
// written or not yet validated one cycle later, which the block does only while stores of the
// epoch are still landing. Call at every falling edge.
function automatic void landing_step(input int ctx);
  if (vp_cycles[ctx].size() != landing_vps) begin
    int unsigned absent;
    int unsigned unvalidated;
    landing_vps = vp_cycles[ctx].size();
    landing_words.delete();
    absent = 0;
    unvalidated = 0;
    foreach (landing_open[item]) begin
      foreach (srr_tb_top.u_model.journal[ctx][index]) begin
        if (srr_tb_top.u_model.journal[ctx][index].serial == landing_open[item]) begin
          logic [31:0] word;
          int slot;
          word = {srr_tb_top.u_model.journal[ctx][index].word_addr, 2'b00};
          slot = slot_of_entry(ctx, srr_tb_top.u_model.journal[ctx][index].position, word);
          if (slot < 0) begin
            absent++;
            landing_words.push_back(word);
          end else if (!srr_tb_top.u_sites.entry_validated(slot)) begin
            unvalidated++;
            landing_words.push_back(word);
          end
        end
      end
    end
    landing_seen.push_back(absent != 0 || unvalidated != 0);
    if (absent != 0 || unvalidated != 0) begin
      $display(
          "[%0d] VP %0d of context %0d: %0d of %0d closing entries not yet in the journal, %0d not yet validated",
          srr_tb_top.cycle, landing_vps, ctx, absent, landing_open.size(), unvalidated);
    end
  end
  landing_open.delete();
  foreach (srr_tb_top.u_model.journal[ctx][index]) begin
    if (int'(srr_tb_top.u_model.journal[ctx][index].state) == EntryOpen) begin
      landing_open.push_back(srr_tb_top.u_model.journal[ctx][index].serial);
    end
  end
endfunction

// Write COMMAND.FORCE_VP right behind every store accepted on core 0's port, until stopped
task automatic force_behind_stores();
  while (!landing_force_stop) begin
    @(negedge srr_tb_top.clk);
    if (!landing_force_stop && srr_tb_top.dut_core_axi_req[0].aw_valid &&
        srr_tb_top.dut_core_axi_rsp[0].aw_ready && !srr_tb_top.reset_request) begin
      srr_tb_top.reg_write(RegCommand, CommandForceVp);
    end
  end
endtask

// Every word of a program buffer written exactly once at memory
task automatic check_written_once(input string what, input string hex, input string buffer,
                                  input int unsigned words);
  logic [31:0] base;
  int unsigned wrong;
  base = symbol_address(hex, buffer);
  srr_tb_top.u_tests.check(base != 0, $sformatf("%s: no symbol %s in %s", what, buffer, hex));
  wrong = 0;
  for (int unsigned index = 0; index < words; index++) begin
    int unsigned count;
    count = srr_tb_top.u_mem.writes_to(base + 4 * index);
    if (count != 1) begin
      if (wrong < 8) begin
        srr_tb_top.error(
            $sformatf("%s: word %08x written %0d times at memory", what, base + 4 * index, count));
      end
      wrong++;
    end
  end
  srr_tb_top.u_tests.note($sformatf(
                          "%s: %0d of %0d words of %s written exactly once at memory",
                          what,
                          words - wrong,
                          words,
                          buffer
                          ));
endtask

// Ring slot of a model entry: ring c is bank c in split mode, entry i is slot i in lockstep.
// The slot counts only when the block holds that word there.
function automatic int slot_of_entry(input int ctx, input int unsigned position,
                                     input logic [31:0] address);
  int slot;
  slot = (srr_tb_top.mode == MODE_SPLIT) ? int'(position) * NumBanks + ctx : int'(position);
  if (slot < 0 || slot >= JournalEntries) begin
    return -1;
  end
  if (!srr_tb_top.u_sites.entry_occupied(
          slot
      ) || srr_tb_top.u_sites.entry_address(
          slot
      ) != address) begin
    return -1;
  end
  return slot;
endfunction

// A validated entry not yet issued, at least `ahead` entries behind the drain head, whose word
// has no other entry in the ring
function automatic void pick_unread_entry(input int ctx, input int unsigned ahead, output int index,
                                          output int slot, output logic [31:0] address);
  int head;
  index = -1;
  slot = -1;
  address = '0;
  head = -1;
  foreach (srr_tb_top.u_model.journal[ctx][position]) begin
    if (head < 0 && int'(srr_tb_top.u_model.journal[ctx][position].state) != EntryIssued) begin
      head = position;
    end
  end
  if (head < 0) begin
    return;
  end
  for (
      int position = head + int'(ahead);
      position < srr_tb_top.u_model.journal[ctx].size();
      position++
  ) begin
    logic [31:0] word;
    int copies;
    if (int'(srr_tb_top.u_model.journal[ctx][position].state) != EntryValidated ||
          srr_tb_top.u_model.journal[ctx][position].device) begin
      continue;
    end
    word   = {srr_tb_top.u_model.journal[ctx][position].word_addr, 2'b00};
    copies = 0;
    foreach (srr_tb_top.u_model.journal[ctx][other]) begin
      if ({srr_tb_top.u_model.journal[ctx][other].word_addr, 2'b00} == word) begin
        copies++;
      end
    end
    if (copies != 1) begin
      continue;
    end
    slot = slot_of_entry(ctx, srr_tb_top.u_model.journal[ctx][position].position, word);
    if (slot >= 0) begin
      index   = position;
      address = word;
      return;
    end
  end
endfunction

// Words of the entries at and behind index that no entry ahead of it also holds
function automatic void forbid_from(input int ctx, input int index);
  bit ahead[logic [31:0]];
  forbidden_words.delete();
  foreach (srr_tb_top.u_model.journal[ctx][position]) begin
    logic [31:0] word;
    word = {srr_tb_top.u_model.journal[ctx][position].word_addr, 2'b00};
    if (position < index) begin
      ahead[word] = 1'b1;
    end
  end
  foreach (srr_tb_top.u_model.journal[ctx][position]) begin
    logic [31:0] word;
    word = {srr_tb_top.u_model.journal[ctx][position].word_addr, 2'b00};
    if (position >= index && !ahead.exists(word)) begin
      forbidden_words[word] = 1'b1;
    end
  end
  forbidden_writes = 0;
  forbidden_armed  = 1'b1;
endfunction

// Error log of an error in validated data: cause, validated flag, correctability and address
task automatic check_logged(input string what, input logic [31:0] cause, input bit uncorrectable,
                            input logic [31:0] address);
  logic [31:0] info;
  logic [31:0] logged_address;
  srr_tb_top.u_tests.read_register(RegErrInfo, info);
  srr_tb_top.u_tests.read_register(RegErrAddr, logged_address);
  srr_tb_top.u_tests.check(
      (info & ErrInfoValid) != 0 && info[3:0] == cause[3:0] && (info & ErrInfoValidated) != 0 &&
        ((info & ErrInfoUncorrectable) != 0) == uncorrectable,
      $sformatf(
      "%s: ERR_INFO %08x, expected cause %0d in validated data, %s",
      what,
      info,
      cause,
      uncorrectable ? "uncorrectable" : "corrected"
      ));
  srr_tb_top.u_tests.check(logged_address == address, $sformatf(
                           "%s: ERR_ADDR %08x, expected %08x", what, logged_address, address));
endtask

// Rollback of a tag error in open data: no escalation, cause 7 logged in open data with the
// flipped word address, and one more tag rollback counted
task automatic check_open_tag_rollback(input string what, input logic [31:0] flipped_address,
                                       input logic [31:0] tag_rollbacks_before);
  logic [31:0] info;
  logic [31:0] logged_address;
  logic [31:0] tag_rollbacks_after;
  srr_tb_top.u_tests.check(!srr_tb_top.reset_request, {what, ": the block escalated"});
  srr_tb_top.u_tests.read_register(RegErrInfo, info);
  srr_tb_top.u_tests.read_register(RegErrAddr, logged_address);
  srr_tb_top.u_tests.check(
      (info & ErrInfoValid) != 0 && info[3:0] == TagParityCause[3:0] &&
        (info & ErrInfoValidated) == 0,
      $sformatf("%s: ERR_INFO %08x, expected cause %0d in open data", what, info, TagParityCause));
  srr_tb_top.u_tests.check(logged_address == flipped_address, $sformatf(
                           "%s: ERR_ADDR %08x, expected %08x", what, logged_address, flipped_address
                           ));
  srr_tb_top.u_tests.read_register(RollbackTag, tag_rollbacks_after);
  srr_tb_top.u_tests.check(tag_rollbacks_after == tag_rollbacks_before + 1, $sformatf(
                           "%s: CNT_RB_TAG %0d before the upset, %0d after",
                           what,
                           tag_rollbacks_before,
                           tag_rollbacks_after
                           ));
endtask

// AWs newly presented after a flag, and the first of them
function automatic int unsigned writes_after(input longint unsigned flag, output string first);
  int unsigned count;
  count = 0;
  first = "";
  foreach (aw_new_cycles[index]) begin
    if (aw_new_cycles[index] > flag) begin
      if (count == 0) begin
        first = $sformatf(
            "%s to %08x in cycle %0d",
            aw_new_back_to_back[index] ? "a new AW back to back after a handshake" : "AWVALID rose",
            aw_new_addresses[index],
            aw_new_cycles[index]
        );
      end
      count++;
    end
  end
  return count;
endfunction

// The escalation flag is the cycle before the reset request rises
function automatic longint unsigned reset_request_flag();
  return (reset_request_cycle == 0) ? 0 : reset_request_cycle - 1;
endfunction

// Write side after an escalation: every AW has its last W beat and its B, and memory is idle
task automatic check_write_side(input string what);
  srr_tb_top.u_tests.check(aw_handshakes == wlast_handshakes && aw_handshakes == b_handshakes,
                           $sformatf(
                           "%s: %0d AW, %0d last W and %0d B handshakes",
                           what,
                           aw_handshakes,
                           wlast_handshakes,
                           b_handshakes
                           ));
  srr_tb_top.u_tests.check(srr_tb_top.u_mem.write_side_idle(), {what, ": memory write side not idle"
                           });
endtask

// No memory write for a while, and the reset request and irq_o hold
task automatic check_writes_stopped(input string what);
  longint unsigned beats;
  beats = srr_tb_top.u_mem.write_beats;
  srr_tb_top.wait_cycles(500);
  srr_tb_top.u_tests.check(srr_tb_top.u_mem.write_beats == beats, {
                           what, ": memory written after the escalation"});
  srr_tb_top.u_tests.check(srr_tb_top.reset_request && srr_tb_top.irq, {
                           what, ": reset request or irq dropped"});
endtask

// Reset the escalated block; the reset ends the request
task automatic reset_after_escalation(input string what);
  srr_tb_top.reset();
  srr_tb_top.u_tests.check(!srr_tb_top.reset_request && !srr_tb_top.irq, {
                           what, ": request held through reset"});
endtask

// After an escalation: writes already presented complete, nothing new, both cores halted
task automatic check_contained(input string what, input longint unsigned flag);
  int unsigned late;
  string first;
  srr_tb_top.wait_cycles(2000);
  late = writes_after(flag, first);
  srr_tb_top.u_tests.note($sformatf("%s: escalation flag in cycle %0d", what, flag));
  srr_tb_top.u_tests.check(late == 0, $sformatf(
                           "%s: %0d AWs presented after the escalation flag in cycle %0d, first: %s",
                           what,
                           late,
                           flag,
                           first
                           ));
  check_write_side(what);
  srr_tb_top.u_tests.check(srr_tb_top.core_halted == 2'b11, $sformatf(
                           "%s: cores halted %b after the escalation", what, srr_tb_top.core_halted
                           ));
  check_writes_stopped(what);
endtask

// Test selection
function automatic bit has_test(input string name);
  case (name)
    "landing_rollback", "parity_stuck", "device_behind_store", "drain_behind_store": return 1'b1;
    "lockstep_beat_hold", "lockstep_oversize_store", "split_oversize_store": return 1'b1;
    "vp_error", "restore_restart", "full_journal_error", "vp_register_write", "containment",
          "csr_window", "retry_limit", "split_rollback_drain", "lockstep_load_address", "commit_mismatch",
          "device_order", "device_before_issue", "device_read_outstanding",
          "device_after_response", "device_after_commit", "device_forced_vp",
          "device_second_store", "drain_switch_error", "drain_device_pending",
          "reset_first_cycle", "containment_ecc", "tag_repair_top", "tag_open_vp",
          "tag_open_land", "system_abort_escalate",
          "close_window_error", "close_window_lockstep", "close_window_load_lockstep",
          "close_window_load_split", "parity_drain_wait", "tag_repair_fail", "tag_rewrite_close",
          "commit_valid_mismatch", "abort_stagger_parity", "abort_log_first":
    return 1'b1;
    "err_count_split", "err_count_lockstep", "err_count_held", "err_count_drain_flag": return 1'b1;
    "drain_owed_lockstep_to_split", "drain_owed_split_to_lockstep": return 1'b1;
    "config_mode_resume", "config_mode_start", "config_interval", "config_retry_limit": return 1'b1;
    "region_resume", "region_replay", "idle_requests", "resume_load", "start_load",
          "selftest_timing":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction
