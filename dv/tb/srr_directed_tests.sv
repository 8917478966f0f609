// Directed recovery, device and reset tests

// Records and answers are sampled whole, and each check reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module srr_directed_tests;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;
  import srr_tb_pkg::*;

  localparam int unsigned RecoveryBudget = 48;

  // Escalation of an error flagged in every cycle, cycles past RETRY_LIMIT after the first flag
  // at most (Retry limit section)
  localparam int unsigned HeldErrorSlackSplit = 3;
  localparam int unsigned HeldErrorSlackLockstep = 5;

  localparam int unsigned WaitLimit = 200000;
  localparam logic [6:0] LoadOpcode = 7'b0000011;
  localparam logic [31:0] RetryLimitCause = 32'(ERR_RETRY_LIMIT);
  localparam logic [31:0] SystemWindowCause = 32'(ERR_SYSTEM_WINDOW);
  localparam logic [31:0] AxiMismatchCause = 32'(ERR_AXI_MISMATCH);
  localparam logic [31:0] ParityCause = 32'(ERR_PARITY);
  localparam logic [31:0] CommitMismatchCause = 32'(ERR_COMMIT_MISMATCH);
  localparam int unsigned DeviceSteps = 12;
  localparam logic [11:0] RollbackCommit = 12'(RegCntRollback0 + 4 * 1);
  localparam logic [11:0] RollbackParity = 12'(RegCntRollback0 + 4 * 3);
  localparam logic [11:0] RollbackAxi = 12'(RegCntRollback0 + 4 * 2);
  localparam logic [11:0] RollbackTag = 12'(RegCntRollback0 + 4 * 7);
  localparam int unsigned TagBits = TagInfoWidth + TagCheckWidth;
  localparam logic [31:0] JournalSingleCause = 32'(ERR_JOURNAL_SINGLE);
  localparam logic [31:0] JournalDoubleCause = 32'(ERR_JOURNAL_DOUBLE);
  localparam logic [31:0] TagParityCause = 32'(ERR_TAG_PARITY);
  localparam logic [6:0] SystemOpcode = 7'b1110011;

  // Entry states of the reference model's journal, in the order of its enumeration
  localparam int EntryOpen = 0;
  localparam int EntryValidated = 1;
  localparam int EntryIssued = 2;

  // Journal SRAM word flips (data 39:8, check bits 7:0), and entries the drain may read ahead
  localparam logic [JournalRamWidth-1:0] DataSingleFlip = JournalRamWidth'(40'h00_0010_0000);
  localparam logic [JournalRamWidth-1:0] DataDoubleFlip = JournalRamWidth'(40'h00_0400_1000);
  localparam int unsigned DrainLookahead = 12;

  typedef struct {
    longint unsigned cycle;
    logic [4:0]      rd;
    logic [31:0]     value;
    logic [31:0]     next_pc;
  } record_t;

  // Error flags waiting for the restart of the last core of their context
  longint unsigned flag_queue[NumContexts][$];
  int unsigned recoveries;
  int unsigned worst_recovery;
  longint unsigned last_flag[NumContexts];
  longint unsigned last_restart[NumCores];
  int unsigned restarts[NumCores];
  int unsigned abort_rises[NumCores];
  int unsigned beats_seen[NumCores];
  int unsigned restore_restarts[NumCores];
  longint unsigned beat_zero_cycles[NumCores][$];
  longint unsigned first_abort_cycle[NumCores];
  longint unsigned first_halted_cycle[NumCores];

  // Last restore seen on each restore port
  logic [31:0] restore_words[NumCores][CheckpointWords];
  logic [31:0] finished_words[NumCores][CheckpointWords];
  logic [31:0] finished_pc[NumCores];
  int unsigned finished_restores[NumCores];

  // Memory port bookkeeping
  int unsigned writes_outstanding;
  bit device_write_outstanding;
  bit order_check;
  bit order_check_lockstep_reads;
  int unsigned order_errors;
  int unsigned device_aw_count;
  int unsigned device_ar_count;
  longint unsigned device_ar_cycle;
  longint unsigned device_r_cycle;
  bit containment_armed;
  longint unsigned containment_flag;
  int unsigned late_aw;
  string late_aw_message;
  longint unsigned aw_new_cycles[$];
  logic [31:0] aw_new_addresses[$];
  bit aw_new_back_to_back[$];
  longint unsigned reset_request_cycle;
  bit forbidden_armed;
  bit forbidden_words[logic [31:0]];
  int unsigned forbidden_writes;
  longint unsigned aw_window_handshakes[NumCores];
  bit load_watch_armed;
  int load_watch_core;
  logic [31:0] load_watch_address;
  int unsigned load_watch_count;
  longint unsigned aw_handshakes;
  longint unsigned wlast_handshakes;
  longint unsigned b_handshakes;
  logic mem_aw_valid_q;
  logic mem_aw_handshake_q;

  // Epoch events
  longint unsigned vp_cycles[NumContexts][$];
  longint unsigned discard_cycles[NumContexts][$];
  logic [31:0] vp_restart_pc[NumContexts][$];

  // Commit tracking of one core for the VP-cycle register write
  bit track_enable;
  int track_core;
  int unsigned track_bound;
  bit track_ignore;
  record_t track_records[$];
  bit track_event;
  bit track_has_commit;
  bit track_dirty;
  record_t track_commit;

  // Lockstep request compare of the bench, for the cycle of an AXI mismatch
  srr_axi_req_t core0_req_history[StaggerCycles];
  longint unsigned ar_mismatch_cycle;
  bit ar_mismatch_armed;

  // Commit of a device load on the monitored core
  longint unsigned device_load_commit_cycle;
  longint unsigned device_load_r_cycle;

  // Restore port of the previous cycle, and the buffer of the device program
  logic [NumCores-1:0] abort_q;
  logic [31:0] steps_buffer;

  // Store whose memory write is watched until its B
  bit store_watch_armed;
  logic [31:0] store_watch_word;
  longint unsigned store_watch_aw;
  longint unsigned store_watch_b_cycle;

  // Device loads of one core right behind a store
  bit behind_armed;
  int behind_core;
  bit behind_waiting;
  bit behind_ar_q;
  logic [31:0] behind_store_word;
  int unsigned behind_loads;
  int unsigned behind_early;

  // Closing epochs of one context and whether their stores were still landing at the VP
  longint unsigned landing_open[$];
  int unsigned landing_vps;
  bit landing_seen[$];
  logic [31:0] landing_words[$];
  bit landing_force_stop;

  initial begin
    abort_q = '0;
    landing_force_stop = 1'b1;
    disarm_checks();
  end

  function automatic int context_of(input int core);
    return (srr_tb_top.mode == MODE_SPLIT) ? core : 0;
  endfunction

  function automatic int last_core(input int ctx);
    return (srr_tb_top.mode == MODE_SPLIT) ? ctx : 1;
  endfunction

  // Cycles from a parity input to its flag: the record of its cycle reaches the aligned stream
  function automatic int unsigned parity_delay(input int core);
    return (srr_tb_top.mode == MODE_LOCKSTEP && core == 0) ? 1 + StaggerCycles : 1;
  endfunction

  function automatic bit is_device_addr(input logic [31:0] addr);
    return (addr & ~(DeviceSize - 1)) == DeviceBase;
  endfunction

  function automatic int window_of(input logic [31:0] addr);
    return (addr >= ProgramBase1 && addr < ProgramBase1 + ProgramWindowSize) ? 1 : 0;
  endfunction

  function automatic void clear_monitor();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      flag_queue[ctx].delete();
      vp_cycles[ctx].delete();
      discard_cycles[ctx].delete();
      vp_restart_pc[ctx].delete();
      last_flag[ctx] = 0;
    end
    for (int core = 0; core < NumCores; core++) begin
      last_restart[core] = 0;
      restarts[core] = 0;
      abort_rises[core] = 0;
      beats_seen[core] = 0;
      restore_restarts[core] = 0;
      beat_zero_cycles[core].delete();
      first_abort_cycle[core]  = 0;
      first_halted_cycle[core] = 0;
      finished_restores[core]  = 0;
    end
    recoveries = 0;
    worst_recovery = 0;
    order_errors = 0;
    device_aw_count = 0;
    device_ar_count = 0;
    device_ar_cycle = 0;
    device_r_cycle = 0;
    containment_flag = 0;
    late_aw = 0;
    late_aw_message = "";
    aw_new_cycles.delete();
    aw_new_addresses.delete();
    aw_new_back_to_back.delete();
    reset_request_cycle = 0;
    forbidden_armed = 1'b0;
    forbidden_words.delete();
    forbidden_writes = 0;
    aw_window_handshakes = '{default: 0};
    load_watch_armed = 1'b0;
    load_watch_count = 0;
    aw_handshakes = 0;
    wlast_handshakes = 0;
    b_handshakes = 0;
    track_records.delete();
    track_event = 1'b0;
    track_ignore = 1'b0;
    ar_mismatch_cycle = 0;
    device_load_commit_cycle = 0;
    device_load_r_cycle = 0;
    store_watch_armed = 1'b0;
    store_watch_aw = 0;
    store_watch_b_cycle = 0;
    behind_armed = 1'b0;
    behind_waiting = 1'b0;
    behind_ar_q = 1'b0;
    behind_loads = 0;
    behind_early = 0;
    landing_open.delete();
    landing_vps = 0;
    landing_seen.delete();
    landing_words.delete();
    owed_clear();
  endfunction

  // Turn the optional checks off and clear the monitors
  function automatic void disarm_checks();
    order_check = 1'b0;
    order_check_lockstep_reads = 1'b0;
    containment_armed = 1'b0;
    track_enable = 1'b0;
    ar_mismatch_armed = 1'b0;
    steps_buffer = '0;
    owed_ids_from_pc(1'b0);
    clear_monitor();
  endfunction

  // Start a case: monitors cleared, checks off
  task automatic begin_case(input string what);
    disarm_checks();
    srr_tb_top.u_tests.note(what);
  endtask

  // Every flag has been followed by a restart within the budget, or by an escalation
  task automatic end_case(input string what, input int unsigned expected_recoveries);
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      srr_tb_top.u_tests.check(
          flag_queue[ctx].size() == 0 || srr_tb_top.reset_request, $sformatf(
          "%s: context %0d has %0d error flags with no restart", what, ctx, flag_queue[ctx].size()
          ));
    end
    srr_tb_top.u_tests.check(
        recoveries >= expected_recoveries, $sformatf(
        "%s: %0d recoveries measured, expected %0d", what, recoveries, expected_recoveries));
    srr_tb_top.u_tests.check(order_errors == 0, $sformatf(
                             "%s: %0d device ordering errors", what, order_errors));
    srr_tb_top.u_tests.note($sformatf(
                            "%s: %0d recoveries, worst %0d cycles from the latest error flag to the last restart",
                            what,
                            recoveries,
                            worst_recovery
                            ));
  endtask

  // Add an error flag found by a test (an AXI mismatch, for example)
  function automatic void add_flag(input int ctx, input longint unsigned flag_cycle);
    flag_queue[ctx].push_back(flag_cycle);
  endfunction

  // Recovery, restore and memory-port monitors, sampled at the rising edge like the model
  always @(posedge srr_tb_top.clk) begin
    longint unsigned now;
    now = srr_tb_top.cycle;
    if (!srr_tb_top.rst_n) begin
      writes_outstanding = 0;
      device_write_outstanding = 1'b0;
      mem_aw_valid_q = 1'b0;
      mem_aw_handshake_q = 1'b0;
      abort_q = '0;
      reset_request_cycle = 0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        flag_queue[ctx].delete();
      end
    end else begin
      srr_axi_req_t mem_req;
      srr_axi_rsp_t mem_rsp;
      bit aw_presented;
      mem_req = srr_tb_top.mem_axi_req;
      mem_rsp = srr_tb_top.mem_axi_rsp;

      // Error flags of parity inputs
      for (int core = 0; core < NumCores; core++) begin
        if (srr_tb_top.dut_core_parity_error[core] && !srr_tb_top.reset_request) begin
          longint unsigned flag_cycle;
          flag_cycle = now + 64'(parity_delay(core));
          flag_queue[context_of(core)].push_back(flag_cycle);
          if (containment_armed && containment_flag == 0) begin
            containment_flag = flag_cycle;
          end
        end
      end

      // Restore port: aborts, beats and restarts
      for (int core = 0; core < NumCores; core++) begin
        srr_restore_t restore;
        restore = srr_tb_top.dut_core_restore[core];
        if (restore.abort && !abort_q[core]) begin
          abort_rises[core]++;
          if (first_abort_cycle[core] == 0) begin
            first_abort_cycle[core] = now;
          end
        end
        if (first_abort_cycle[core] != 0 && first_halted_cycle[core] == 0 &&
            srr_tb_top.dut_core_halted[core]) begin
          first_halted_cycle[core] = now;
        end
        abort_q[core] = restore.abort;
        if (restore.beat_valid) begin
          if (restore.beat_index_a == 0 && beats_seen[core] != 0) begin
            restore_restarts[core]++;
          end
          if (restore.beat_index_a == 0) begin
            beat_zero_cycles[core].push_back(now);
          end
          beats_seen[core]++;
          restore_words[core][restore.beat_index_a] = restore.beat_value_a;
          restore_words[core][restore.beat_index_b] = restore.beat_value_b;
        end
        if (restore.restart) begin
          restarts[core]++;
          last_restart[core] = now;
          if (beats_seen[core] != 0) begin
            finished_words[core] = restore_words[core];
            finished_pc[core] = restore.restart_pc;
            finished_restores[core]++;
          end
          beats_seen[core] = 0;
          if (track_enable && core == track_core) begin
            track_ignore = 1'b0;
            track_records.delete();
          end
        end
      end

      // Writes and B responses of both core ports
      owed_sample(now);

      // Recovery time from the latest flag to the restart of the last core of the context
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        int core;
        core = last_core(ctx);
        if (srr_tb_top.mode == MODE_LOCKSTEP && ctx == 1) begin
          continue;
        end
        if (srr_tb_top.dut_core_restore[core].restart && flag_queue[ctx].size() != 0) begin
          longint unsigned latest;
          bit found;
          found  = 1'b0;
          latest = 0;
          for (int index = flag_queue[ctx].size() - 1; index >= 0; index--) begin
            if (flag_queue[ctx][index] <= now) begin
              if (flag_queue[ctx][index] > latest) begin
                latest = flag_queue[ctx][index];
              end
              found = 1'b1;
              flag_queue[ctx].delete(index);
            end
          end
          if (found) begin
            int unsigned cycles;
            cycles = int'(now - latest);
            recoveries++;
            last_flag[ctx] = latest;
            if (cycles > worst_recovery) begin
              worst_recovery = cycles;
            end
            $display("[%0d] recovery of context %0d: %0d cycles from the flag in cycle %0d", now,
                     ctx, cycles, latest);
            if (cycles > RecoveryBudget) begin
              srr_tb_top.error(
                  $sformatf(
                  "context %0d restarted %0d cycles after its latest error flag", ctx, cycles));
            end
          end
        end
      end
      if (srr_tb_top.reset_request) begin
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          flag_queue[ctx].delete();
        end
      end

      // Epoch events and the restart PC that each VP creates
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (srr_tb_top.validate[ctx]) begin
          vp_cycles[ctx].push_back(now);
        end
        if (srr_tb_top.discard[ctx]) begin
          discard_cycles[ctx].push_back(now);
        end
      end

      // Commit records of the tracked core and the VP-cycle commit
      if (track_enable) begin
        srr_commit_t record;
        int ctx;
        record = srr_tb_top.dut_core_commit[track_core];
        ctx = context_of(track_core);
        if (record.valid && !track_ignore) begin
          track_records.push_back('{cycle: now, rd: record.rd, value: record.rd_value,
                                  next_pc: record.next_pc});
        end
        if (srr_tb_top.discard[ctx]) begin
          track_records.delete();
        end else if (srr_tb_top.validate[ctx]) begin
          int closing;
          closing = 0;
          while (closing < track_records.size() &&
                 track_records[closing].cycle + 64'(track_bound) <= now) begin
            closing++;
          end
          track_has_commit = 1'b0;
          track_dirty = 1'b0;
          if (closing > 0 && track_records[closing-1].cycle + 64'(track_bound) == now) begin
            track_has_commit = 1'b1;
            track_commit = track_records[closing-1];
            for (int index = 0; index < closing - 1; index++) begin
              if (track_records[index].rd == track_commit.rd) begin
                track_dirty = 1'b1;
              end
            end
          end
          if (closing > 0) begin
            vp_restart_pc[ctx].push_back(track_records[closing-1].next_pc);
          end else begin
            vp_restart_pc[ctx].push_back('0);
          end
          for (int index = 0; index < closing; index++) begin
            void'(track_records.pop_front());
          end
          track_event = 1'b1;
        end
      end

      // Lockstep: core 1's read address against core 0's two cycles earlier
      if (ar_mismatch_armed && srr_tb_top.mode == MODE_LOCKSTEP) begin
        srr_axi_req_t early;
        srr_axi_req_t late;
        early = core0_req_history[StaggerCycles-1];
        late  = srr_tb_top.dut_core_axi_req[1];
        if (ar_mismatch_cycle == 0 && (late.ar_valid != early.ar_valid ||
                                       (late.ar_valid && late.ar.addr != early.ar.addr))) begin
          ar_mismatch_cycle = now;
          add_flag(0, now);
        end
      end
      for (int index = StaggerCycles - 1; index > 0; index--) begin
        core0_req_history[index] = core0_req_history[index-1];
      end
      core0_req_history[0] = srr_tb_top.dut_core_axi_req[0];

      // Memory port: device write order and containment
      aw_presented = mem_req.aw_valid && !(mem_aw_valid_q && !mem_aw_handshake_q);
      if (aw_presented) begin
        if (order_check && mem_req.aw.cache == AxiCacheDevice && writes_outstanding != 0) begin
          order_errors++;
          srr_tb_top.error($sformatf(
                           "device write to %08x presented with %0d writes outstanding",
                           mem_req.aw.addr,
                           writes_outstanding
                           ));
        end
        if (order_check && device_write_outstanding) begin
          order_errors++;
          srr_tb_top.error(
              $sformatf("write to %08x presented before the B of a device write", mem_req.aw.addr));
        end
        if (containment_flag != 0 && now > containment_flag) begin
          string message;
          message = $sformatf(
              "%s to %08x in cycle %0d, after the error flag in cycle %0d",
              mem_aw_valid_q ? "a new AW back to back after a handshake" : "AWVALID rose",
              mem_req.aw.addr,
              now,
              containment_flag
          );
          if (late_aw == 0) begin
            late_aw_message = message;
          end
          late_aw++;
          $display("[%0d] %s", now, message);
        end

        // No beat of an entry at or behind an uncorrectable one may go out
        if (forbidden_armed) begin
          for (int beat = 0; beat <= int'(mem_req.aw.len); beat++) begin
            logic [31:0] word;
            word = {mem_req.aw.addr[31:2], 2'b00} + 32'(4 * beat);
            if (forbidden_words.exists(word)) begin
              forbidden_writes++;
              srr_tb_top.error(
                  $sformatf(
                  "write to %08x presented in cycle %0d, at or behind the upset entry", word, now));
            end
          end
        end
      end

      // Every newly presented AW, and the first cycle of the reset request
      if (aw_presented) begin
        aw_new_cycles.push_back(now);
        aw_new_addresses.push_back(mem_req.aw.addr);
        aw_new_back_to_back.push_back(mem_aw_valid_q);
      end
      if (srr_tb_top.reset_request && reset_request_cycle == 0) begin
        reset_request_cycle = now;
      end
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        aw_window_handshakes[window_of(mem_req.aw.addr)]++;
      end

      // Loads of a watched word on the port that serves its context
      if (load_watch_armed && srr_tb_top.dut_core_axi_req[load_watch_core].ar_valid &&
          srr_tb_top.dut_core_axi_rsp[load_watch_core].ar_ready &&
          {srr_tb_top.dut_core_axi_req[load_watch_core].ar.addr[31:2], 2'b00} ==
          load_watch_address) begin
        load_watch_count++;
      end
      if (mem_req.ar_valid && mem_rsp.ar_ready && mem_req.ar.cache == AxiCacheDevice) begin
        device_ar_count++;
        device_ar_cycle = now;
        if (order_check && order_check_lockstep_reads && writes_outstanding != 0) begin
          order_errors++;
          srr_tb_top.error($sformatf(
                           "device read of %08x issued with %0d writes outstanding",
                           mem_req.ar.addr,
                           writes_outstanding
                           ));
        end
      end
      if (mem_rsp.r_valid && mem_req.r_ready && device_ar_cycle != 0 &&
          device_r_cycle < device_ar_cycle) begin
        device_r_cycle = now;
      end
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        aw_handshakes++;
        writes_outstanding++;
        if (mem_req.aw.cache == AxiCacheDevice) begin
          device_write_outstanding = 1'b1;
          device_aw_count++;
        end
      end
      if (mem_req.w_valid && mem_rsp.w_ready && mem_req.w.last) begin
        wlast_handshakes++;
      end
      if (mem_rsp.b_valid && mem_req.b_ready) begin
        b_handshakes++;
        if (writes_outstanding != 0) begin
          writes_outstanding--;
        end
        if (writes_outstanding == 0) begin
          device_write_outstanding = 1'b0;
        end
      end
      mem_aw_valid_q = mem_req.aw_valid;
      mem_aw_handshake_q = mem_req.aw_valid && mem_rsp.aw_ready;

      // Memory write that carries the watched store, then its B; B responses come in AW order
      if (store_watch_armed) begin
        if (store_watch_aw == 0 && mem_req.aw_valid && mem_rsp.aw_ready &&
            store_watch_word - {mem_req.aw.addr[31:2], 2'b00} < 4 * (32'(mem_req.aw.len) + 1)) begin
          store_watch_aw = aw_handshakes;
        end
        if (store_watch_aw != 0 && store_watch_b_cycle == 0 && b_handshakes >= store_watch_aw) begin
          store_watch_b_cycle = now;
        end
      end

      // Device load behind a store: watch that store, then meet the device read on memory
      if (behind_armed) begin
        srr_axi_req_t request;
        srr_axi_rsp_t response;
        request  = srr_tb_top.dut_core_axi_req[behind_core];
        response = srr_tb_top.dut_core_axi_rsp[behind_core];
        if (behind_waiting && mem_req.ar_valid && mem_rsp.ar_ready && is_device_addr(
                mem_req.ar.addr
            )) begin
          behind_loads++;
          if (store_watch_b_cycle == 0 || store_watch_b_cycle >= now) begin
            behind_early++;
            srr_tb_top.error($sformatf(
                             "device read of %08x in cycle %0d, B of the store to %08x %s",
                             mem_req.ar.addr,
                             now,
                             store_watch_word,
                             store_watch_b_cycle == 0 ? "not seen" : $sformatf(
                                 "in cycle %0d", store_watch_b_cycle
                             )
                             ));
          end else begin
            $display("[%0d] device read of %08x, %0d cycles after the B of the store to %08x", now,
                     mem_req.ar.addr, now - store_watch_b_cycle, store_watch_word);
          end
          behind_waiting = 1'b0;
          store_watch_armed = 1'b0;
        end
        if (!behind_waiting && request.ar_valid && !behind_ar_q && is_device_addr(
                request.ar.addr
            )) begin
          behind_waiting = 1'b1;
          store_watch_word = behind_store_word;
          store_watch_aw = 0;
          store_watch_b_cycle = 0;
          store_watch_armed = 1'b1;
        end
        if (request.aw_valid && response.aw_ready) begin
          behind_store_word = {request.aw.addr[31:2], 2'b00};
        end
        behind_ar_q = request.ar_valid && !response.ar_ready;
      end

      // A FIFO push lands after the memory store before it and before the one after it
      if (steps_buffer != 0 && srr_tb_top.device_valid && srr_tb_top.device_write &&
          srr_tb_top.device_offset == PeriphFifo) begin
        logic [31:0] data;
        logic [31:0] step_base;
        logic [31:0] first;
        data = srr_tb_top.device_wdata;
        first = (data >= 100) ? data - 100 : data;
        step_base = steps_buffer + 16 * (32'(DeviceSteps) - first);
        if (srr_tb_top.u_mem.read_word(
                step_base
            ) != first || srr_tb_top.u_mem.read_word(
                step_base + 4
            ) != 0) begin
          order_errors++;
          srr_tb_top.error($sformatf(
                           "FIFO push of %0d meets memory words %0d and %0d around it",
                           data,
                           srr_tb_top.u_mem.read_word(
                               step_base
                           ),
                           srr_tb_top.u_mem.read_word(
                               step_base + 4
                           )
                           ));
        end
      end
    end
  end

  `include "srr_directed_common.svh"
  `include "srr_directed_recovery.svh"
  `include "srr_directed_retry.svh"
  `include "srr_directed_device.svh"
  `include "srr_directed_upsets.svh"
  `include "srr_directed_review.svh"
  `include "srr_directed_discard.svh"
  `include "srr_directed_ports.svh"
  `include "srr_directed_counters.svh"
  `include "srr_directed_owed.svh"
  `include "srr_directed_config.svh"
  `include "srr_directed_region.svh"

  // Start each test in a fork of its own, so that Verilator builds it as a coroutine of its own
  task automatic run(input string name);
    case (name)
      "landing_rollback":
      fork
        test_landing_rollback();
      join
      "parity_stuck":
      fork
        test_parity_stuck();
      join
      "device_behind_store":
      fork
        test_device_behind_store();
      join
      "drain_behind_store":
      fork
        test_drain_behind_store();
      join
      "vp_error":
      fork
        test_vp_error();
      join
      "restore_restart":
      fork
        test_restore_restart();
      join
      "full_journal_error":
      fork
        test_full_journal_error();
      join
      "vp_register_write":
      fork
        test_vp_register_write();
      join
      "containment":
      fork
        test_containment();
      join
      "csr_window":
      fork
        test_csr_window();
      join
      "retry_limit":
      fork
        test_retry_limit();
      join
      "split_rollback_drain":
      fork
        test_split_rollback_drain();
      join
      "lockstep_load_address":
      fork
        test_lockstep_load_address();
      join
      "commit_mismatch":
      fork
        test_commit_mismatch();
      join
      "device_order":
      fork
        test_device_step(STEP_NONE);
      join
      "device_before_issue":
      fork
        test_device_step(STEP_BEFORE_ISSUE);
      join
      "device_read_outstanding":
      fork
        test_device_step(STEP_READ_OUTSTANDING);
      join
      "device_after_response":
      fork
        test_device_step(STEP_AFTER_RESPONSE);
      join
      "device_after_commit":
      fork
        test_device_step(STEP_AFTER_COMMIT);
      join
      "device_forced_vp":
      fork
        test_device_step(STEP_FORCED_VP);
      join
      "device_second_store":
      fork
        test_device_step(STEP_SECOND_STORE);
      join
      "drain_switch_error":
      fork
        test_drain_switch_error();
      join
      "drain_device_pending":
      fork
        test_drain_device_pending();
      join
      "reset_first_cycle":
      fork
        test_reset_first_cycle();
      join
      "containment_ecc":
      fork
        test_containment_ecc();
      join
      "tag_repair_top":
      fork
        test_tag_repair_top();
      join
      "tag_open_vp":
      fork
        test_tag_open_vp();
      join
      "tag_open_land":
      fork
        test_tag_open_land();
      join
      "system_abort_escalate":
      fork
        test_system_abort_escalate();
      join
      "close_window_error":
      fork
        test_close_window_error();
      join
      "close_window_lockstep":
      fork
        test_close_window_lockstep();
      join
      "close_window_load_lockstep":
      fork
        test_close_window_load(MODE_LOCKSTEP);
      join
      "close_window_load_split":
      fork
        test_close_window_load(MODE_SPLIT);
      join
      "parity_drain_wait":
      fork
        test_parity_drain_wait();
      join
      "tag_repair_fail":
      fork
        test_tag_repair_fail();
      join
      "tag_rewrite_close":
      fork
        test_tag_rewrite_close();
      join
      "commit_valid_mismatch":
      fork
        test_commit_valid_mismatch();
      join
      "abort_stagger_parity":
      fork
        test_abort_stagger_parity();
      join
      "abort_log_first":
      fork
        test_abort_log_first();
      join
      "lockstep_beat_hold":
      fork
        test_lockstep_beat_hold();
      join
      "lockstep_oversize_store":
      fork
        test_oversize_store(MODE_LOCKSTEP);
      join
      "split_oversize_store":
      fork
        test_oversize_store(MODE_SPLIT);
      join
      "err_count_split":
      fork
        test_err_count_split();
      join
      "err_count_lockstep":
      fork
        test_err_count_lockstep();
      join
      "err_count_held":
      fork
        test_err_count_held();
      join
      "err_count_drain_flag":
      fork
        test_err_count_drain_flag();
      join
      "drain_owed_lockstep_to_split":
      fork
        test_drain_owed(MODE_LOCKSTEP);
      join
      "drain_owed_split_to_lockstep":
      fork
        test_drain_owed(MODE_SPLIT);
      join
      "config_mode_resume":
      fork
        test_config_mode_resume();
      join
      "config_mode_start":
      fork
        test_config_mode_start();
      join
      "config_interval":
      fork
        test_config_interval();
      join
      "config_retry_limit":
      fork
        test_config_retry_limit();
      join
      "region_resume":
      fork
        test_region_resume();
      join
      "region_replay":
      fork
        test_region_replay();
      join
      "idle_requests":
      fork
        test_idle_requests();
      join
      "resume_load":
      fork
        test_resume_load();
      join
      "start_load":
      fork
        test_start_load();
      join
      "selftest_timing":
      fork
        test_selftest_timing();
      join
      default: srr_tb_top.error($sformatf("unknown directed test %s", name));
    endcase
    srr_tb_top.u_model.report();
  endtask

endmodule
/* verilator lint_on UNUSEDSIGNAL */
