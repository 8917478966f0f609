// Directed recovery, device and reset tests

// Records and answers are sampled whole, and each check reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module srr_directed_tests;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;
  import srr_tb_pkg::*;

  localparam int unsigned RecoveryBudget = 48;
  localparam int unsigned WaitLimit = 200000;
  localparam logic [6:0] LoadOpcode = 7'b0000011;
  localparam logic [31:0] RetryLimitCause = 32'(ERR_RETRY_LIMIT);
  localparam logic [31:0] SystemWindowCause = 32'(ERR_SYSTEM_WINDOW);
  localparam logic [31:0] AxiMismatchCause = 32'(ERR_AXI_MISMATCH);
  localparam logic [31:0] ParityCause = 32'(ERR_PARITY);
  localparam int unsigned DeviceSteps = 12;
  localparam logic [11:0] RollbackParity = 12'(RegCntRollback0 + 4 * 3);
  localparam logic [11:0] RollbackAxi = 12'(RegCntRollback0 + 4 * 2);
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

  initial begin
    abort_q = '0;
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
      finished_restores[core] = 0;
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
  endfunction

  // Turn the optional checks off and clear the monitors
  function automatic void disarm_checks();
    order_check = 1'b0;
    order_check_lockstep_reads = 1'b0;
    containment_armed = 1'b0;
    track_enable = 1'b0;
    ar_mismatch_armed = 1'b0;
    steps_buffer = '0;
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
        end
        abort_q[core] = restore.abort;
        if (restore.beat_valid) begin
          if (restore.beat_index_a == 0 && beats_seen[core] != 0) begin
            restore_restarts[core]++;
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
          "%s: flag in cycle %0d, VP of the reference run in %0d", what, flag_cycle, start + target
          ));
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
      srr_tb_top.u_tests.check(last_flag[0] == second_flag, $sformatf(
                               "%s: recovery measured from cycle %0d, second flag in %0d",
                               what,
                               last_flag[0],
                               second_flag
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
        if (srr_tb_top.dut_core_axi_req[0].aw_valid && !srr_tb_top.dut_core_axi_rsp[0].aw_ready)
            begin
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
      srr_tb_top.u_tests.check(restarts[last_core(0)] == 2, {
                               what, ": no restart with memory stalled"});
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
      what =
          $sformatf("vp_register_write: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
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
                                   "%s: no restore after the error in cycle %0d", what, flag_cycle
                                   ));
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
          srr_tb_top.u_tests.check(escalated, {
                                   what, ": no escalation for an error inside the window"});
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
        srr_tb_top.u_tests.check(restarted, $sformatf(
                                 "%s: no restart after error %0d", what, attempt));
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

  // Device protocol: the steps at which a rollback is injected
  typedef enum int {
    STEP_NONE,
    STEP_BEFORE_ISSUE,
    STEP_READ_OUTSTANDING,
    STEP_AFTER_RESPONSE,
    STEP_AFTER_COMMIT,
    STEP_FORCED_VP,
    STEP_SECOND_STORE
  } device_step_e;

  function automatic string step_name(input device_step_e step);
    case (step)
      STEP_BEFORE_ISSUE: return "before the read issues";
      STEP_READ_OUTSTANDING: return "with the read outstanding, slower than the restart";
      STEP_AFTER_RESPONSE: return "after the response, before the commit";
      STEP_AFTER_COMMIT: return "after the commit, before the VP";
      STEP_FORCED_VP: return "after the commit, with a forced VP between issue and commit";
      STEP_SECOND_STORE: return "while the second device store is held";
      default: return "with no error";
    endcase
  endfunction

  // Wait for the chosen step of the third device load of core c and inject there
  task automatic inject_at_step(input device_step_e step, input int core, input string what,
                                output int unsigned injected);
    int unsigned waited;
    longint unsigned flag_cycle;
    longint unsigned issue_cycle;
    int unsigned vps_at_issue;
    srr_axi_req_t request;
    srr_axi_rsp_t response;
    bit ar_pending;
    injected = 0;
    waited = 0;
    ar_pending = 1'b0;
    while (waited < WaitLimit) begin
      @(negedge srr_tb_top.clk);
      #1ns;
      waited++;
      request  = srr_tb_top.dut_core_axi_req[core];
      response = srr_tb_top.dut_core_axi_rsp[core];
      case (step)
        STEP_BEFORE_ISSUE: begin
          // The third device load is at the port and its read has not issued
          if (request.ar_valid && is_device_addr(request.ar.addr) && device_ar_count == 2) begin
            parity_now(core, flag_cycle);
            injected = 1;
            repeat (1 + parity_delay(core)) @(negedge srr_tb_top.clk);
            srr_tb_top.u_tests.check(device_ar_count == 2, {
                                     what, ": the device read issued before the flag"});
            return;
          end
        end
        STEP_SECOND_STORE: begin
          // The second push of the third step is at the port
          if (request.aw_valid && is_device_addr(
                  request.aw.addr
              ) && request.w.data == 32'(DeviceSteps - 2 + 100)) begin
            parity_now(core, flag_cycle);
            injected = 1;
            return;
          end
        end
        default: begin
          // Steps of the device read on the memory port
          if (device_ar_count == 3 && !ar_pending) begin
            ar_pending   = 1'b1;
            issue_cycle  = device_ar_cycle;
            vps_at_issue = vp_cycles[context_of(core)].size();
            if (step == STEP_READ_OUTSTANDING) begin
              parity_now(core, flag_cycle);
              srr_tb_top.u_tests.check(device_r_cycle < issue_cycle, {
                                       what, ": the device answered too early"});
              injected = 1;
              return;
            end
            if (step == STEP_FORCED_VP) begin
              srr_tb_top.reg_write(RegCommand, CommandForceVp);
            end
          end
          if (ar_pending && step == STEP_AFTER_RESPONSE && device_r_cycle > issue_cycle) begin
            parity_now(core, flag_cycle);
            injected = 1;
            return;
          end
          if (ar_pending && (step == STEP_AFTER_COMMIT || step == STEP_FORCED_VP) &&
              srr_tb_top.dut_core_commit[core].valid &&
              srr_tb_top.dut_core_commit[core].insn[6:0] == LoadOpcode &&
              device_r_cycle > issue_cycle) begin
            if (step == STEP_FORCED_VP) begin
              srr_tb_top.u_tests.check(
                  vp_cycles[context_of(core)].size() > vps_at_issue, {
                  what, ": no VP between the issue and the commit of the device load"});
            end
            parity_now(core, flag_cycle);
            injected = 1;
            return;
          end
        end
      endcase
    end
    srr_tb_top.error({what, ": the step was never reached"});
  endtask

  // Device loads and stores happen once and in order whatever the rollback step
  task automatic test_device_step(input device_step_e step);
    string program_name;
    string buffer_name;
    int unsigned pushes_per_step;
    program_name = (step == STEP_SECOND_STORE) ? "t_devtwice" : "t_devsteps";
    buffer_name = (step == STEP_SECOND_STORE) ? "twice_buffer" : "steps_buffer";
    pushes_per_step = (step == STEP_SECOND_STORE) ? 2 : 1;
    for (int mode = 0; mode < 2; mode++) begin
      int unsigned injected;
      logic [31:0] total;
      logic [31:0] buffer;
      int unsigned size;
      int unsigned pushes;
      int unsigned sequence_reads;
      bit restarted;
      bit escalated;
      string what;
      what = $sformatf("device %s: %s mode", step_name(step),
                       srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), program_name, "t_spin", 256);
      if (step == STEP_READ_OUTSTANDING || step == STEP_FORCED_VP) begin
        srr_tb_top.u_mem.set_read_latency(80, 80);
      end
      srr_tb_top.u_periph.clear_counters();
      order_check = 1'b1;
      order_check_lockstep_reads = (srr_mode_e'(mode) == MODE_LOCKSTEP);
      steps_buffer = symbol_address(srr_tb_top.program_file[0], buffer_name);
      srr_tb_top.u_tests.check(steps_buffer != 0, {what, ": no buffer symbol"});
      srr_tb_top.boot();
      injected = 0;
      if (step != STEP_NONE) begin
        inject_at_step(step, 0, what, injected);
        wait_restart(0, 300, restarted);
        srr_tb_top.u_tests.check(restarted, {what, ": no restart after the error"});
      end
      wait_halt_unless_escalated(what, escalated);
      if (escalated) begin
        end_case(what, 0);
        continue;
      end
      srr_tb_top.quiesce();

      // Side effects exactly once, in program order
      total = srr_tb_top.u_core0.get_register(10);
      srr_tb_top.u_tests.check(total == 32'(DeviceSteps * (DeviceSteps + 1) / 2), $sformatf(
                               "%s: sum of SEQUENCE reads %0d, expected %0d",
                               what,
                               total,
                               DeviceSteps * (DeviceSteps + 1) / 2
                               ));
      pushes = 0;
      sequence_reads = 0;
      size = srr_tb_top.u_periph.log_size();
      for (int index = 0; index < int'(size); index++) begin
        logic write;
        logic [11:0] offset;
        logic [31:0] data;
        int unsigned step_index;
        srr_tb_top.u_periph.log_entry(index, write, offset, data);
        step_index = index / (pushes_per_step + 1);
        if (index % (pushes_per_step + 1) == 0) begin
          srr_tb_top.u_tests.check(
              write && offset == PeriphFifo && data == 32'(DeviceSteps - step_index), $sformatf(
              "%s: access %0d is write %0d to %03x of %0d", what, index, write, offset, data));
        end else if (index % (pushes_per_step + 1) == 1 && pushes_per_step == 2) begin
          srr_tb_top.u_tests.check(
              write && offset == PeriphFifo && data == 32'(DeviceSteps - step_index + 100),
              $sformatf(
              "%s: access %0d is write %0d to %03x of %0d", what, index, write, offset, data));
        end else begin
          srr_tb_top.u_tests.check(
              !write && offset == PeriphSequence && data == 32'(step_index + 1), $sformatf(
              "%s: access %0d is write %0d to %03x returning %0d", what, index, write, offset, data
              ));
        end
        if (write) begin
          pushes++;
        end else begin
          sequence_reads++;
        end
      end
      srr_tb_top.u_tests.check(
          size == (pushes_per_step + 1) * DeviceSteps, $sformatf(
          "%s: %0d device accesses, expected %0d", what, size, (pushes_per_step + 1) * DeviceSteps
          ));
      srr_tb_top.u_tests.check(
          srr_tb_top.u_periph.fifo_pushes == 64'(pushes_per_step * DeviceSteps) &&
            srr_tb_top.u_periph.reads == 64'(DeviceSteps),
          $sformatf(
          "%s: %0d FIFO pushes and %0d reads",
          what,
          srr_tb_top.u_periph.fifo_pushes,
          srr_tb_top.u_periph.reads
          ));

      // Memory stores around the device accesses
      for (int index = 0; index < int'(DeviceSteps); index++) begin
        logic [31:0] expected_sum;
        buffer = steps_buffer;
        expected_sum = 32'((index + 1) * (index + 2) / 2);
        srr_tb_top.u_tests.check(srr_tb_top.u_mem.read_word(buffer + 16 * index
                                 ) == 32'(DeviceSteps - index) && srr_tb_top.u_mem.read_word(
                                 buffer + 16 * index + 4
                                 ) == 32'(DeviceSteps - index + 100) && srr_tb_top.u_mem.read_word(
                                 buffer + 16 * index + 8) == expected_sum, $sformatf(
                                 "%s: memory of step %0d holds %0d %0d %0d",
                                 what,
                                 index,
                                 srr_tb_top.u_mem.read_word(
                                     buffer + 16 * index
                                 ),
                                 srr_tb_top.u_mem.read_word(
                                     buffer + 16 * index + 4
                                 ),
                                 srr_tb_top.u_mem.read_word(
                                     buffer + 16 * index + 8
                                 )
                                 ));
      end
      end_case(what, injected);
    end
  endtask

  // Mode change in both directions under traffic, with an error during the handshake
  task automatic drain_resume(input srr_mode_e mode, input bit with_error, input string what);
    longint unsigned flag_cycle;
    bit restarted;
    // The parity input rises in the cycle after the DRAIN write, while core 0 still runs
    fork
      srr_tb_top.reg_write(RegCommand, CommandDrain);
      if (with_error) begin
        @(negedge srr_tb_top.clk);
        while (!(srr_tb_top.apb_req.psel && srr_tb_top.apb_req.penable)) begin
          @(negedge srr_tb_top.clk);
        end
        parity_now(0, flag_cycle);
      end
    join
    if (with_error) begin
      wait_restart(0, 200, restarted);
      srr_tb_top.u_tests.check(restarted, {
                               what, ": no restart after the error during the drain handshake"});
    end
    srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
    srr_tb_top.u_tests.expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {what, ": journal empty"
                                       });
    srr_tb_top.reg_write(RegCtrl, (mode == MODE_SPLIT) ? CtrlMode : 32'h0);

    // Core 1 runs core 0's program from here; its golden state is the same
    if (mode == MODE_SPLIT) begin
      string base;
      base = srr_tb_top.program_file[0];
      base = base.substr(0, base.len() - 5);
      srr_tb_top.read_symbols(1, {base, ".sym"});
      srr_tb_top.read_golden(1, {base, ".golden"});
      srr_tb_top.program_file[1]   = srr_tb_top.program_file[0];
      srr_tb_top.program_loaded[1] = 1'b1;
    end
    srr_tb_top.mode = mode;
    srr_tb_top.reg_write(RegCommand, CommandResume);
    srr_tb_top.u_tests.wait_status(StatusDrained | StatusMode,
                                   (mode == MODE_SPLIT) ? StatusMode : 32'h0, {what, ": resume"});
    srr_tb_top.u_tests.note($sformatf(
                            "%s: running in %s mode", what, srr_tb_top.u_tests.mode_name(mode)));
  endtask

  task automatic test_drain_switch_error();
    string what;
    what = "drain_switch_error: t_switch, lockstep to split to lockstep, error in each handshake";
    begin_case(what);
    srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "t_switch", "", 256);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(3000);
    drain_resume(MODE_SPLIT, 1'b1, what);
    srr_tb_top.wait_cycles(4000);
    drain_resume(MODE_LOCKSTEP, 1'b1, what);
    srr_tb_top.wait_cycles(3000);
    drain_resume(MODE_SPLIT, 1'b0, what);
    srr_tb_top.u_tests.finish_program();
    end_case(what, 2);
  endtask

  // Drain while a device load waits at the port, then switch split to lockstep
  task automatic test_drain_device_pending();
    int unsigned waited;
    logic [31:0] total;
    bit seen;
    string what;
    what = "drain_device_pending: split, DRAIN while core 0's device load waits, then lockstep";
    begin_case(what);
    srr_tb_top.u_tests.prepare(MODE_SPLIT, "t_devsteps", "t_switch", 256);
    srr_tb_top.u_periph.clear_counters();
    order_check = 1'b1;
    srr_tb_top.boot();

    // The third device load of core 0, held at its port
    seen   = 1'b0;
    waited = 0;
    while (!seen && waited < WaitLimit) begin
      @(negedge srr_tb_top.clk);
      #1ns;
      waited++;
      if (device_ar_count == 2 && srr_tb_top.dut_core_axi_req[0].ar_valid && is_device_addr(
              srr_tb_top.dut_core_axi_req[0].ar.addr
          )) begin
        seen = 1'b1;
      end
    end
    srr_tb_top.u_tests.check(seen, {what, ": no device load waiting"});
    srr_tb_top.reg_write(RegCommand, CommandDrain);
    srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
    srr_tb_top.u_tests.check(device_ar_count == 3, $sformatf(
                             "%s: %0d device reads when drained", what, device_ar_count));
    srr_tb_top.reg_write(RegCtrl, 32'h0);
    srr_tb_top.mode = MODE_LOCKSTEP;
    // Give core 1 core 0's program, as a lockstep start does
    srr_tb_top.u_core1.load_hex(srr_tb_top.program_file[0]);
    srr_tb_top.reg_write(RegCommand, CommandResume);
    srr_tb_top.u_tests.wait_status(StatusDrained | StatusMode, 32'h0, {what, ": resume"});
    srr_tb_top.wait_halt();
    srr_tb_top.quiesce();
    total = srr_tb_top.u_core0.get_register(10);
    srr_tb_top.u_tests.check(total == 32'(DeviceSteps * (DeviceSteps + 1) / 2), $sformatf(
                             "%s: sum of SEQUENCE reads %0d", what, total));
    srr_tb_top.u_tests.check(
        srr_tb_top.u_periph.fifo_pushes == 64'(DeviceSteps) &&
          srr_tb_top.u_periph.reads == 64'(DeviceSteps),
        $sformatf(
        "%s: %0d FIFO pushes and %0d reads",
        what,
        srr_tb_top.u_periph.fifo_pushes,
        srr_tb_top.u_periph.reads
        ));
    end_case(what, 0);
  endtask

  // Reset in mid-traffic, then every port used in the first cycle after reset
  task automatic test_reset_first_cycle();
    for (int mode = 0; mode < 2; mode++) begin
      bit reset_done;
      bit write_done;
      bit read_last_error;
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      logic [31:0] read_data;
      int unsigned read_beats;
      bit pready;
      logic [31:0] prdata;
      logic pslverr;
      longint unsigned writes_before;
      longint unsigned device_before;
      int unsigned ready_errors;
      string what;
      what =
          $sformatf("reset_first_cycle: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_devsteps", "t_fill", 256);
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(1500 + 200 * mode);

      // Reset with the drain and the device busy; every ready stays low until the first cycle
      ready_errors = 0;
      reset_done   = 1'b0;
      fork
        begin
          srr_tb_top.reset(4);
          reset_done = 1'b1;
        end
        begin
          @(negedge srr_tb_top.rst_n);
          forever begin
            @(posedge srr_tb_top.clk);
            #1ns;
            if (reset_done) begin
              break;
            end
            for (int core = 0; core < NumCores; core++) begin
              if (srr_tb_top.dut_core_axi_rsp[core].aw_ready ||
                  srr_tb_top.dut_core_axi_rsp[core].w_ready ||
                  srr_tb_top.dut_core_axi_rsp[core].ar_ready ||
                  srr_tb_top.dut_core_axi_rsp[core].b_valid ||
                  srr_tb_top.dut_core_axi_rsp[core].r_valid) begin
                ready_errors++;
              end
            end
            if (srr_tb_top.apb_rsp.pready || srr_tb_top.mem_axi_req.b_ready ||
                srr_tb_top.mem_axi_req.r_ready || srr_tb_top.mem_axi_req.aw_valid ||
                srr_tb_top.mem_axi_req.w_valid || srr_tb_top.mem_axi_req.ar_valid ||
                srr_tb_top.irq || srr_tb_top.reset_request) begin
              ready_errors++;
            end
          end
        end
      join
      srr_tb_top.u_tests.check(
          ready_errors == 0, $sformatf(
          "%s: %0d cycles with a ready or valid high in reset", what, ready_errors));
      writes_before = srr_tb_top.u_mem.write_beats;
      device_before = srr_tb_top.u_periph.side_effects;

      // First cycle after reset: a store on core 0, a load on core 1 and an APB setup phase,
      // all driven from its falling edge
      for (int core = 0; core < NumCores; core++) begin
        srr_tb_top.u_tests.attach_core_port(core);
      end
      @(negedge srr_tb_top.clk);
      fork
        srr_tb_top.u_tests.core_write(0, 32'h9000_0040, 8'd0, 3'd2, 32'h1234_5678, 4'hF, write_resp,
                                      write_done);
        srr_tb_top.u_tests.core_read(1, 32'h9000_0040, 8'd0, 3'd2, read_data, read_resp, read_beats,
                                     read_last_error);
        begin
          srr_tb_top.apb_override_req = '0;
          srr_tb_top.apb_override_req.psel = 1'b1;
          srr_tb_top.apb_override_req.paddr = RegId;
          srr_tb_top.apb_override = 1'b1;
          @(negedge srr_tb_top.clk);
          srr_tb_top.apb_override_req.penable = 1'b1;
          #1ns;
          pready  = srr_tb_top.apb_rsp.pready;
          prdata  = srr_tb_top.apb_rsp.prdata;
          pslverr = srr_tb_top.apb_rsp.pslverr;
          @(negedge srr_tb_top.clk);
          srr_tb_top.apb_override = 1'b0;
          srr_tb_top.apb_override_req = '0;
        end
      join
      srr_tb_top.u_tests.check(pready && !pslverr && prdata == 32'h5352_0100, $sformatf(
                               "%s: APB read set up in the first cycle: PREADY %0d PSLVERR %0d PRDATA %08x",
                               what,
                               pready,
                               pslverr,
                               prdata
                               ));
      srr_tb_top.u_tests.check(write_done, {what, ": core 0 store not answered"});
      srr_tb_top.u_tests.check(read_beats == 1 && !read_last_error, {
                               what, ": core 1 load not answered"});

      // No side effect
      srr_tb_top.wait_cycles(200);
      srr_tb_top.u_tests.check(srr_tb_top.u_mem.write_beats == writes_before, {
                               what, ": a write reached memory"});
      srr_tb_top.u_tests.check(srr_tb_top.u_periph.side_effects == device_before, {
                               what, ": a device access"});
      srr_tb_top.u_tests.expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {
                                         what, ": journal empty"});
      srr_tb_top.u_tests.expect_register(RegStatus, 32'h0, 32'h0000_771F, {
                                         what, ": halted after reset"});
      for (int core = 0; core < NumCores; core++) begin
        srr_tb_top.u_tests.detach_core_port(core);
      end

      // The programs run again from the start
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "sort", "crc", 256);
      srr_tb_top.boot();
      srr_tb_top.u_tests.finish_program();
      end_case(what, 0);
    end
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
              $sformatf("%s: word %08x written %0d times at memory", what, base + 4 * index, count
              ));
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

  // An error flagged one cycle after a VP whose closing stores are still landing in the journal.
  // The rollback discards only the next epoch, so the closing stores reach memory once.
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
      logic [31:0] rollbacks_before;
      logic [31:0] rollbacks_after;
      string what;
      core = cores[variant];
      ctx = (modes[variant] == MODE_SPLIT) ? core : 0;
      program_name = (modes[variant] == MODE_SPLIT) ? "t_fill" : "t_landing";
      buffer_name = (modes[variant] == MODE_SPLIT) ? "fill_buffer" : "landing_buffer";
      words = (modes[variant] == MODE_SPLIT) ? 600 : 480;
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
      start  = srr_tb_top.cycle;
      chosen = 0;
      waited = 0;
      while (chosen == 0 && waited < WaitLimit && !srr_tb_top.at_halt[core]) begin
        @(negedge srr_tb_top.clk);
        waited++;
        landing_step(ctx);
        if (landing_seen.size() > 4 && landing_seen[$]) begin
          chosen = landing_seen.size();
        end
      end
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
      start  = srr_tb_top.cycle;
      raised = 1'b0;
      waited = 0;
      while (waited < WaitLimit && !(raised && srr_tb_top.cycle > start + target)) begin
        @(negedge srr_tb_top.clk);
        waited++;
        landing_step(ctx);
        if (!raised && srr_tb_top.cycle + 1 + 64'(parity_delay(core)) == start + target + 1) begin
          parity_now(core, flag_cycle);
          raised = 1'b1;
        end
      end
      srr_tb_top.u_tests.check(
          raised && flag_cycle == start + target + 1, $sformatf(
          "%s: flag in cycle %0d, VP of the reference run in %0d", what, flag_cycle, start + target
          ));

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

  // A core's parity input held high: the epoch rolls back up to RETRY_LIMIT times, then the block
  // escalates with the error logged and issues no write after the flag
  task automatic test_parity_stuck();
    srr_mode_e modes[4] = '{MODE_LOCKSTEP, MODE_LOCKSTEP, MODE_SPLIT, MODE_SPLIT};
    int cores[4] = '{0, 1, 1, 0};
    int unsigned limits[4] = '{3, 0, 3, 0};
    for (int variant = 0; variant < 4; variant++) begin
      longint unsigned first_flag;
      longint unsigned flag;
      int unsigned limit;
      int unsigned restarts_before[NumCores];
      int core;
      int ctx;
      bit escalated;
      logic [31:0] expected_cause;
      logic [31:0] info;
      logic [31:0] address;
      logic [31:0] count;
      logic [31:0] parity_rollbacks;
      string what;
      core = cores[variant];
      limit = limits[variant];
      ctx = (modes[variant] == MODE_SPLIT) ? core : 0;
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
      @(negedge srr_tb_top.clk);
      restarts_before = restarts;
      first_flag = srr_tb_top.cycle + 1 + 64'(parity_delay(core));
      if (core == 0) begin
        srr_tb_top.u_core0.hold_parity_error(1'b1);
      end else begin
        srr_tb_top.u_core1.hold_parity_error(1'b1);
      end
      wait_escalation(400, escalated);
      srr_tb_top.u_core0.hold_parity_error(1'b0);
      srr_tb_top.u_core1.hold_parity_error(1'b0);
      srr_tb_top.u_tests.check(escalated, {what, ": no escalation"});
      if (!escalated) begin
        srr_tb_top.reset();
        end_case(what, 0);
        continue;
      end

      // Escalation on error RETRY_LIMIT + 1, one error per cycle from the first flag. The monitor
      // sees the request at the edge after the one that raised it.
      srr_tb_top.wait_cycles(2);
      flag = reset_request_flag();
      srr_tb_top.u_tests.note(
          $sformatf(
          "%s: first error flag in cycle %0d, escalation flag in cycle %0d", what, first_flag, flag
          ));
      srr_tb_top.u_tests.check(flag >= first_flag + 64'(limit), $sformatf(
                               "%s: escalation flag %0d cycles after the first error flag, expected %0d",
                               what,
                               flag - first_flag,
                               limit
                               ));
      srr_tb_top.u_tests.check(flag <= first_flag + 64'(limit), $sformatf(
                               "%s: escalation after %0d errors, the limit allows at most %0d",
                               what,
                               flag - first_flag + 1,
                               limit + 1
                               ));
      for (int index = 0; index < NumCores; index++) begin
        srr_tb_top.u_tests.check(
            restarts[index] == restarts_before[index], $sformatf(
            "%s: core%0d restarted while the parity input was high", what, index));
      end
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
      srr_tb_top.u_tests.read_register(RollbackParity, parity_rollbacks);
      srr_tb_top.u_tests.check(parity_rollbacks == ((limit == 0) ? 32'd0 : 32'd1), $sformatf(
                               "%s: CNT_RB_PARITY %0d", what, parity_rollbacks));
      reset_after_escalation(what);
      end_case(what, 0);
    end
  endtask

  // A device load right behind a store of the same core: the read goes to memory only after the
  // B of that store's write
  task automatic test_device_behind_store();
    for (int mode = 0; mode < 2; mode++) begin
      logic [31:0] total;
      logic [31:0] buffer;
      logic [31:0] sum;
      bit escalated;
      string what;
      what = $sformatf("device_behind_store: %s mode",
                       srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
      begin_case(what);
      srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_devload", "t_spin", 256);
      srr_tb_top.u_mem.set_write_latency(80);
      srr_tb_top.u_periph.clear_counters();
      order_check = 1'b1;
      order_check_lockstep_reads = (srr_mode_e'(mode) == MODE_LOCKSTEP);
      buffer = symbol_address("t_devload_0.hex", "load_buffer");
      srr_tb_top.u_tests.check(buffer != 0, {what, ": no symbol load_buffer"});
      behind_core  = 0;
      behind_armed = 1'b1;
      srr_tb_top.boot();
      wait_halt_unless_escalated(what, escalated);
      if (escalated) begin
        srr_tb_top.reset();
        end_case(what, 0);
        continue;
      end
      srr_tb_top.quiesce();
      behind_armed = 1'b0;

      // Every load met its store's B first, and every access happened once
      srr_tb_top.u_tests.check(
          behind_loads == DeviceSteps && behind_early == 0, $sformatf(
          "%s: %0d device reads behind a store, %0d before its B", what, behind_loads, behind_early
          ));
      total = srr_tb_top.u_core0.get_register(10);
      srr_tb_top.u_tests.check(total == 32'(DeviceSteps * (DeviceSteps + 1) / 2), $sformatf(
                               "%s: sum of SEQUENCE reads %0d", what, total));
      srr_tb_top.u_tests.check(
          srr_tb_top.u_periph.reads == 64'(DeviceSteps) && srr_tb_top.u_periph.side_effects ==
            64'(DeviceSteps),
          $sformatf(
          "%s: %0d device reads and %0d side effects, expected %0d",
          what,
          srr_tb_top.u_periph.reads,
          srr_tb_top.u_periph.side_effects,
          DeviceSteps
          ));
      sum = 0;
      for (int index = 0; index < int'(DeviceSteps); index++) begin
        sum += 32'(index + 1);
        srr_tb_top.u_tests.check(srr_tb_top.u_mem.read_word(buffer + 8 * index
                                 ) == 32'(DeviceSteps - index) && srr_tb_top.u_mem.read_word(
                                 buffer + 8 * index + 4) == sum, $sformatf(
                                 "%s: memory of step %0d holds %0d %0d",
                                 what,
                                 index,
                                 srr_tb_top.u_mem.read_word(
                                     buffer + 8 * index
                                 ),
                                 srr_tb_top.u_mem.read_word(
                                     buffer + 8 * index + 4
                                 )
                                 ));
      end
      check_written_once(what, "t_devload_0.hex", "load_buffer", 2 * DeviceSteps);
      end_case(what, 0);
    end
  endtask

  // COMMAND.DRAIN written right behind a store that is still landing: STATUS.DRAINED reads 1
  // only after the B of that store's write
  task automatic test_drain_behind_store();
    for (int variant = 0; variant < 4; variant++) begin
      srr_mode_e mode;
      int unsigned offset;
      int unsigned waited;
      int unsigned polls;
      longint unsigned store_cycle;
      longint unsigned sample;
      longint unsigned first_drained;
      logic [31:0] status;
      bit found;
      string what;
      mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      offset = 2 * (variant / 2);
      what = $sformatf(
          "drain_behind_store: %s mode, DRAIN setup %0d cycles after the store's AW handshake",
          srr_tb_top.u_tests.mode_name(
              mode
          ),
          offset + 1
      );
      begin_case(what);
      srr_tb_top.u_tests.prepare(mode, "t_fill", "t_fill", 256);
      srr_tb_top.u_mem.set_write_latency(150);
      srr_tb_top.u_mem.set_ready_percent(100);
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(500);

      // A store of core 0 taken at the next edge; its word is watched on the memory port
      found  = 1'b0;
      waited = 0;
      while (!found && waited < 20000) begin
        @(negedge srr_tb_top.clk);
        #1ns;
        waited++;
        if (srr_tb_top.dut_core_axi_req[0].aw_valid && srr_tb_top.dut_core_axi_rsp[0].aw_ready) begin
          store_watch_word = {srr_tb_top.dut_core_axi_req[0].aw.addr[31:2], 2'b00};
          store_watch_aw = 0;
          store_watch_b_cycle = 0;
          store_watch_armed = 1'b1;
          store_cycle = srr_tb_top.cycle;
          found = 1'b1;
        end
      end
      srr_tb_top.u_tests.check(found, {what, ": no store of core 0"});
      repeat (offset) @(negedge srr_tb_top.clk);
      srr_tb_top.reg_write(RegCommand, CommandDrain);

      // Poll STATUS; each read samples it in its access cycle, the one before it returns
      polls = 0;
      first_drained = 0;
      while (first_drained == 0 && polls < 20000) begin
        srr_tb_top.u_tests.read_register(RegStatus, status);
        sample = srr_tb_top.cycle - 1;
        polls++;
        if ((status & StatusDrained) != 0) begin
          first_drained = sample;
        end
      end
      srr_tb_top.u_tests.note($sformatf(
                              "%s: store to %08x taken in cycle %0d, its B in cycle %0d, DRAINED first read in cycle %0d",
                              what,
                              store_watch_word,
                              store_cycle,
                              store_watch_b_cycle,
                              first_drained
                              ));
      srr_tb_top.u_tests.check(first_drained != 0, {what, ": STATUS.DRAINED never rose"});
      srr_tb_top.u_tests.check(store_watch_b_cycle != 0 && store_watch_b_cycle < first_drained, {
                               what, ": STATUS.DRAINED read 1 before the B of the store"});
      srr_tb_top.u_tests.check(
          aw_handshakes == b_handshakes, $sformatf(
          "%s: %0d AW and %0d B handshakes when DRAINED read 1", what, aw_handshakes, b_handshakes
          ));
      store_watch_armed = 1'b0;

      // Resume in the same mode and run to the end
      srr_tb_top.reg_write(RegCommand, CommandResume);
      srr_tb_top.u_tests.wait_status(StatusDrained, 32'h0, {what, ": resume"});
      srr_tb_top.u_tests.finish_program();
      end_case(what, 0);
    end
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
  function automatic void pick_unread_entry(input int ctx, input int unsigned ahead,
                                            output int index, output int slot,
                                            output logic [31:0] address);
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
              aw_new_back_to_back[index] ? "a new AW back to back after a handshake" :
                  "AWVALID rose",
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
    srr_tb_top.u_tests.check(srr_tb_top.u_mem.write_side_idle(), {
                             what, ": memory write side not idle"});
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
    srr_tb_top.u_tests.check(
        srr_tb_top.core_halted == 2'b11, $sformatf(
        "%s: cores halted %b after the escalation", what, srr_tb_top.core_halted));
    check_writes_stopped(what);
  endtask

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
                               what, ": no validated entry behind the drain with writes in flight"
                               });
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
        srr_tb_top.u_tests.check(held_at_flag, {
                                 what, ": AWREADY was not low when the block escalated"});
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

  // Single-bit upset in a protected tag field of a validated entry: repaired, nothing changes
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

            // The block may still be validating the entries of a VP in its close window
            if (slot >= 0 && !srr_tb_top.u_sites.entry_validated(slot)) begin
              slot = -1;
            end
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
                slot =
                    slot_of_entry(ctx, srr_tb_top.u_model.journal[ctx][position].position, first);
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

  // ECC upsets in an entry of the epoch that a VP has just closed, while its stores may still be
  // landing. The entry is validated data from the VP on, so a single error is corrected and a
  // double error escalates.
  task automatic test_close_window_error();
    for (int variant = 0; variant < 8; variant++) begin
      srr_mode_e mode;
      int unsigned offset;
      int unsigned bits;
      int ctx;
      longint unsigned open_serials[$];
      longint unsigned closing[$];
      int unsigned seen_vps;
      int unsigned attempts;
      int unsigned waited;
      bit injected;
      logic [31:0] address;
      logic [JournalRamWidth-1:0] mask;
      logic [31:0] corrected_before;
      logic [31:0] corrected_after;
      logic [31:0] rollbacks_before;
      logic [31:0] rollbacks_after;
      string what;
      mode = (variant % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      offset = 1 + (variant / 2) % 2;
      bits = 1 + variant / 4;
      ctx = 0;
      mask = (bits == 1) ? DataSingleFlip : DataDoubleFlip;
      what = $sformatf(
          "close_window_error: %s mode, %s ECC upset %0d cycle%s after the VP",
          srr_tb_top.u_tests.mode_name(
              mode
          ),
          bits == 1 ? "single" : "double",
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
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(100);
      clear_error_log();
      srr_tb_top.u_tests.read_register(RegCntCorrected, corrected_before);
      rollbacks(rollbacks_before);

      // Track the open entries; at a VP they are the closing epoch
      injected = 1'b0;
      attempts = 0;
      waited   = 0;
      address  = '0;
      seen_vps = vp_cycles[ctx].size();
      open_serials.delete();
      while (!injected && attempts < 12 && waited < 100000 &&
             (srr_tb_top.at_halt & srr_tb_top.running_cores()) == 0) begin
        @(negedge srr_tb_top.clk);
        waited++;
        if (vp_cycles[ctx].size() != seen_vps) begin
          int slot;
          int position;
          int entry_index;
          logic [JournalRamWidth-1:0] original;
          bit held;
          seen_vps = vp_cycles[ctx].size();
          closing  = open_serials;
          open_serials.delete();
          if (closing.size() == 0) begin
            continue;
          end
          attempts++;

          // The newest entry of the closing epoch, the one most likely still landing
          repeat (offset - 1) @(negedge srr_tb_top.clk);
          slot = -1;
          entry_index = -1;
          for (int index = srr_tb_top.u_model.journal[ctx].size() - 1; index >= 0; index--) begin
            bit closing_entry;
            closing_entry = 1'b0;
            foreach (closing[item]) begin
              if (closing[item] == srr_tb_top.u_model.journal[ctx][index].serial) begin
                closing_entry = 1'b1;
              end
            end
            if (slot < 0 && closing_entry) begin
              entry_index = index;
              address = {srr_tb_top.u_model.journal[ctx][index].word_addr, 2'b00};
              position = int'(srr_tb_top.u_model.journal[ctx][index].position);
              slot = slot_of_entry(ctx, 32'(position), address);
            end
          end
          if (slot < 0) begin
            srr_tb_top.u_tests.note(
                $sformatf(
                "%s: VP in cycle %0d, closing entry not yet in the journal", what, vp_cycles[ctx][$]
                ));
            continue;
          end
          if (bits == 2) begin
            forbid_from(ctx, entry_index);
          end
          original = srr_tb_top.u_sites.journal_word(32'(slot));
          srr_tb_top.u_sites.flip_journal_word(32'(slot), mask);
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

          // A store landing after the flip overwrites it; that upset never happened, so retry
          held = 1'b1;
          repeat (3) begin
            @(negedge srr_tb_top.clk);
            if (srr_tb_top.u_sites.journal_word(32'(slot)) != (original ^ mask)) begin
              held = 1'b0;
            end
          end
          if (!held) begin
            srr_tb_top.u_tests.note(
                $sformatf("%s: the flip of entry %0d was overwritten by its store", what, slot));
            if (bits == 2) begin
              forbidden_armed = 1'b0;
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
      srr_tb_top.u_tests.check(injected, $sformatf(
                               "%s: no upset held in %0d attempts", what, attempts));
      if (!injected) begin
        srr_tb_top.reset();
        end_case(what, 0);
        continue;
      end

      if (bits == 1) begin
        // Corrected and logged, no rollback, memory as the golden run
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
        check_logged(what, JournalSingleCause, 1'b0, address);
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
          check_escalated(what, JournalDoubleCause);
          check_logged(what, JournalDoubleCause, 1'b1, address);
        end
        srr_tb_top.reset();
        end_case(what, 0);
      end
    end
  endtask

  // Test selection
  function automatic bit has_test(input string name);
    case (name)
      "landing_rollback", "parity_stuck", "device_behind_store", "drain_behind_store": return 1'b1;
      "vp_error", "restore_restart", "full_journal_error", "vp_register_write", "containment",
          "csr_window", "retry_limit", "split_rollback_drain", "lockstep_load_address",
          "device_order", "device_before_issue", "device_read_outstanding",
          "device_after_response", "device_after_commit", "device_forced_vp",
          "device_second_store", "drain_switch_error", "drain_device_pending",
          "reset_first_cycle", "containment_ecc", "tag_repair_top", "system_abort_escalate",
          "close_window_error":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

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
      "system_abort_escalate":
      fork
        test_system_abort_escalate();
      join
      "close_window_error":
      fork
        test_close_window_error();
      join
      default: srr_tb_top.error($sformatf("unknown directed test %s", name));
    endcase
    srr_tb_top.u_model.report();
  endtask

endmodule
/* verilator lint_on UNUSEDSIGNAL */
