// Responses owed to the cores across a drain handshake and a mode change

localparam int unsigned OwedRunLength = 12;
localparam int unsigned OwedAttempts = 8;
localparam int unsigned OwedPrinted = 8;
localparam int unsigned OwedTriggerLimit = 20000;
localparam int unsigned OwedHaltLimit = 200;

// Writes of each core accepted on its port and not yet answered, oldest first
bit owed_armed;
logic [AxiIdWidth-1:0] owed_aw_ids[NumCores][$];
int unsigned owed_w_beats[NumCores];
logic [AxiIdWidth-1:0] owed_writes[NumCores][$];
int unsigned owed_accepted[NumCores];
int unsigned owed_taken[NumCores];
int unsigned owed_wrong[NumCores];

// Core 1's inputs against core 0's two cycles earlier, from core 1's first running cycle
bit owed_mirror_armed;
longint unsigned owed_mirror_from;
int unsigned owed_mirror_checks;
int unsigned owed_mirror_errors;
srr_axi_rsp_t owed_core0_history[StaggerCycles];

function automatic void owed_clear();
  owed_armed = 1'b0;
  owed_mirror_armed = 1'b0;
  owed_mirror_from = 0;
  owed_mirror_checks = 0;
  owed_mirror_errors = 0;
  for (int core = 0; core < NumCores; core++) begin
    owed_aw_ids[core].delete();
    owed_writes[core].delete();
    owed_w_beats[core]  = 0;
    owed_accepted[core] = 0;
    owed_taken[core]    = 0;
    owed_wrong[core]    = 0;
  end
endfunction

task automatic owed_wrong_b(input int core, input string message);
  owed_wrong[core]++;
  if (owed_wrong[core] <= OwedPrinted) begin
    srr_tb_top.error(message);
  end
endtask

// Same readys and valids, and the same payload of each valid B and R
function automatic bit owed_same_inputs(input srr_axi_rsp_t late, input srr_axi_rsp_t early);
  if (late.aw_ready != early.aw_ready || late.w_ready != early.w_ready ||
      late.ar_ready != early.ar_ready || late.b_valid != early.b_valid ||
      late.r_valid != early.r_valid) begin
    return 1'b0;
  end
  if (late.b_valid && late.b != early.b) begin
    return 1'b0;
  end
  return !late.r_valid || late.r == early.r;
endfunction

// Sample both core ports at the rising edge: a B shown answers the oldest write accepted before
// this cycle, a B taken retires it, and a write is accepted with its later AW or W handshake
task automatic owed_sample(input longint unsigned now);
  if (owed_armed) begin
    for (int core = 0; core < NumCores; core++) begin
      srr_axi_req_t request;
      srr_axi_rsp_t response;
      request  = srr_tb_top.dut_core_axi_req[core];
      response = srr_tb_top.dut_core_axi_rsp[core];
      if (response.b_valid) begin
        if (owed_writes[core].size() == 0) begin
          owed_wrong_b(core, $sformatf(
                       "core%0d shown a B with ID %0d in cycle %0d and has no write outstanding",
                       core,
                       response.b.id,
                       now
                       ));
        end else if (response.b.id != owed_writes[core][0]) begin
          owed_wrong_b(core, $sformatf(
                       "core%0d shown a B with ID %0d in cycle %0d, its oldest write outstanding has ID %0d",
                       core,
                       response.b.id,
                       now,
                       owed_writes[core][0]
                       ));
        end
        if (request.b_ready && owed_writes[core].size() != 0) begin
          void'(owed_writes[core].pop_front());
          owed_taken[core]++;
        end
      end
      if (request.aw_valid && response.aw_ready) begin
        owed_aw_ids[core].push_back(request.aw.id);
      end
      if (request.w_valid && response.w_ready && request.w.last) begin
        owed_w_beats[core]++;
      end
      while (owed_aw_ids[core].size() != 0 && owed_w_beats[core] != 0) begin
        owed_writes[core].push_back(owed_aw_ids[core].pop_front());
        owed_w_beats[core]--;
        owed_accepted[core]++;
      end
    end
  end

  // Lockstep mirror from core 1's first running cycle after its restart
  if (owed_mirror_armed) begin
    if (srr_tb_top.dut_core_restore[1].restart) begin
      owed_mirror_from = now + 1;
    end
    if (owed_mirror_from != 0 && now >= owed_mirror_from && srr_tb_top.mode == MODE_LOCKSTEP) begin
      owed_mirror_checks++;
      if (!owed_same_inputs(
              srr_tb_top.dut_core_axi_rsp[1], owed_core0_history[StaggerCycles-1]
          )) begin
        owed_mirror_errors++;
        if (owed_mirror_errors <= OwedPrinted) begin
          srr_tb_top.error($sformatf(
                           "cycle %0d: core1 sees %x, core0 saw %x two cycles earlier",
                           now,
                           srr_tb_top.dut_core_axi_rsp[1],
                           owed_core0_history[StaggerCycles-1]
                           ));
        end
      end
    end
  end
  for (int stage = StaggerCycles - 1; stage > 0; stage--) begin
    owed_core0_history[stage] = owed_core0_history[stage-1];
  end
  owed_core0_history[0] = srr_tb_top.dut_core_axi_rsp[0];
endtask

function automatic string shown_text(input bit shown);
  if (shown) begin
    return "the first shown";
  end
  return "none shown";
endfunction

function automatic string reached_text(input bit reached);
  if (reached) begin
    return "reached";
  end
  return "not reached";
endfunction

// Core model views
function automatic logic [31:0] owed_core_pc(input int core);
  return (core == 0) ? srr_tb_top.u_core0.pc_q : srr_tb_top.u_core1.pc_q;
endfunction

function automatic bit owed_core_issuing(input int core);
  if (core == 0) begin
    return srr_tb_top.u_core0.issue;
  end
  return srr_tb_top.u_core1.issue;
endfunction

function automatic int unsigned owed_core_writes(input int core);
  return (core == 0) ? srr_tb_top.u_core0.writes_owed_q : srr_tb_top.u_core1.writes_owed_q;
endfunction

function automatic int unsigned owed_core_reads(input int core);
  return (core == 0) ? srr_tb_top.u_core0.reads_owed_q : srr_tb_top.u_core1.reads_owed_q;
endfunction

function automatic bit owed_core_holding(input int core);
  if (core == 0) begin
    return srr_tb_top.u_core0.owed_hold_active();
  end
  return srr_tb_top.u_core1.owed_hold_active();
endfunction

function automatic void owed_ids_from_pc(input bit enable);
  srr_tb_top.u_core0.ids_from_pc = enable;
  srr_tb_top.u_core1.ids_from_pc = enable;
endfunction

// BREADY only, because a load in progress must still take its R for the core to halt
task automatic owed_hold_at_halt(input int core);
  if (core == 0) begin
    srr_tb_top.u_core0.hold_ready_until_abort(1'b1, 1'b0, 1'b1);
  end else begin
    srr_tb_top.u_core1.hold_ready_until_abort(1'b1, 1'b0, 1'b1);
  end
endtask

// Cycles from a DRAIN write started at a falling edge to the halt toward a core
task automatic owed_halt_delay(input string what, input int core, output int unsigned delay);
  longint unsigned start;
  longint unsigned halt_cycle;
  @(negedge srr_tb_top.clk);
  start = srr_tb_top.cycle;
  halt_cycle = 0;
  fork
    srr_tb_top.reg_write(RegCommand, CommandDrain);
    begin
      for (int unsigned waited = 0; waited < OwedHaltLimit && halt_cycle == 0; waited++) begin
        if (srr_tb_top.dut_core_restore[core].halt) begin
          halt_cycle = srr_tb_top.cycle;
        end else begin
          @(negedge srr_tb_top.clk);
        end
      end
    end
  join
  delay = (halt_cycle == 0) ? 0 : int'(halt_cycle - start);
  srr_tb_top.u_tests.note(
      $sformatf("%s: halt reaches core%0d %0d cycles after a DRAIN write started", what, core, delay
      ));
  srr_tb_top.u_tests.check(halt_cycle != 0, {what, ": no halt after DRAIN"});
endtask

// Finish a handshake in the mode given, with the program files of that mode
task automatic owed_resume(input string what, input srr_mode_e mode, output bit resumed);
  logic [31:0] status;
  srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
  srr_tb_top.u_tests.read_register(RegStatus, status);
  resumed = (status & StatusDrained) != 0;
  if (!resumed) begin
    return;
  end
  if (mode != srr_tb_top.mode) begin
    srr_tb_top.reg_write(RegCtrl, (mode == MODE_SPLIT) ? CtrlMode : 32'h0);
    if (mode == MODE_SPLIT) begin
      // Core 1 goes on with core 0's program from the lockstep checkpoint
      string base;
      base = srr_tb_top.program_file[0];
      base = base.substr(0, base.len() - 5);
      srr_tb_top.read_symbols(1, {base, ".sym"});
      srr_tb_top.read_golden(1, {base, ".golden"});
      srr_tb_top.program_file[1]   = srr_tb_top.program_file[0];
      srr_tb_top.program_loaded[1] = 1'b1;
    end else begin
      // Both cores run core 0's program from its checkpoint
      srr_tb_top.u_core1.load_hex(srr_tb_top.program_file[0]);
      owed_mirror_armed = 1'b1;
    end
    srr_tb_top.mode = mode;
  end
  srr_tb_top.reg_write(RegCommand, CommandResume);
  srr_tb_top.u_tests.wait_status(StatusDrained | StatusMode,
                                 (mode == MODE_SPLIT) ? StatusMode : 32'h0, {what, ": resume"});
endtask

// One DRAIN written a chosen number of instructions ahead of a store pair of the lead core, with
// every core holding its readys from the halt request until the abort of the drain wait. Returns
// the B responses owed to each core and shown to it when it had halted.
task automatic owed_attempt(input string what, input int lead_core, input logic [31:0] pair,
                            input int unsigned lead, output int unsigned owed[NumCores],
                            output bit shown[NumCores]);
  logic [31:0] target;
  bit triggered;
  bit seen[NumCores];
  int unsigned taken_before[NumCores];
  longint unsigned halted_cycle[NumCores];
  string ids[NumCores];
  int unsigned waited;
  target = pair - 32'(4 * lead);
  owed = '{default: 0};
  shown = '{default: 1'b0};
  seen = '{default: 1'b0};
  halted_cycle = '{default: 0};
  ids = '{default: ""};

  // The lead core about to run the instruction `lead` places ahead of the pair
  triggered = 1'b0;
  for (waited = 0; waited < OwedTriggerLimit && !triggered; waited++) begin
    @(negedge srr_tb_top.clk);
    triggered = owed_core_pc(lead_core) == target && owed_core_issuing(lead_core);
  end
  srr_tb_top.u_tests.check(triggered, $sformatf(
                           "%s: core%0d never ran the instruction at %08x", what, lead_core, target
                           ));
  for (int core = 0; core < NumCores; core++) begin
    owed_hold_at_halt(core);
    taken_before[core] = owed_taken[core];
  end

  // Write DRAIN now and note what each core is owed once it has halted
  fork
    srr_tb_top.reg_write(RegCommand, CommandDrain);
    begin
      for (waited = 0; waited < OwedHaltLimit && !(seen[0] && seen[1]); waited++) begin
        @(negedge srr_tb_top.clk);
        for (int core = 0; core < NumCores; core++) begin
          if (!seen[core] && srr_tb_top.core_halted[core] && owed_core_holding(core)) begin
            seen[core] = 1'b1;
            halted_cycle[core] = srr_tb_top.cycle;
            owed[core] = owed_core_writes(core);
            shown[core] = srr_tb_top.dut_core_axi_rsp[core].b_valid;
            foreach (owed_writes[core][index]) begin
              ids[core] = {ids[core], $sformatf(" %0d", owed_writes[core][index])};
            end
          end
        end
      end
    end
  join

  // The cores take what they are owed while the context waits for its drain
  srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
  for (int core = 0; core < NumCores; core++) begin
    srr_tb_top.u_tests.note($sformatf(
                            "%s: core%0d halted in cycle %0d owed %0d B (IDs%s, %s), took %0d B before STATUS.DRAINED",
                            what,
                            core,
                            halted_cycle[core],
                            owed[core],
                            ids[core],
                            shown_text(
                                shown[core]
                            ),
                            owed_taken[core] - taken_before[core]
                            ));
    srr_tb_top.u_tests.check(seen[core], $sformatf(
                             "%s: core%0d never halted with its readys held", what, core));
    srr_tb_top.u_tests.check(owed_core_writes(core) == 0 && owed_core_reads(core
                             ) == 0 && owed_writes[core].size() == 0, $sformatf(
                             "%s: core%0d still owed %0d B and %0d R responses when STATUS.DRAINED read 1",
                             what,
                             core,
                             owed_core_writes(
                                 core
                             ),
                             owed_core_reads(
                                 core
                             )
                             ));
  end
endtask

// Drain with B responses owed to the cores, change the mode, resume and run on
task automatic test_drain_owed(input srr_mode_e from_mode);
  srr_mode_e to_mode;
  int lead_core;
  int unsigned delay;
  int unsigned owed[NumCores];
  bit shown[NumCores];
  bit reached;
  bit resumed;
  logic [31:0] pair;
  logic [31:0] info;
  logic [31:0] count;
  logic [31:0] total_rollbacks;
  string what;
  string name;
  to_mode = (from_mode == MODE_SPLIT) ? MODE_LOCKSTEP : MODE_SPLIT;
  lead_core = (from_mode == MODE_SPLIT) ? 1 : 0;
  name = $sformatf(
      "drain_owed_%s_to_%s",
      srr_tb_top.u_tests.mode_name(
          from_mode
      ),
      srr_tb_top.u_tests.mode_name(
          to_mode
      )
  );
  what = $sformatf("%s: t_owed, B responses owed at the drain halt", name);
  begin_case(what);
  srr_tb_top.u_tests.prepare(from_mode, "t_owed", "t_owed", 256);
  owed_clear();
  owed_armed = 1'b1;
  owed_ids_from_pc(1'b1);
  pair = symbol_address(srr_tb_top.program_file[lead_core], "owed_pair");
  srr_tb_top.u_tests.check(pair != 0, {what, ": no symbol owed_pair"});
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(1500);

  // Measure the halt delay with nothing held, then aim the DRAIN so that the lead core's second
  // store of a pair runs in the cycle of its halt request
  owed_halt_delay(what, lead_core, delay);
  owed_resume(what, from_mode, resumed);
  srr_tb_top.wait_cycles(200);
  reached = 1'b0;
  for (int attempt = 0; attempt < int'(OwedAttempts) && !reached && resumed; attempt++) begin
    int lead;
    int spread;
    spread = (attempt + 1) / 2;
    lead   = int'(delay) - 1 + ((attempt % 2 == 0) ? spread : -spread);
    if (lead < 0 || lead > int'(OwedRunLength)) begin
      continue;
    end
    owed_attempt(what, lead_core, pair, lead, owed, shown);
    reached = owed[lead_core] >= 2 && shown[lead_core] && owed[1-lead_core] >= 1 &&
        shown[1-lead_core];
    if (from_mode == MODE_LOCKSTEP) begin
      reached = reached && owed[1] >= 2;
    end
    srr_tb_top.u_tests.note($sformatf(
                            "%s: attempt %0d, DRAIN %0d instructions ahead of the pair, case %s",
                            what,
                            attempt,
                            lead,
                            reached_text(
                                reached
                            )
                            ));
    owed_resume(what, reached ? to_mode : from_mode, resumed);
    if (!reached) begin
      srr_tb_top.wait_cycles(200);
    end
  end
  srr_tb_top.u_tests.check(reached, {
                           what, ": case not reached, no drain halt found the B responses owed"});
  if (!resumed) begin
    owed_ids_from_pc(1'b0);
    owed_clear();
    end_case(what, 0);
    return;
  end

  // The program ends as its golden run, every B has reached its own core, and nothing was logged
  srr_tb_top.u_tests.finish_program();
  for (int core = 0; core < NumCores; core++) begin
    srr_tb_top.u_tests.note($sformatf(
                            "%s: core%0d had %0d writes accepted and took %0d B, %0d shown out of order or unowed",
                            what,
                            core,
                            owed_accepted[core],
                            owed_taken[core],
                            owed_wrong[core]
                            ));
    srr_tb_top.u_tests.check(
        owed_writes[core].size() == 0 && owed_taken[core] == owed_accepted[core] &&
          owed_wrong[core] == 0,
        $sformatf(
        "%s: core%0d took %0d B for %0d writes, %0d shown wrongly",
        what,
        core,
        owed_taken[core],
        owed_accepted[core],
        owed_wrong[core]
        ));
  end
  if (to_mode == MODE_LOCKSTEP) begin
    srr_tb_top.u_tests.note($sformatf(
                            "%s: core1's inputs compared with core0's in %0d cycles after the restart",
                            what,
                            owed_mirror_checks
                            ));
    srr_tb_top.u_tests.check(owed_mirror_checks != 0 && owed_mirror_errors == 0, $sformatf(
                             "%s: %0d of %0d cycles where core1 did not see core0's inputs",
                             what,
                             owed_mirror_errors,
                             owed_mirror_checks
                             ));
  end
  srr_tb_top.u_tests.read_register(RegErrInfo, info);
  srr_tb_top.u_tests.read_register(RegErrCount, count);
  rollbacks(total_rollbacks);
  srr_tb_top.u_tests.check((info & ErrInfoValid) == 0 && count == 0 && total_rollbacks == 0,
                           $sformatf(
                           "%s: ERR_INFO %08x, ERR_COUNT %0d, %0d rollbacks, expected no error",
                           what,
                           info,
                           count,
                           total_rollbacks
                           ));
  owed_ids_from_pc(1'b0);
  owed_clear();
  end_case(what, 0);
endtask
