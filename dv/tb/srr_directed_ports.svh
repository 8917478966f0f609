// Held responses and refused wide stores on the core ports

localparam int unsigned HoldCycles = 6;
localparam int unsigned HoldCaseLimit = 20000;
localparam int unsigned HoldPlacements = 4;
localparam logic [31:0] WideStoreBase = 32'h9000_0000;
localparam logic [31:0] WideStoreData = 32'h5A5A_0000;
localparam logic [31:0] WidePreset = 32'hC0DE_0000;
localparam int unsigned WideSizeFirst = 3;
localparam int unsigned WideSizeLast = 7;

// Source of the beat that core 1 held
localparam int SourceNone = 0;
localparam int SourceMirror = 1;
localparam int SourceRecovery = 2;
localparam int SourceLate = 3;

// One held response beat: first cycle presented with its ready low, handshake, first and last
// payload seen
typedef struct {
  longint unsigned presented;
  longint unsigned taken;
  logic [38:0]     first;
  logic [38:0]     last;
  int unsigned     changes;
  bit              dropped;
} beat_watch_t;

function automatic string source_name(input int source);
  case (source)
    SourceMirror:   return "mirror";
    SourceRecovery: return "recovery answers";
    SourceLate:     return "after the restart";
    default:        return "none";
  endcase
endfunction

// Test hooks of one core model
task automatic hold_ready(input int core, input bit write_side, input int unsigned cycles);
  if (core == 0) begin
    if (write_side) srr_tb_top.u_core0.hold_write_ready(cycles);
    else srr_tb_top.u_core0.hold_read_ready(cycles);
  end else begin
    if (write_side) srr_tb_top.u_core1.hold_write_ready(cycles);
    else srr_tb_top.u_core1.hold_read_ready(cycles);
  end
endtask

task automatic inject_wide_store(input int core, input logic [31:0] addr, input logic [2:0] size);
  if (core == 0) begin
    srr_tb_top.u_core0.inject_write(addr, WideStoreData | 32'(size), 4'hF, size);
  end else begin
    srr_tb_top.u_core1.inject_write(addr, WideStoreData | 32'(size), 4'hF, size);
  end
endtask

function automatic bit core_hold_armed(input int core);
  if (core == 0) begin
    return srr_tb_top.u_core0.r_hold_q || srr_tb_top.u_core0.b_hold_q;
  end
  return srr_tb_top.u_core1.r_hold_q || srr_tb_top.u_core1.b_hold_q;
endfunction

function automatic logic [31:0] preset_value(input logic [31:0] address);
  return WidePreset | {16'd0, address[15:0]};
endfunction

// A word that only wide stores were sent to keeps its preset value
task automatic check_untouched(input string what, input logic [31:0] address);
  int unsigned writes;
  logic [31:0] value;
  writes = srr_tb_top.u_mem.writes_to(address);
  value  = srr_tb_top.u_mem.read_word(address);
  srr_tb_top.u_tests.check(
      writes == 0 && value == preset_value(address), $sformatf(
      "%s: word %08x written %0d times, holds %08x", what, address, writes, value));
endtask

// B or R payload as its fields
function automatic string beat_text(input bit write_side, input logic [38:0] payload);
  srr_axi_b_t b;
  srr_axi_r_t r;
  if (write_side) begin
    b = payload[$bits(srr_axi_b_t)-1:0];
    return $sformatf("BID %0d BRESP %0d", b.id, b.resp);
  end
  r = payload;
  return $sformatf("RID %0d RDATA %08x RRESP %0d RLAST %0d", r.id, r.data, r.resp, r.last);
endfunction

// Follow the first beat of a channel that waits with its ready low, until its handshake, and
// report every change before it. Call at every falling edge.
task automatic watch_beat(inout beat_watch_t watch, input string name, input bit write_side,
                          input logic valid, input logic ready, input logic [38:0] payload);
  longint unsigned now;
  now = srr_tb_top.cycle;
  if (watch.taken != 0 || watch.dropped) begin
    return;
  end
  if (watch.presented == 0) begin
    if (valid && !ready) begin
      watch.presented = now;
      watch.first = payload;
      watch.last = payload;
      $display("[%0d] %s beat presented with ready low: %s", now, name, beat_text(write_side,
                                                                                  payload));
    end
    return;
  end
  if (!valid) begin
    watch.dropped = 1'b1;
    srr_tb_top.error($sformatf(
                     "%s beat presented in cycle %0d dropped in cycle %0d before its handshake",
                     name,
                     watch.presented,
                     now
                     ));
    return;
  end
  if (payload !== watch.last) begin
    watch.changes++;
    srr_tb_top.error($sformatf(
                     "%s beat presented in cycle %0d changed in cycle %0d with VALID high, READY %0d: %s, was %s",
                     name,
                     watch.presented,
                     now,
                     ready,
                     beat_text(
                         write_side, payload
                     ),
                     beat_text(
                         write_side, watch.last
                     )
                     ));
    watch.last = payload;
  end
  if (ready) begin
    watch.taken = now;
    $display("[%0d] %s beat taken: %s", now, name, beat_text(write_side, payload));
  end
endtask

// Both cores run with nothing owed or presented on core 0's read side; for split mode, on
// either core
task automatic wait_cores_quiet(input string what);
  int unsigned waited;
  waited = 0;
  while (waited < 5000) begin
    @(negedge srr_tb_top.clk);
    waited++;
    if (waited >= 4 && srr_tb_top.core_halted == 2'b00 && srr_tb_top.at_halt == 2'b00 &&
        !srr_tb_top.dut_core_restore[0].abort && !srr_tb_top.dut_core_restore[0].halt &&
        !srr_tb_top.dut_core_restore[1].abort && !srr_tb_top.dut_core_restore[1].halt &&
        !srr_tb_top.core_axi_req[0].ar_valid && srr_tb_top.u_core0.reads_owed_q == 0) begin
      return;
    end
  end
  srr_tb_top.error({what, ": the cores did not run quietly within 5000 cycles"});
endtask

// Core 0 and, two cycles later, core 1 hold the ready of the next beat of one channel low for
// HoldCycles cycles. For B the beat is the SLVERR answer of a store with AWSIZE 3 that both cores
// present. Core 1's parity input is raised once, so that its error is flagged 2 or 3 cycles after
// core 0's request handshake (placements 0 and 1) or 2 or 3 cycles after core 0's beat is first
// presented (placements 2 and 3). The beat that core 1 holds must not change or drop before its
// handshake, whichever source presented it.
task automatic hold_case(input string what, input bit write_side, input int placement,
                         output int source);
  beat_watch_t watch0;
  beat_watch_t watch1;
  longint unsigned now;
  longint unsigned presented0;
  longint unsigned handshake0;
  longint unsigned hold1_cycle;
  longint unsigned raise_cycle;
  longint unsigned flag;
  longint unsigned abort_cycle;
  longint unsigned restart_cycle;
  string channel;
  string step;
  string request;
  bit seen;
  channel = write_side ? "B" : "R";
  step = $sformatf("%s, %s placement %0d", what, channel, placement);
  watch0 = '{presented: 0, taken: 0, first: '0, last: '0, changes: 0, dropped: 1'b0};
  watch1 = watch0;
  presented0 = 0;
  handshake0 = 0;
  hold1_cycle = 0;
  raise_cycle = 0;
  flag = 0;
  abort_cycle = 0;
  restart_cycle = 0;
  source = SourceNone;

  // Arm core 0 now and core 1 two cycles later, so that core 1 sees the same inputs
  wait_cores_quiet(step);
  if (write_side) begin
    inject_wide_store(0, WideStoreBase, 3'(WideSizeFirst));
  end else begin
    hold_ready(0, 1'b0, HoldCycles);
  end
  for (int unsigned steps = 1; steps <= HoldCaseLimit; steps++) begin
    srr_axi_req_t request0;
    srr_axi_rsp_t response0;
    srr_axi_req_t request1;
    srr_axi_rsp_t response1;
    @(negedge srr_tb_top.clk);
    now = srr_tb_top.cycle;
    request0 = srr_tb_top.dut_core_axi_req[0];
    response0 = srr_tb_top.dut_core_axi_rsp[0];
    request1 = srr_tb_top.dut_core_axi_req[1];
    response1 = srr_tb_top.dut_core_axi_rsp[1];
    if (steps == 2) begin
      if (write_side) begin
        inject_wide_store(1, WideStoreBase, 3'(WideSizeFirst));
      end else begin
        hold_ready(1, 1'b0, HoldCycles);
      end
    end

    // Core 0's request: the wide store arms the B holds once it is presented
    if (write_side) begin
      if (presented0 == 0 && request0.aw_valid && request0.aw.size > AxiSizeWord) begin
        presented0 = now;
        hold_ready(0, 1'b1, HoldCycles);
        hold1_cycle = now + 64'(StaggerCycles);
      end
      if (handshake0 == 0 && request0.aw_valid && request0.aw.size > AxiSizeWord &&
          response0.aw_ready) begin
        handshake0 = now;
      end
    end else if (handshake0 == 0 && request0.ar_valid && response0.ar_ready) begin
      handshake0 = now;
    end
    if (hold1_cycle == now) begin
      hold_ready(1, 1'b1, HoldCycles);
    end

    // Both held beats
    if (write_side) begin
      watch_beat(watch0, "core0 B", 1'b1, response0.b_valid, request0.b_ready, 39'(response0.b));
      watch_beat(watch1, "core1 B", 1'b1, response1.b_valid, request1.b_ready, 39'(response1.b));
    end else begin
      watch_beat(watch0, "core0 R", 1'b0, response0.r_valid, request0.r_ready, 39'(response0.r));
      watch_beat(watch1, "core1 R", 1'b0, response1.r_valid, request1.r_ready, 39'(response1.r));
    end

    // Raise core 1's parity input at the placement
    if (raise_cycle == 0) begin
      if (placement < 2 && handshake0 != 0) begin
        raise_cycle = handshake0 + 64'(placement);
      end else if (placement >= 2 && watch0.presented != 0) begin
        raise_cycle = watch0.presented + 64'(placement - 2);
      end
    end
    if (raise_cycle != 0 && raise_cycle == now && flag == 0) begin
      parity_now(1, flag);
    end

    // Abort and restart of core 1
    if (flag != 0 && abort_cycle == 0 && srr_tb_top.dut_core_restore[1].abort) begin
      abort_cycle = now;
    end
    if (flag != 0 && restart_cycle == 0 && srr_tb_top.dut_core_restore[1].restart) begin
      restart_cycle = now;
    end
    if (restart_cycle != 0 && now > restart_cycle + 4 &&
        (watch1.taken != 0 || watch1.dropped || watch1.presented == 0)) begin
      break;
    end
  end

  // Class the held beat by the source that presented it
  if (watch1.presented != 0 && flag != 0) begin
    if (watch1.presented <= flag) begin
      source = SourceMirror;
    end else if (restart_cycle == 0 || watch1.presented < restart_cycle) begin
      source = SourceRecovery;
    end else begin
      source = SourceLate;
    end
  end
  request = "AR handshake";
  if (write_side) begin
    request = "wide store AW handshake";
  end
  srr_tb_top.u_tests.note($sformatf(
                          "%s: core 0's %s in %0d, its beat in %0d, flag in %0d, abort in %0d, restart of core 1 in %0d",
                          step,
                          request,
                          handshake0,
                          watch0.presented,
                          flag,
                          abort_cycle,
                          restart_cycle
                          ));
  srr_tb_top.u_tests.note($sformatf(
                          "%s: core 1's beat presented in %0d by the %s (%s), taken in %0d (%s), %0d changes",
                          step,
                          watch1.presented,
                          source_name(
                              source
                          ),
                          beat_text(
                              write_side, watch1.first
                          ),
                          watch1.taken,
                          beat_text(
                              write_side, watch1.last
                          ),
                          watch1.changes
                          ));
  srr_tb_top.u_tests.check(flag != 0, {step, ": core 0's request or beat was not seen"});
  srr_tb_top.u_tests.check(abort_cycle == flag + 1, $sformatf(
                           "%s: abort rose in cycle %0d, flag in %0d", step, abort_cycle, flag));
  srr_tb_top.u_tests.check(watch1.presented != 0, {step, ": core 1 was presented no beat"});
  srr_tb_top.u_tests.check(watch1.taken != 0 && !watch1.dropped, {
                           step, ": core 1's held beat was never taken"});
  srr_tb_top.u_tests.check(watch0.taken != 0 && !watch0.dropped, {
                           step, ": core 0's held beat was never taken"});
  srr_tb_top.u_tests.check(restart_cycle != 0, {step, ": core 1 did not restart"});
  srr_tb_top.u_tests.check(!core_hold_armed(0) && !core_hold_armed(1), {
                           step, ": a ready hold is still waiting for its beat"});
  if (source == SourceMirror && watch1.taken <= flag) begin
    srr_tb_top.u_tests.note({step, ": the mirrored beat was taken before the error"});
    source = SourceNone;
  end

  // A VP starts a new retry count for the next case
  wait_vp(0, 5000, seen);
  srr_tb_top.u_tests.check(seen, {step, ": no VP after the restart"});
  srr_tb_top.wait_cycles(20);
endtask

// Lockstep: a beat held by core 1 across the error, from the mirror and from the recovery answers
task automatic test_lockstep_beat_hold();
  int unsigned reached[2][4];
  string what;
  what = "lockstep_beat_hold: sort, lockstep";
  begin_case(what);
  reached = '{default: 0};
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "sort", "", 256);
  srr_tb_top.u_mem.write_word(WideStoreBase, preset_value(WideStoreBase));
  srr_tb_top.u_model.preset_word(WideStoreBase, preset_value(WideStoreBase));
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  for (int side = 0; side < 2; side++) begin
    for (int placement = 0; placement < int'(HoldPlacements); placement++) begin
      int source;
      hold_case(what, side[0], placement, source);
      reached[side][source]++;
    end
  end

  // Every source of core 1's held beat is reached on both channels
  for (int side = 0; side < 2; side++) begin
    string channel;
    channel = (side == 1) ? "B" : "R";
    srr_tb_top.u_tests.note($sformatf(
                            "%s: %s beats held by core 1 across the error, %0d from the mirror, %0d from the recovery answers, %0d not crossing",
                            what,
                            channel,
                            reached[side][SourceMirror],
                            reached[side][SourceRecovery],
                            reached[side][SourceNone] + reached[side][SourceLate]
                            ));
    srr_tb_top.u_tests.check(reached[side][SourceMirror] != 0, $sformatf(
                             "%s: no %s beat from the mirror held across the error", what, channel
                             ));
    srr_tb_top.u_tests.check(reached[side][SourceRecovery] != 0, $sformatf(
                             "%s: no %s beat from the recovery answers held", what, channel));
  end

  // The program ends as its golden run, and the wide stores left memory alone
  srr_tb_top.u_tests.finish_program();
  check_untouched(what, WideStoreBase);
  end_case(what, 2 * HoldPlacements);
endtask

// Stores with AWSIZE 3 to 7 from running cores, in lockstep (core 1 two cycles after core 0) or
// in split mode (both cores at once). Each is answered SLVERR with no side effect, the next store
// commits, and the program ends as its golden run.
task automatic test_oversize_store(input srr_mode_e mode);
  string what;
  logic [31:0] rollbacks_before;
  logic [31:0] rollbacks_after;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [31:0] info;
  logic [31:0] address;
  int unsigned reached;
  int cores;
  string name;
  name = srr_tb_top.u_tests.mode_name(mode);
  what = $sformatf("%s_oversize_store: sort, %s", name, name);
  begin_case(what);
  cores = (mode == MODE_SPLIT) ? 2 : 1;
  srr_tb_top.u_tests.prepare(mode, "sort", "sort", 256);
  for (int unsigned size = WideSizeFirst; size <= WideSizeLast; size++) begin
    for (int core = 0; core < cores; core++) begin
      address = WideStoreBase + 32'(256 * size + 16 * core);
      srr_tb_top.u_mem.write_word(address, preset_value(address));
      srr_tb_top.u_model.preset_word(address, preset_value(address));
    end
  end
  srr_tb_top.boot();
  srr_tb_top.wait_cycles(800);
  clear_error_log();
  rollbacks(rollbacks_before);
  srr_tb_top.u_tests.read_register(RegErrCount, count_before);

  reached = 0;
  for (int unsigned size = WideSizeFirst; size <= WideSizeLast; size++) begin
    longint unsigned accepted[NumCores];
    longint unsigned answered[NumCores];
    logic [1:0] resp[NumCores];
    longint unsigned next_commit;
    logic [31:0] next_address;
    int unsigned discards;
    string step;
    step = $sformatf("%s, AWSIZE %0d", what, size);
    accepted = '{default: 0};
    answered = '{default: 0};
    resp = '{default: 2'b00};
    next_commit = 0;
    next_address = '0;
    discards = discard_cycles[0].size() + discard_cycles[1].size();

    // Core 0 presents the store now; core 1 follows two cycles later in lockstep, at once in split
    wait_cores_quiet(step);
    inject_wide_store(0, WideStoreBase + 32'(256 * size), 3'(size));
    if (mode == MODE_SPLIT) begin
      inject_wide_store(1, WideStoreBase + 32'(256 * size + 16), 3'(size));
    end
    for (int unsigned steps = 1; steps <= 400; steps++) begin
      @(negedge srr_tb_top.clk);
      if (mode == MODE_LOCKSTEP && steps == 2) begin
        inject_wide_store(1, WideStoreBase + 32'(256 * size), 3'(size));
      end
      for (int core = 0; core < NumCores; core++) begin
        srr_axi_req_t request;
        srr_axi_rsp_t response;
        request  = srr_tb_top.dut_core_axi_req[core];
        response = srr_tb_top.dut_core_axi_rsp[core];
        if (accepted[core] != 0 && answered[core] == 0 && response.b_valid && request.b_ready) begin
          answered[core] = srr_tb_top.cycle;
          resp[core] = response.b.resp;
        end
        if (accepted[core] == 0 && request.aw_valid && request.aw.size == 3'(size) &&
            response.aw_ready) begin
          accepted[core] = srr_tb_top.cycle;
        end
      end

      // The next store of core 0 that commits
      if (answered[0] != 0 && next_commit == 0 && srr_tb_top.dut_core_commit[0].valid &&
          srr_tb_top.dut_core_commit[0].store_valid) begin
        next_commit  = srr_tb_top.cycle;
        next_address = srr_tb_top.dut_core_commit[0].store_addr;
      end
      if (next_commit != 0 && srr_tb_top.cycle > next_commit + 64) begin
        break;
      end
    end
    srr_tb_top.u_tests.read_register(RegErrInfo, info);
    srr_tb_top.u_tests.read_register(RegErrAddr, address);
    srr_tb_top.u_tests.note($sformatf(
                            "%s: accepted in %0d and %0d, answered %0d in %0d and %0d in %0d, next store of core 0 to %08x committed in %0d, %0d discards, ERR_INFO %08x, ERR_ADDR %08x",
                            step,
                            accepted[0],
                            accepted[1],
                            resp[0],
                            answered[0],
                            resp[1],
                            answered[1],
                            next_address,
                            next_commit,
                            discard_cycles[0].size() + discard_cycles[1].size() - discards,
                            info,
                            address
                            ));
    if (answered[0] != 0 && answered[1] != 0) begin
      reached++;
    end
    for (int core = 0; core < NumCores; core++) begin
      srr_tb_top.u_tests.check(answered[core] != 0 && resp[core] == AxiRespSlverr, $sformatf(
                               "%s: core %0d got BRESP %0d in cycle %0d, expected SLVERR",
                               step,
                               core,
                               resp[core],
                               answered[core]
                               ));
    end
    srr_tb_top.u_tests.check(next_commit != 0, {step, ": no store of core 0 committed after it"});
    srr_tb_top.u_tests.check(discard_cycles[0].size() + discard_cycles[1].size() == discards, {
                             step, ": a rollback followed"});
    srr_tb_top.u_tests.check(
        (info & ErrInfoValid) == 0, $sformatf(
        "%s: ERR_INFO %08x, ERR_ADDR %08x, expected no error", step, info, address));

    // A VP between sizes starts a new retry count after a rollback
    if ((info & ErrInfoValid) != 0) begin
      bit seen;
      clear_error_log();
      wait_vp(0, 5000, seen);
    end
  end

  // No rollback or error counted, then the golden run and untouched words
  rollbacks(rollbacks_after);
  srr_tb_top.u_tests.read_register(RegErrCount, count_after);
  srr_tb_top.u_tests.note($sformatf(
                          "%s: %0d of %0d sizes answered on both cores, rollbacks %0d to %0d, ERR_COUNT %0d to %0d",
                          what,
                          reached,
                          WideSizeLast - WideSizeFirst + 1,
                          rollbacks_before,
                          rollbacks_after,
                          count_before,
                          count_after
                          ));
  srr_tb_top.u_tests.check(reached == WideSizeLast - WideSizeFirst + 1, {
                           what, ": a size was not answered on both cores"});
  srr_tb_top.u_tests.check(rollbacks_after == rollbacks_before, {what, ": CNT_RB_* changed"});
  srr_tb_top.u_tests.check(count_after == count_before, {what, ": ERR_COUNT changed"});
  srr_tb_top.u_tests.finish_program();
  for (int unsigned size = WideSizeFirst; size <= WideSizeLast; size++) begin
    for (int core = 0; core < cores; core++) begin
      address = WideStoreBase + 32'(256 * size + 16 * core);
      check_untouched(what, address);
    end
  end
  end_case(what, 0);
endtask
