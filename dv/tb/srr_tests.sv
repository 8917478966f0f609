// Directed and random top-level tests

// Answers that carry no meaning are collected and left unchecked
/* verilator lint_off UNUSEDSIGNAL */
module srr_tests;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;
  import srr_tb_pkg::*;

  localparam logic [31:0] IdValue = 32'h5352_0100;
  localparam int unsigned HandshakeTimeout = 2000;
  localparam int unsigned PollLimit = 20000;
  localparam logic [6:0] SystemOpcode = 7'b1110011;
  localparam logic [31:0] PlainMemory = 32'h9000_0000;
  localparam logic [31:0] SlverrOffset = 32'h0008_0000;
  localparam int unsigned NumRollbackCauses = 13;

  // Raw drivers, forced over the bench's own when a test needs a port to itself
  srr_axi_req_t [NumCores-1:0] core_drive;
  srr_axi_req_t [NumCores-1:0] port_request;
  srr_axi_rsp_t [NumCores-1:0] core_response;
  logic [NumCores-1:0] port_taken;
  srr_apb_req_t apb_drive;
  logic [31:0] random_state;

  // A taken port hears the test instead of its core, and the core hears nothing
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      port_request[core]  = port_taken[core] ? core_drive[core] : srr_tb_top.core_axi_req[core];
      core_response[core] = port_taken[core] ? '0 : srr_tb_top.dut_core_axi_rsp[core];
    end
  end

  initial begin
    port_taken = '0;
    core_drive = '0;
  end

  string program_names[4] = '{"sort", "crc", "matmul", "list"};

  // Messages
  task automatic note(input string message);
    srr_tb_top.note(message);
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      srr_tb_top.error(message);
    end
  endtask

  function automatic logic [31:0] draw();
    return xorshift32(random_state);
  endfunction

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return low + (draw() % (high - low + 1));
  endfunction

  function automatic string mode_name(input srr_mode_e mode);
    return (mode == MODE_SPLIT) ? "split" : "lockstep";
  endfunction

  // Memory timing back to the plusarg-free defaults
  task automatic memory_defaults();
    srr_tb_top.u_mem.set_read_latency(2, 12);
    srr_tb_top.u_mem.set_write_latency(20);
    srr_tb_top.u_mem.set_write_outstanding(8);
    srr_tb_top.u_mem.set_ready_percent(70);
    for (int index = 0; index < 4; index++) begin
      srr_tb_top.u_mem.set_error_range(2'(index), 32'h0, 32'h0, AxiRespOkay);
    end
  endtask

  // Reset, then load a program for every core of the mode
  task automatic prepare(input srr_mode_e mode, input string name0, input string name1,
                         input int unsigned interval);
    srr_tb_top.reset();
    srr_tb_top.mode = mode;
    srr_tb_top.interval = interval;
    memory_defaults();
    srr_tb_top.u_mem.clear_counters();
    srr_tb_top.u_periph.clear_counters();
    for (int core = 0; core < NumCores; core++) begin
      srr_tb_top.program_loaded[core] = 1'b0;
    end
    srr_tb_top.load_program(0, {name0, "_0.hex"});
    if (mode == MODE_SPLIT) begin
      srr_tb_top.load_program(1, {name1, "_1.hex"});
    end
  endtask

  // Let the program end, drain, and compare with the golden state and the model
  task automatic finish_program();
    bit escalated;
    escalated = 1'b0;
    fork
      srr_tb_top.wait_halt();
      begin
        wait (srr_tb_top.reset_request);
        escalated = 1'b1;
      end
    join_any
    disable fork;
    if (escalated) begin
      srr_tb_top.error("the block escalated before the program ended");
      return;
    end
    srr_tb_top.quiesce();
    srr_tb_top.check_final();
    srr_tb_top.u_model.check_drained();
  endtask

  // Registers
  task automatic read_register(input logic [11:0] addr, output logic [31:0] value);
    srr_tb_top.reg_read(addr, value);
  endtask

  task automatic expect_register(input logic [11:0] addr, input logic [31:0] expected,
                                 input logic [31:0] mask, input string what);
    logic [31:0] value;
    logic slverr;
    srr_tb_top.u_apb.read(addr, value, slverr);
    check(!slverr, $sformatf("%s: read of %03x got PSLVERR", what, addr));
    check((value & mask) == (expected & mask), $sformatf(
          "%s: register %03x reads %08x, expected %08x under mask %08x",
          what,
          addr,
          value,
          expected,
          mask
          ));
  endtask

  task automatic expect_write_error(input logic [11:0] addr, input logic [31:0] data,
                                    input string what);
    logic slverr;
    srr_tb_top.u_apb.write(addr, data, slverr);
    check(slverr, $sformatf("%s: write of %08x to %03x did not get PSLVERR", what, data, addr));
  endtask

  task automatic expect_read_error(input logic [11:0] addr, input string what);
    logic [31:0] value;
    logic slverr;
    srr_tb_top.u_apb.read(addr, value, slverr);
    check(slverr, $sformatf("%s: read of %03x did not get PSLVERR", what, addr));
  endtask

  task automatic expect_write_okay(input logic [11:0] addr, input logic [31:0] data,
                                   input string what);
    logic slverr;
    srr_tb_top.u_apb.write(addr, data, slverr);
    check(!slverr, $sformatf("%s: write of %08x to %03x got PSLVERR", what, data, addr));
  endtask

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] expected,
                             input string what);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    forever begin
      read_register(RegStatus, status);
      if ((status & mask) == expected) begin
        return;
      end
      polls++;
      if (polls > PollLimit / 4) begin
        srr_tb_top.error($sformatf("%s: STATUS stays %08x", what, status));
        return;
      end
    end
  endtask

  // One APB write with any PSTRB, driven over the bench's master
  task automatic apb_write_strobed(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, output logic slverr);
    int unsigned waited;
    @(negedge srr_tb_top.clk);
    apb_drive = '0;
    force srr_tb_top.apb_req = apb_drive;
    apb_drive.psel   = 1'b1;
    apb_drive.pwrite = 1'b1;
    apb_drive.paddr  = addr;
    apb_drive.pwdata = data;
    apb_drive.pstrb  = strb;
    @(negedge srr_tb_top.clk);
    apb_drive.penable = 1'b1;
    waited = 0;
    slverr = 1'b0;
    forever begin
      #1ns;
      if (srr_tb_top.apb_rsp.pready) begin
        slverr = srr_tb_top.apb_rsp.pslverr;
        @(negedge srr_tb_top.clk);
        break;
      end
      @(negedge srr_tb_top.clk);
      waited++;
      if (waited > HandshakeTimeout) begin
        srr_tb_top.error("raw APB write never got PREADY");
        break;
      end
    end
    apb_drive = '0;
    release srr_tb_top.apb_req;
  endtask

  // Take a core port away from its core model
  task automatic attach_core_port(input int core);
    core_drive[core] = '0;
    core_drive[core].b_ready = 1'b1;
    core_drive[core].r_ready = 1'b1;
    if (port_taken == '0) begin
      force srr_tb_top.dut_core_axi_req = port_request;
      force srr_tb_top.core_axi_rsp = core_response;
    end
    port_taken[core] = 1'b1;
  endtask

  task automatic detach_core_port(input int core);
    core_drive[core] = '0;
    port_taken[core] = 1'b0;
    if (port_taken == '0) begin
      release srr_tb_top.dut_core_axi_req;
      release srr_tb_top.core_axi_rsp;
    end
  endtask

  function automatic srr_axi_rsp_t port_response(input int core);
    return srr_tb_top.dut_core_axi_rsp[core];
  endfunction

  // One write of len + 1 beats on a taken core port; call it just after a falling edge
  task automatic core_write(input int core, input logic [31:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [31:0] data, input logic [3:0] strb,
                            output logic [1:0] resp, output bit done);
    int unsigned beats;
    int unsigned waited;
    bit aw_handshake;
    bit w_handshake;
    bit b_handshake;
    srr_axi_rsp_t response;
    core_drive[core].aw_valid = 1'b1;
    core_drive[core].aw.id = 4'(core + 3);
    core_drive[core].aw.addr = addr;
    core_drive[core].aw.len = len;
    core_drive[core].aw.size = size;
    core_drive[core].aw.burst = AxiBurstIncr;
    core_drive[core].w_valid = 1'b1;
    core_drive[core].w.data = data;
    core_drive[core].w.strb = strb;
    core_drive[core].w.last = (len == 8'd0);
    beats = 0;
    waited = 0;
    done = 1'b0;
    resp = 2'b00;
    forever begin
      #1ns;
      response = port_response(core);
      aw_handshake = core_drive[core].aw_valid && response.aw_ready;
      w_handshake = core_drive[core].w_valid && response.w_ready;
      b_handshake = response.b_valid && core_drive[core].b_ready && !core_drive[core].aw_valid &&
          !core_drive[core].w_valid;
      if (b_handshake) begin
        resp = response.b.resp;
        check(response.b.id == 4'(core + 3), $sformatf(
              "core%0d B carries ID %0d", core, response.b.id));
      end
      @(negedge srr_tb_top.clk);
      if (aw_handshake) begin
        core_drive[core].aw_valid = 1'b0;
      end
      if (w_handshake) begin
        beats++;
        if (beats > len) begin
          core_drive[core].w_valid = 1'b0;
        end else begin
          core_drive[core].w.data = data + beats;
          core_drive[core].w.last = (beats == int'(len));
        end
      end
      if (b_handshake) begin
        done = 1'b1;
        return;
      end
      waited++;
      if (waited > HandshakeTimeout) begin
        srr_tb_top.error($sformatf("core%0d write to %08x never completed", core, addr));
        core_drive[core].aw_valid = 1'b0;
        core_drive[core].w_valid  = 1'b0;
        return;
      end
    end
  endtask

  // One read on a taken core port; call it just after a falling edge
  task automatic core_read(input int core, input logic [31:0] addr, input logic [7:0] len,
                           input logic [2:0] size, output logic [31:0] data,
                           output logic [1:0] resp, output int unsigned beats,
                           output bit last_error);
    int unsigned waited;
    bit ar_handshake;
    bit r_handshake;
    srr_axi_rsp_t response;
    core_drive[core].ar_valid = 1'b1;
    core_drive[core].ar.id = 4'(core + 5);
    core_drive[core].ar.addr = addr;
    core_drive[core].ar.len = len;
    core_drive[core].ar.size = size;
    core_drive[core].ar.burst = AxiBurstIncr;
    beats = 0;
    waited = 0;
    data = '0;
    resp = 2'b00;
    last_error = 1'b0;
    forever begin
      #1ns;
      response = port_response(core);
      ar_handshake = core_drive[core].ar_valid && response.ar_ready;
      r_handshake = response.r_valid && core_drive[core].r_ready && !core_drive[core].ar_valid;
      if (r_handshake) begin
        beats++;
        data = response.r.data;
        resp = response.r.resp;
        check(response.r.id == 4'(core + 5), $sformatf(
              "core%0d R carries ID %0d", core, response.r.id));
        if (response.r.last != (beats == int'(len) + 1)) begin
          last_error = 1'b1;
        end
      end
      @(negedge srr_tb_top.clk);
      if (ar_handshake) begin
        core_drive[core].ar_valid = 1'b0;
      end
      if (r_handshake && beats == int'(len) + 1) begin
        return;
      end
      waited++;
      if (waited > HandshakeTimeout) begin
        srr_tb_top.error($sformatf("core%0d read of %08x never completed", core, addr));
        core_drive[core].ar_valid = 1'b0;
        return;
      end
    end
  endtask

  // Sum of every rollback counter
  task automatic read_rollbacks(output logic [31:0] total);
    logic [31:0] value;
    total = 0;
    for (int cause = 1; cause <= NumRollbackCauses; cause++) begin
      logic slverr;

      // Causes 9 to 12 never roll back and have no counter
      if (cause >= 9 && cause <= 12) begin
        continue;
      end
      srr_tb_top.u_apb.read(12'(RegCntRollback0 + 4 * cause), value, slverr);
      if (!slverr) begin
        total += value;
      end
    end
  endtask

  // Wait until core c is about to retire a SYSTEM instruction of main
  task automatic wait_system_issue(input int core, input int unsigned after_cycles);
    int unsigned waited;
    srr_tb_top.wait_cycles(after_cycles);
    waited = 0;
    forever begin
      @(negedge srr_tb_top.clk);
      #1ns;
      if (core == 0 && !srr_tb_top.u_core0.halted_q &&
          srr_tb_top.u_core0.insn_q[6:0] == SystemOpcode) begin
        return;
      end
      if (core == 1 && !srr_tb_top.u_core1.halted_q &&
          srr_tb_top.u_core1.insn_q[6:0] == SystemOpcode) begin
        return;
      end
      waited++;
      if (waited > 100000) begin
        srr_tb_top.error("no SYSTEM instruction reached");
        return;
      end
    end
  endtask

  // Inject only into a running core, so that every upset starts its own rollback
  task automatic raise_parity(input int core);
    int unsigned waited;
    waited = 0;
    while ((core == 0 ? srr_tb_top.u_core0.halted_q : srr_tb_top.u_core1.halted_q) &&
           waited < PollLimit) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    raise_parity_now(core);
  endtask

  task automatic raise_parity_now(input int core);
    if (core == 0) begin
      srr_tb_top.u_core0.raise_parity_error();
    end else begin
      srr_tb_top.u_core1.raise_parity_error();
    end
  endtask

  // The four programs against the golden state
  task automatic test_programs(input srr_mode_e mode);
    for (int index = 0; index < 4; index++) begin
      note($sformatf("programs: %s in %s mode", program_names[index], mode_name(mode)));
      prepare(mode, program_names[index], program_names[(index+1)%4], 256);
      srr_tb_top.boot();
      finish_program();
    end
  endtask

  // Partial stores one cycle apart and loads right behind stores
  task automatic test_store_merge();
    int unsigned intervals[2] = '{16, 256};
    for (int mode = 0; mode < 2; mode++) begin
      foreach (intervals[index]) begin
        note($sformatf(
             "store_merge: %s mode, interval %0d", mode_name(srr_mode_e'(mode)), intervals[index]));
        prepare(srr_mode_e'(mode), "t_merge", "t_merge", intervals[index]);
        srr_tb_top.boot();
        finish_program();
      end
    end
  endtask

  // Loads with bytes from the open epoch, validated entries and memory
  task automatic test_load_sources();
    int unsigned minimum;
    int unsigned maximum;
    longint unsigned count;
    longint unsigned earlier[6];
    for (int mode = 0; mode < 2; mode++) begin
      note($sformatf(
           "load_sources: %s mode, drain writes held 200 cycles, reads take 4",
           mode_name(
               srr_mode_e'(mode)
           )
           ));
      prepare(srr_mode_e'(mode), "t_sources", "t_sources", 256);

      // Keep validated entries in the journal while the loads look them up
      srr_tb_top.u_mem.set_write_latency(200);
      srr_tb_top.u_mem.set_ready_percent(100);
      srr_tb_top.u_mem.set_read_latency(4, 4);
      for (int index = 0; index < 6; index++) begin
        srr_tb_top.u_model.latency_report(index, minimum, maximum, earlier[index]);
      end
      srr_tb_top.boot();
      finish_program();
      for (int index = 0; index < 5; index++) begin
        srr_tb_top.u_model.latency_report(index, minimum, maximum, count);
        if (count != earlier[index]) begin
          note($sformatf(
               "load_sources: %s, %s: latency %0d to %0d cycles",
               mode_name(
                   srr_mode_e'(mode)
               ),
               srr_tb_top.u_model.load_class_name(
                   index
               ),
               minimum,
               maximum
               ));
        end
      end
      srr_tb_top.u_model.latency_report(4, minimum, maximum, count);
      check(count > earlier[4], "load_sources: no load took bytes from both journal and memory");
      srr_tb_top.u_model.latency_report(2, minimum, maximum, count);
      check(count > earlier[2], "load_sources: no load needed two entries of one bank");
    end
  endtask

  // Load latency from the AR handshake to the R handshake, by the sources the lookup found
  localparam int unsigned NumLatencyClasses = 7;
  localparam int unsigned LatencyReadCycles = 4;

  bit latency_watch;
  longint unsigned latency_accept[NumCores][$];
  int unsigned latency_pending_class[NumCores][$];
  int unsigned latency_minimum[NumLatencyClasses];
  int unsigned latency_maximum[NumLatencyClasses];
  longint unsigned latency_loads[NumLatencyClasses];

  initial begin
    latency_watch = 1'b0;
  end

  function automatic string latency_class_name(input int unsigned index);
    case (index)
      0: return "memory only";
      1: return "in-flight bytes";
      2: return "one journal entry";
      3: return "two entries, different banks";
      4: return "two entries, one bank";
      5: return "journal and memory";
      default: return "other";
    endcase
  endfunction

  // Name the sources of a load from its lookup: in-flight lanes, supplying entries and memory
  function automatic int unsigned latency_class(input srr_load_lookup_t lookup,
                                                input logic [JournalEntries-1:0] match,
                                                input srr_tag_t [JournalEntries-1:0] tags);
    int unsigned entries;
    int unsigned first_slot;
    int unsigned second_slot;
    srr_strb_t   covered;
    covered = lookup.inflight_lanes;
    entries = 0;
    first_slot = 0;
    second_slot = 0;
    for (int slot = 0; slot < int'(JournalEntries); slot++) begin
      if (match[slot] && tags[slot].written && !(tags[slot].validated &&
                                                  tags[slot].newer_validated)) begin
        if (entries == 0) begin
          first_slot = slot;
        end else begin
          second_slot = slot;
        end
        entries++;
        covered |= tags[slot].mask;
      end
    end
    if ((lookup.lanes & ~covered) != '0) begin
      return (covered == '0) ? 0 : 5;
    end
    if (lookup.inflight_lanes != '0) begin
      return (entries == 0) ? 1 : 6;
    end
    if (entries == 1) begin
      return 2;
    end
    if (entries == 2) begin
      return (first_slot % NumBanks != second_slot % NumBanks) ? 3 : 4;
    end
    return 6;
  endfunction

  // Watch every core port and the journal lookups while the test runs
  always @(posedge srr_tb_top.clk) begin
    if (latency_watch) begin
      // Lockstep core 1 gets core 0's answers and looks nothing up, so only core 0 is timed
      for (int core = 0; core < ((srr_tb_top.mode == MODE_SPLIT) ? NumCores : 1); core++) begin
        if (srr_tb_top.core_axi_req[core].ar_valid && srr_tb_top.core_axi_rsp[core].ar_ready) begin
          latency_accept[core].push_back(srr_tb_top.cycle);
        end
        if (srr_tb_top.core_axi_rsp[core].r_valid && srr_tb_top.core_axi_req[core].r_ready &&
            latency_accept[core].size() != 0) begin
          int unsigned index;
          int unsigned latency;
          index = NumLatencyClasses - 1;
          if (latency_pending_class[core].size() != 0) begin
            index = latency_pending_class[core].pop_front();
          end
          latency = int'(srr_tb_top.cycle - latency_accept[core].pop_front());
          if (latency_loads[index] == 0 || latency < latency_minimum[index]) begin
            latency_minimum[index] = latency;
          end
          if (latency > latency_maximum[index]) begin
            latency_maximum[index] = latency;
          end
          latency_loads[index]++;
        end
      end
      if (srr_tb_top.u_dut.u_journal.journal_forward_lookup_valid_o &&
          srr_tb_top.u_dut.u_journal.forward_journal_lookup_ready_i) begin
        latency_pending_class[srr_tb_top.u_dut.u_journal.journal_forward_lookup_o.core].push_back(
            latency_class(
            srr_tb_top.u_dut.u_journal.journal_forward_lookup_o,
            srr_tb_top.u_dut.u_journal.journal_forward_lookup_match_o,
            srr_tb_top.u_dut.u_journal.journal_tags_o
            ));
      end
    end
  end

  // Run the latency program in each mode with fixed memory timing and print one table per mode
  task automatic test_load_latency();
    for (int mode = 0; mode < 2; mode++) begin
      note($sformatf(
           "load_latency: %s mode, memory reads take %0d cycles, drain writes 200",
           mode_name(
               srr_mode_e'(mode)
           ),
           LatencyReadCycles
           ));
      prepare(srr_mode_e'(mode), "t_latency", "t_latency", 256);

      // Keep validated entries in the journal while the loads look them up
      srr_tb_top.u_mem.set_write_latency(200);
      srr_tb_top.u_mem.set_ready_percent(100);
      srr_tb_top.u_mem.set_read_latency(LatencyReadCycles, LatencyReadCycles);
      for (int index = 0; index < int'(NumLatencyClasses); index++) begin
        latency_minimum[index] = 0;
        latency_maximum[index] = 0;
        latency_loads[index]   = 0;
      end
      for (int core = 0; core < NumCores; core++) begin
        latency_accept[core].delete();
        latency_pending_class[core].delete();
      end
      latency_watch = 1'b1;
      srr_tb_top.boot();
      finish_program();
      latency_watch = 1'b0;

      note($sformatf(
           "load_latency: %s mode, AR handshake to R handshake in cycles",
           mode_name(
               srr_mode_e'(mode)
           )
           ));
      for (int index = 0; index < int'(NumLatencyClasses); index++) begin
        if (latency_loads[index] != 0) begin
          note($sformatf(
               "load_latency:   %-30s %3d to %3d over %0d loads",
               latency_class_name(
                   index
               ),
               latency_minimum[index],
               latency_maximum[index],
               latency_loads[index]
               ));
        end
      end

      // Every class the mode can form must have been measured
      for (int index = 0; index < 5; index++) begin
        if (index == 3 && srr_mode_e'(mode) == MODE_SPLIT) begin
          continue;
        end
        check(latency_loads[index] != 0, $sformatf(
              "load_latency: no load of class %s", latency_class_name(index)));
      end
      check(latency_loads[NumLatencyClasses-1] == 0, "load_latency: a load fell in no class");
    end
  endtask

  // A full journal while memory stalls
  task automatic test_full_journal();
    logic [31:0] occupancy;
    logic [31:0] stall0;
    logic [31:0] stall1;
    logic [31:0] peak;
    for (int mode = 0; mode < 2; mode++) begin
      note($sformatf("full_journal: %s mode", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_fill", "t_fill", 256);
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(300);

      // Stall every memory channel until the journal is full
      srr_tb_top.u_mem.set_ready_percent(0);
      srr_tb_top.wait_cycles(3000);
      read_register(RegOccupancy, occupancy);
      read_register(RegCntFullStall0, stall0);
      read_register(RegCntFullStall1, stall1);
      read_register(RegPeakOccupancy, peak);
      note($sformatf(
           "full_journal: occupancy %0d, peak %0d, stall cycles %0d and %0d",
           occupancy,
           peak,
           stall0,
           stall1
           ));
      check(occupancy == JournalEntries, $sformatf(
            "full_journal: occupancy %0d with memory stalled", occupancy));
      check(peak == JournalEntries, $sformatf("full_journal: peak occupancy %0d", peak));
      check(stall0 != 0, "full_journal: no stall cycles counted for core 0");
      if (srr_mode_e'(mode) == MODE_SPLIT) begin
        check(stall1 != 0, "full_journal: no stall cycles counted for core 1");
      end

      // Let memory run again; nothing may be lost or reordered
      srr_tb_top.u_mem.set_ready_percent(70);
      finish_program();
    end
  endtask

  // SLVERR on drain writes
  task automatic test_drain_slverr();
    logic [31:0] page;
    logic [31:0] count;
    logic [31:0] info;
    logic [31:0] addr;
    logic [31:0] status;
    int unsigned responses;
    for (int mode = 0; mode < 2; mode++) begin
      note($sformatf("drain_slverr: %s mode", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_slverr", "t_slverr", 256);
      for (int core = 0; core < NumCores; core++) begin
        if (srr_mode_e'(mode) == MODE_SPLIT || core == 0) begin
          page = (srr_tb_top.entry_addr[core] + SlverrOffset) & 32'hFFFF_F000;
          srr_tb_top.u_mem.set_error_range(2'(core), page, 32'h1000, AxiRespSlverr);
        end
      end
      srr_tb_top.reg_write(RegIrqEnable, IrqDrainError);
      srr_tb_top.boot();
      finish_program();

      // Every failed write is counted, the first is logged, and the interrupt is raised
      responses = srr_tb_top.u_mem.error_responses;
      read_register(RegCntSlverr, count);
      read_register(RegErrInfo, info);
      read_register(RegErrAddr, addr);
      read_register(RegIrqStatus, status);
      note($sformatf(
           "drain_slverr: %0d error responses, CNT_SLVERR %0d, ERR_INFO %08x at %08x",
           responses,
           count,
           info,
           addr
           ));
      check(responses != 0, "drain_slverr: the memory gave no error response");
      check(count == responses, $sformatf(
            "drain_slverr: CNT_SLVERR %0d, memory answered %0d", count, responses));
      check(info[31] && info[3:0] == 4'(ERR_DRAIN_RESPONSE) && info[5], $sformatf(
            "drain_slverr: ERR_INFO %08x", info));
      page = (srr_tb_top.entry_addr[info[4]] + SlverrOffset) & 32'hFFFF_F000;
      check(addr >= page && addr < page + 40, $sformatf("drain_slverr: ERR_ADDR %08x", addr));
      check((status & IrqDrainError) != 0, "drain_slverr: DRAIN_ERR status not set");
      check(srr_tb_top.irq, "drain_slverr: irq_o low with DRAIN_ERR enabled");

      // Clearing the status drops the interrupt, clearing the log empties it
      srr_tb_top.reg_write(RegIrqStatus, IrqDrainError);
      srr_tb_top.wait_cycles(2);
      check(!srr_tb_top.irq, "drain_slverr: irq_o stays high after the clear");
      srr_tb_top.reg_write(RegErrInfo, ErrInfoValid);
      expect_register(RegErrInfo, 32'h0, ErrInfoValid, "drain_slverr: log cleared");
    end
  endtask

  // Bursts and wide transfers on a core port get SLVERR with no side effect
  task automatic test_core_bursts();
    logic [1:0] resp;
    logic [31:0] data;
    logic [31:0] value;
    int unsigned beats;
    longint unsigned writes_before;
    bit done;
    bit last_error;
    note("core_bursts: split mode, core 0's port driven directly");
    prepare(MODE_SPLIT, "t_spin", "t_spin", 256);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(400);
    srr_tb_top.u_mem.write_word(PlainMemory, 32'h8765_4321);
    srr_tb_top.u_model.preset_word(PlainMemory, 32'h8765_4321);
    srr_tb_top.u_mem.write_word(PlainMemory + 4, 32'hCAFE_F00D);
    srr_tb_top.u_model.preset_word(PlainMemory + 4, 32'hCAFE_F00D);
    writes_before = srr_tb_top.u_mem.write_beats;
    attach_core_port(0);
    @(negedge srr_tb_top.clk);

    // Write bursts of 2 and 4 beats
    core_write(0, PlainMemory, 8'd3, 3'd2, 32'h1111_0000, 4'hF, resp, done);
    check(done && resp == AxiRespSlverr, $sformatf("core_bursts: 4-beat write answered %0d", resp));
    core_write(0, PlainMemory + 8, 8'd1, 3'd2, 32'h2222_0000, 4'hF, resp, done);
    check(done && resp == AxiRespSlverr, $sformatf("core_bursts: 2-beat write answered %0d", resp));

    // A write wider than the bus
    core_write(0, PlainMemory, 8'd0, 3'd3, 32'h3333_0000, 4'hF, resp, done);
    check(done && resp == AxiRespSlverr, $sformatf("core_bursts: 8-byte write answered %0d", resp));

    // Read bursts
    core_read(0, PlainMemory, 8'd2, 3'd2, data, resp, beats, last_error);
    check(beats == 3 && resp == AxiRespSlverr && !last_error, $sformatf(
          "core_bursts: 3-beat read gave %0d beats, resp %0d, RLAST wrong %0d",
          beats,
          resp,
          last_error
          ));
    core_read(0, PlainMemory, 8'd0, 3'd3, data, resp, beats, last_error);
    check(beats == 1 && resp == AxiRespSlverr, $sformatf(
          "core_bursts: 8-byte read answered %0d", resp));

    // Single reads still work between the bursts
    core_read(0, PlainMemory, 8'd0, 3'd2, data, resp, beats, last_error);
    check(resp == AxiRespOkay && data == 32'h8765_4321, $sformatf(
          "core_bursts: word read gave %08x resp %0d", data, resp));
    core_read(0, PlainMemory + 5, 8'd0, 3'd0, data, resp, beats, last_error);
    check(resp == AxiRespOkay && data[15:8] == 8'hF0, $sformatf(
          "core_bursts: byte read gave %08x resp %0d", data, resp));

    // Nothing reached memory, nothing was logged
    srr_tb_top.wait_cycles(200);
    check(srr_tb_top.u_mem.write_beats == writes_before,
          "core_bursts: a refused burst wrote memory");
    check(srr_tb_top.u_mem.read_word(PlainMemory) == 32'h8765_4321,
          "core_bursts: memory changed under a refused burst");
    expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, "core_bursts: journal empty");
    read_register(RegErrInfo, value);
    check(!value[31], $sformatf("core_bursts: an error was logged, ERR_INFO %08x", value));
    detach_core_port(0);
    finish_program();
  endtask

  // Reset in mid-traffic, then an access on every port in the first cycle after reset
  task automatic test_reset_traffic();
    logic [31:0] id;
    logic slverr;
    longint unsigned writes_before;
    bit done[NumCores];
    logic [1:0] resp[NumCores];
    logic [31:0] data[NumCores];
    logic [1:0] read_resp[NumCores];
    int unsigned beats[NumCores];
    bit last_error[NumCores];
    random_state = srr_tb_top.seed * 32'h9E37_79B9 + 32'd17;
    for (int mode = 0; mode < 2; mode++) begin
      int unsigned delay;
      delay = draw_range(800, 4000);
      note($sformatf(
           "reset_traffic: %s mode, reset %0d cycles after start",
           mode_name(
               srr_mode_e'(mode)
           ),
           delay
           ));
      prepare(srr_mode_e'(mode), "sort", "crc", 256);
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(delay);

      // Reset with the cores, the drain and the memory busy
      srr_tb_top.reset(3);
      writes_before = srr_tb_top.u_mem.write_beats;

      // Present requests on both core ports while the synchronizer still holds the reset
      for (int core = 0; core < NumCores; core++) begin
        attach_core_port(core);
      end
      fork
        begin
          @(posedge srr_tb_top.clk);
          @(posedge srr_tb_top.clk);
          srr_tb_top.u_apb.read(RegId, id, slverr);
        end
        core_write(0, PlainMemory + 16, 8'd0, 3'd2, 32'h5555_0000, 4'hF, resp[0], done[0]);
        core_write(1, PlainMemory + 20, 8'd0, 3'd2, 32'h6666_0000, 4'hF, resp[1], done[1]);
        core_read(0, PlainMemory, 8'd0, 3'd2, data[0], read_resp[0], beats[0], last_error[0]);
        core_read(1, PlainMemory, 8'd0, 3'd2, data[1], read_resp[1], beats[1], last_error[1]);
      join
      check(!slverr && id == IdValue, $sformatf(
            "reset_traffic: ID reads %08x, PSLVERR %0d", id, slverr));
      for (int core = 0; core < NumCores; core++) begin
        check(done[core] && beats[core] == 1, $sformatf(
              "reset_traffic: core%0d requests after reset not answered", core));
      end

      // The answers had no side effect
      srr_tb_top.wait_cycles(200);
      check(srr_tb_top.u_mem.write_beats == writes_before,
            "reset_traffic: a write issued after reset reached memory");
      expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, "reset_traffic: journal empty");
      expect_register(RegStatus, 32'h0, 32'h0000_771F, "reset_traffic: halted after reset");
      for (int core = 0; core < NumCores; core++) begin
        detach_core_port(core);
      end

      // The program runs again from the start to the golden state
      prepare(srr_mode_e'(mode), "sort", "crc", 256);
      srr_tb_top.boot();
      finish_program();
    end
  endtask

  // Register access rules
  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] earlier;
    logic slverr;
    logic [11:0] zero_registers[$];
    logic [11:0] unmapped[$];
    note("registers: reset values");
    prepare(MODE_LOCKSTEP, "t_spin", "", 256);
    expect_register(RegId, IdValue, 32'hFFFF_FFFF, "reset value of ID");
    expect_register(RegInterval, 32'h100, 32'hFFFF_FFFF, "reset value of INTERVAL");
    expect_register(RegWatermark, 32'h60, 32'hFFFF_FFFF, "reset value of WATERMARK");
    expect_register(RegRetryLimit, 32'h3, 32'hFFFF_FFFF, "reset value of RETRY_LIMIT");
    expect_register(RegIrqEnable, 32'h10, 32'hFFFF_FFFF, "reset value of IRQ_ENABLE");
    zero_registers = '{
        RegCtrl,
        RegStatus,
        RegOccupancy,
        RegBootAddr0,
        RegBootAddr1,
        12'h040,
        12'h044,
        12'h048,
        12'h04C,
        12'h050,
        12'h054,
        12'h058,
        12'h05C,
        RegErrInfo,
        RegErrAddr,
        RegErrCount,
        RegIrqStatus,
        RegStJPattern0,
        RegStJPattern1,
        RegStJPattern2,
        RegStJFlip,
        RegStCPattern,
        RegStCFlip,
        RegStCmpPattern,
        RegStCmpFlip,
        RegStCmpResult,
        RegStReqPattern,
        RegStReqFlip,
        RegStReqResult,
        RegCntCommit0,
        RegCntCommit1,
        12'h210,
        12'h214,
        12'h218,
        12'h21C,
        12'h220,
        12'h224,
        12'h244,
        12'h248,
        12'h24C,
        12'h250,
        12'h254,
        12'h258,
        12'h25C,
        12'h260,
        12'h274,
        RegCntCorrected,
        RegCntUncorrectable,
        RegCntSlverr,
        RegCntFullStall0,
        RegCntFullStall1,
        RegPeakOccupancy
    };
    for (int slot = 0; slot < 8; slot++) begin
      zero_registers.push_back(12'(RegStJResult0 + 4 * slot));
      zero_registers.push_back(12'(RegStCResult0 + 4 * slot));
    end
    foreach (zero_registers[index]) begin
      expect_register(zero_registers[index], 32'h0, 32'hFFFF_FFFF, "reset value 0");
    end

    note("registers: unmapped, misaligned, read-only and partial writes");
    unmapped = '{
        12'h028,
        12'h03C,
        12'h060,
        12'h07C,
        12'h08C,
        12'h098,
        12'h0FC,
        12'h128,
        12'h13C,
        12'h190,
        12'h1FC,
        12'h208,
        12'h20C,
        12'h228,
        12'h240,
        12'h264,
        12'h268,
        12'h26C,
        12'h270,
        12'h278,
        12'h298,
        12'hFFC
    };
    foreach (unmapped[index]) begin
      expect_read_error(unmapped[index], "unmapped read");
      expect_write_error(unmapped[index], 32'h1, "unmapped write");
    end
    expect_read_error(12'h001, "misaligned read");
    expect_read_error(12'h016, "misaligned read");
    expect_write_error(12'h015, 32'h10, "misaligned write");
    expect_write_error(RegId, 32'h0, "write to ID");
    expect_write_error(RegStatus, 32'h0, "write to STATUS");
    expect_write_error(RegOccupancy, 32'h0, "write to OCCUPANCY");
    expect_write_error(RegErrAddr, 32'h0, "write to ERR_ADDR");
    expect_write_error(12'(RegStJResult0 + 4), 32'h0, "write to ST_J_RESULT1");
    expect_write_error(RegStCmpResult, 32'h0, "write to ST_CMP_RESULT");
    expect_write_error(RegStReqResult, 32'h0, "write to ST_REQ_RESULT");
    expect_register(RegId, IdValue, 32'hFFFF_FFFF, "ID after a refused write");
    apb_write_strobed(RegWatermark, 32'h40, 4'b0011, slverr);
    check(slverr, "registers: a write with PSTRB 0011 did not get PSLVERR");
    expect_register(RegWatermark, 32'h60, 32'hFFFF_FFFF, "WATERMARK after a partial write");

    note("registers: value ranges and field widths");
    expect_write_error(RegInterval, 32'd15, "INTERVAL 15");
    expect_write_error(RegInterval, 32'd1025, "INTERVAL 1025");
    expect_write_error(RegInterval, 32'd0, "INTERVAL 0");
    expect_register(RegInterval, 32'h100, 32'hFFFF_FFFF, "INTERVAL after refused writes");
    expect_write_okay(RegInterval, 32'd16, "INTERVAL 16");
    expect_register(RegInterval, 32'd16, 32'hFFFF_FFFF, "INTERVAL 16");
    expect_write_okay(RegInterval, 32'd1024, "INTERVAL 1024");
    expect_register(RegInterval, 32'd1024, 32'hFFFF_FFFF, "INTERVAL 1024");
    expect_write_error(RegWatermark, 32'd0, "WATERMARK 0");
    expect_write_error(RegWatermark, 32'd129, "WATERMARK 129");
    expect_write_okay(RegWatermark, 32'd64, "WATERMARK 64");
    expect_register(RegWatermark, 32'd64, 32'hFFFF_FFFF, "WATERMARK 64");
    expect_write_okay(RegRetryLimit, 32'd5, "RETRY_LIMIT 5");
    expect_register(RegRetryLimit, 32'd5, 32'hFFFF_FFFF, "RETRY_LIMIT 5");
    expect_write_okay(RegBootAddr0, 32'h8000_0003, "BOOT_ADDR0");
    expect_register(RegBootAddr0, 32'h8000_0000, 32'hFFFF_FFFF, "BOOT_ADDR0 bits 1:0");
    expect_write_okay(12'h048, 32'h4000_1234, "REGION1_BASE");
    expect_register(12'h048, 32'h4000_1000, 32'hFFFF_FFFF, "REGION1_BASE bits 11:0");
    expect_write_okay(12'h04C, 32'hFFF0_0003, "REGION1_SIZE");
    expect_register(12'h04C, 32'h0000_0003, 32'hFFFF_FFFF, "REGION1_SIZE bits 31:20");
    expect_write_okay(12'h04C, 32'h0, "REGION1_SIZE off");
    expect_write_okay(RegIrqEnable, 32'h0F, "IRQ_ENABLE");
    expect_register(RegIrqEnable, 32'h1F, 32'hFFFF_FFFF, "IRQ_ENABLE with ESCALATION fixed");
    expect_write_okay(RegIrqEnable, 32'h10, "IRQ_ENABLE back");
    expect_write_okay(RegStJPattern2, 32'hFFFF_FFFF, "ST_J_PATTERN2");
    expect_register(RegStJPattern2, 32'h7, 32'hFFFF_FFFF, "ST_J_PATTERN2 bits 2:0");
    expect_write_error(RegStJFlip, 32'h0000_00CB, "ST_J_FLIP position 75");
    expect_write_okay(RegStJFlip, 32'h0000_00CA, "ST_J_FLIP position 74");
    expect_write_error(RegStCFlip, 32'h0000_00A7, "ST_C_FLIP position 39");
    expect_write_error(RegStCmpFlip, 32'h0000_01CC, "ST_CMP_FLIP position 204");
    expect_write_okay(RegStCmpFlip, 32'h0000_01CB, "ST_CMP_FLIP position 203");
    expect_write_error(RegStReqFlip, 32'h0000_019E, "ST_REQ_FLIP position 158");
    expect_write_okay(RegStReqFlip, 32'h0000_FF9D, "ST_REQ_FLIP position 157");
    expect_register(RegStReqFlip, 32'h0000_019D, 32'hFFFF_FFFF, "ST_REQ_FLIP bits 31:9");
    expect_write_okay(RegStJFlip, 32'h0, "ST_J_FLIP off");
    expect_write_okay(RegStCmpFlip, 32'h0, "ST_CMP_FLIP off");
    expect_write_okay(RegStReqFlip, 32'h0, "ST_REQ_FLIP off");
    expect_write_okay(RegStJPattern2, 32'h0, "ST_J_PATTERN2 back");
    expect_write_okay(RegInterval, 32'd256, "INTERVAL back");

    note("registers: commands before START");
    expect_write_error(RegCommand, 32'h0, "COMMAND with no bit");
    expect_write_error(RegCommand, 32'h3, "COMMAND with two bits");
    expect_write_error(RegCommand, 32'h10, "COMMAND with a reserved bit");
    expect_write_error(RegCommand, CommandDrain, "DRAIN before START");
    expect_write_error(RegCommand, CommandResume, "RESUME before START");
    expect_write_error(RegCommand, CommandForceVp, "FORCE_VP before START");

    test_selftest();

    note("registers: START and the closed configuration window");
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(300);
    read_register(RegStatus, value);
    check(value[3] && status_context_state(value, 0) == 3'(CTX_RUNNING), $sformatf(
          "registers: STATUS %08x after START", value));
    expect_write_error(RegCtrl, 32'h1, "CTRL after START");
    expect_write_error(RegCtrl, CtrlSelftest, "SELFTEST after START");
    expect_write_error(RegInterval, 32'd128, "INTERVAL after START");
    expect_write_error(12'h040, 32'h5000_0000, "REGION0_BASE after START");
    expect_register(RegInterval, 32'd256, 32'hFFFF_FFFF, "INTERVAL unchanged");
    expect_write_error(RegCommand, CommandStart, "second START");
    expect_write_error(RegCommand, CommandResume, "RESUME while running");
    expect_write_okay(RegWatermark, 32'h60, "WATERMARK while running");

    note("registers: counters");
    read_register(RegCntCommit0, earlier);
    check(earlier != 0, "registers: CNT_COMMIT0 is 0 while the program runs");
    expect_register(RegCntCommit1, 32'h0, 32'hFFFF_FFFF, "CNT_COMMIT1 in lockstep");
    expect_write_okay(RegCntCommit0, 32'h1234, "counter clear");
    read_register(RegCntCommit0, value);
    check(value < earlier, $sformatf(
          "registers: CNT_COMMIT0 %0d after the clear, %0d before", value, earlier));
    read_register(12'h21C, value);
    check(value >= 1, "registers: no VP counted for the SYSTEM instruction of the start-up");
    read_register(12'h224, earlier);
    expect_write_okay(RegCommand, CommandForceVp, "FORCE_VP");
    srr_tb_top.wait_cycles(200);
    expect_register(12'h224, earlier + 1, 32'hFFFF_FFFF, "CNT_VP_FORCE after FORCE_VP");

    note("registers: drain handshake");
    expect_write_okay(RegCommand, CommandDrain, "DRAIN");
    expect_write_error(RegCommand, CommandDrain, "DRAIN while a drain is outstanding");
    expect_write_error(RegCommand, CommandForceVp, "FORCE_VP while a drain is outstanding");
    wait_status(StatusDrained, StatusDrained, "registers: drain");
    read_register(RegStatus, value);
    check(value[4] && status_context_state(value, 0) == 3'(CTX_DRAINED), $sformatf(
          "registers: STATUS %08x when drained", value));
    expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, "OCCUPANCY when drained");
    expect_register(RegIrqStatus, IrqDrained, IrqDrained, "DRAINED status bit");
    expect_register(12'h220, 32'h1, 32'hFFFF_FFFF, "CNT_VP_DRAIN");
    expect_write_okay(RegInterval, 32'd128, "INTERVAL while drained");
    expect_register(RegInterval, 32'd128, 32'hFFFF_FFFF, "INTERVAL while drained");
    expect_write_okay(RegCommand, CommandResume, "RESUME");
    wait_status(StatusDrained | StatusDrainRequest, 32'h0, "registers: resume");
    srr_tb_top.reg_write(RegIrqStatus, IrqDrained);
    expect_register(RegIrqStatus, 32'h0, IrqDrained, "DRAINED status after W1C");

    finish_program();
    expect_register(RegErrInfo, 32'h0, 32'hFFFF_FFFF, "no error logged");
    expect_register(RegErrCount, 32'h0, 32'hFFFF_FFFF, "no error counted");
  endtask

  // Self-test reference: Hsiao code on the H matrix columns, code-word positions counted from the
  // check bits up as in the flip registers
  localparam int unsigned StJournalCheck = 8;
  localparam int unsigned StJournalInfo = 67;
  localparam int unsigned StCheckpointCheck = 7;
  localparam int unsigned StCheckpointInfo = 32;
  localparam int unsigned StRecordBits = 204;
  localparam int unsigned StRequestBits = $bits(srr_pkg::srr_axi_req_t) + 2;
  localparam int unsigned StJournalSlots = 6;
  localparam int unsigned StCheckpointSlots = 4;

  typedef logic [StJournalInfo+StJournalCheck-1:0] st_code_t;

  function automatic logic [7:0] st_column(input bit journal, input int unsigned position);
    int unsigned check_width;
    check_width = journal ? StJournalCheck : StCheckpointCheck;
    if (position < check_width) begin
      return 8'(1) << position;
    end
    if (journal) begin
      return srr_hsiao_pkg::HsiaoJournalColumns[position-check_width];
    end
    return 8'(srr_hsiao_pkg::HsiaoCheckpointColumns[position-check_width]);
  endfunction

  // Expected result register of one decoder for an info word and its flipped positions
  function automatic logic [31:0] st_expect(input bit journal, input st_code_t info,
                                            input st_code_t flips);
    int unsigned check_width;
    int unsigned width;
    st_code_t word;
    st_code_t corrected;
    logic [7:0] syndrome;
    logic [1:0] ecc_class;
    check_width = journal ? StJournalCheck : StCheckpointCheck;
    width = check_width + (journal ? StJournalInfo : StCheckpointInfo);

    // Encode, flip, and take the syndrome of the received word
    word = info << check_width;
    for (int unsigned position = check_width; position < width; position++) begin
      if (word[position]) word ^= st_code_t'(st_column(journal, position));
    end
    word ^= flips;
    syndrome = '0;
    for (int unsigned position = 0; position < width; position++) begin
      if (word[position]) syndrome ^= st_column(journal, position);
    end

    // Correct the bit whose column equals the syndrome, if any
    corrected = word;
    ecc_class = (syndrome == 0) ? 2'd0 : 2'd2;
    for (int unsigned position = 0; position < width && syndrome != 0; position++) begin
      if (st_column(journal, position) == syndrome) begin
        corrected[position] = ~corrected[position];
        ecc_class = 2'd1;
      end
    end
    return {16'h0, syndrome, 5'h0, (corrected >> check_width) == info, ecc_class};
  endfunction

  function automatic int unsigned st_position(input string field, inout st_code_t flips);
    if (field != "-") begin
      flips ^= st_code_t'(1) << field.atoi();
      return 32'h80 | field.atoi();
    end
    return 0;
  endfunction

  // Request compare reference: core 1's side carries the B and R valids above its request, and a
  // channel differs in its valid, or in its payload while core 1's valid is set
  function automatic logic st_request_differ(input logic [StRequestBits-1:0] leader,
                                             input logic [StRequestBits-1:0] follower);
    srr_axi_req_t core0;
    srr_axi_req_t core1;
    logic b_valid;
    logic r_valid;
    core0   = leader[StRequestBits-3:0];
    core1   = follower[StRequestBits-3:0];
    b_valid = follower[StRequestBits-1];
    r_valid = follower[StRequestBits-2];
    return (core1.aw_valid != core0.aw_valid) || (core1.aw_valid && core1.aw != core0.aw) ||
        (core1.w_valid != core0.w_valid) || (core1.w_valid && core1.w != core0.w) ||
        (core1.ar_valid != core0.ar_valid) || (core1.ar_valid && core1.ar != core0.ar) ||
        (b_valid && core1.b_ready != core0.b_ready) || (r_valid && core1.r_ready != core0.r_ready);
  endfunction

  // Self-test of the decoders and the comparators before START, from the pattern list
  task automatic test_selftest();
    int fd;
    string path;
    string line;
    string kind;
    string first;
    string second;
    logic [31:0] words[3];
    logic [31:0] value;
    logic [31:0] journal_expect;
    logic [31:0] checkpoint_expect;
    logic compare_expect;
    logic request_expect;
    logic [StRecordBits-1:0] leader;
    logic [StRecordBits-1:0] follower;
    logic [StRequestBits-1:0] request_leader;
    logic [StRequestBits-1:0] request_follower;
    st_code_t flips;
    int unsigned fields;
    int unsigned patterns;
    int unsigned failures;
    if (!$value$plusargs("selftest_patterns=%s", path)) path = "selftest_patterns.txt";
    note($sformatf("selftest: patterns from %s", path));
    expect_write_okay(RegCtrl, CtrlSelftest, "SELFTEST on");
    expect_write_error(RegCommand, CommandStart, "START during self-test");

    // Start from the all-zero words, as the registers leave reset
    journal_expect = st_expect(1'b1, '0, '0);
    checkpoint_expect = st_expect(1'b0, '0, '0);
    compare_expect = 1'b0;
    request_expect = 1'b0;
    patterns = 0;
    failures = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      srr_tb_top.error($sformatf("selftest: cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      flips  = '0;
      kind   = "";
      fields = $sscanf(line, "%s", kind);
      if (kind == "journal") begin
        fields =
            $sscanf(line, "%s %h %h %h %s %s", kind, words[2], words[1], words[0], first, second);
        check(fields == 6, $sformatf("selftest: cannot parse '%s'", line));
        value = st_position(first, flips) | (st_position(second, flips) << 8);
        srr_tb_top.reg_write(RegStJPattern0, words[0]);
        srr_tb_top.reg_write(RegStJPattern1, words[1]);
        srr_tb_top.reg_write(RegStJPattern2, words[2]);
        srr_tb_top.reg_write(RegStJFlip, value);
        journal_expect = st_expect(1'b1, st_code_t'({words[2][2:0], words[1], words[0]}), flips);
      end else if (kind == "checkpoint") begin
        fields = $sscanf(line, "%s %h %s %s", kind, words[0], first, second);
        check(fields == 4, $sformatf("selftest: cannot parse '%s'", line));
        value = st_position(first, flips) | (st_position(second, flips) << 8);
        srr_tb_top.reg_write(RegStCPattern, words[0]);
        srr_tb_top.reg_write(RegStCFlip, value);
        checkpoint_expect = st_expect(1'b0, st_code_t'(words[0]), flips);
      end else if (kind == "compare") begin
        fields = $sscanf(line, "%s %h %s", kind, words[0], first);
        check(fields == 3, $sformatf("selftest: cannot parse '%s'", line));
        for (int unsigned index = 0; index < StRecordBits; index++) begin
          leader[index] = words[0][index%32];
        end
        follower = leader;
        value = 0;
        if (first != "-") begin
          follower[first.atoi()] = ~follower[first.atoi()];
          value = 32'h100 | first.atoi();
        end
        srr_tb_top.reg_write(RegStCmpPattern, words[0]);
        srr_tb_top.reg_write(RegStCmpFlip, value);

        // The record's top bit is its valid flag, and a record that is not valid has no payload
        compare_expect = (leader[StRecordBits-1] != follower[StRecordBits-1]) ||
            (leader[StRecordBits-1] && leader != follower);
      end else if (kind == "request") begin
        fields = $sscanf(line, "%s %h %s", kind, words[0], first);
        check(fields == 3, $sformatf("selftest: cannot parse '%s'", line));
        for (int unsigned index = 0; index < StRequestBits; index++) begin
          request_leader[index] = words[0][index%32];
        end
        request_follower = request_leader;
        value = 0;
        if (first != "-") begin
          request_follower[first.atoi()] = ~request_follower[first.atoi()];
          value = 32'h100 | first.atoi();
        end
        srr_tb_top.reg_write(RegStReqPattern, words[0]);
        srr_tb_top.reg_write(RegStReqFlip, value);
        request_expect = st_request_differ(request_leader, request_follower);
      end else begin
        srr_tb_top.error($sformatf("selftest: unknown pattern '%s'", line));
        continue;
      end
      patterns++;

      // Read every result slot against the reference
      srr_tb_top.wait_cycles(4);
      for (int unsigned slot = 0; slot < 8; slot++) begin
        read_register(12'(RegStJResult0 + 4 * slot), value);
        if (value != ((slot < StJournalSlots) ? journal_expect : 32'h0)) begin
          failures++;
          if (failures <= 20)
            srr_tb_top.error($sformatf(
                             "selftest: '%s': ST_J_RESULT%0d reads %08x, expected %08x",
                             line.substr(
                                 0, line.len() - 2
                             ),
                             slot,
                             value,
                             (slot < StJournalSlots) ? journal_expect : 32'h0
                             ));
        end
        read_register(12'(RegStCResult0 + 4 * slot), value);
        if (value != ((slot < StCheckpointSlots) ? checkpoint_expect : 32'h0)) begin
          failures++;
          if (failures <= 20)
            srr_tb_top.error($sformatf(
                             "selftest: '%s': ST_C_RESULT%0d reads %08x, expected %08x",
                             line.substr(
                                 0, line.len() - 2
                             ),
                             slot,
                             value,
                             (slot < StCheckpointSlots) ? checkpoint_expect : 32'h0
                             ));
        end
      end
      read_register(RegStCmpResult, value);
      if (value != 32'(compare_expect)) begin
        failures++;
        if (failures <= 20)
          srr_tb_top.error($sformatf(
                           "selftest: '%s': ST_CMP_RESULT reads %08x, expected %0d",
                           line.substr(
                               0, line.len() - 2
                           ),
                           value,
                           compare_expect
                           ));
      end
      read_register(RegStReqResult, value);
      if (value != 32'(request_expect)) begin
        failures++;
        if (failures <= 20)
          srr_tb_top.error($sformatf(
                           "selftest: '%s': ST_REQ_RESULT reads %08x, expected %0d",
                           line.substr(
                               0, line.len() - 2
                           ),
                           value,
                           request_expect
                           ));
      end
      if (patterns % 200 == 0) note($sformatf("selftest: %0d patterns checked", patterns));
    end
    $fclose(fd);
    check(patterns > 0, "selftest: the pattern list is empty");
    check(failures == 0, $sformatf("selftest: %0d result mismatches", failures));
    note($sformatf("selftest: %0d patterns checked, %0d mismatches", patterns, failures));

    // Results hold once self-test is off, and the self-test never reached recovery
    expect_write_okay(RegCtrl, 32'h0, "SELFTEST off");
    expect_write_okay(RegStJFlip, 32'h0000_0080, "ST_J_FLIP after self-test");
    srr_tb_top.wait_cycles(4);
    expect_register(RegStJResult0, journal_expect, 32'hFFFF_FFFF, "ST_J_RESULT0 holds");
    expect_write_okay(RegStJFlip, 32'h0, "ST_J_FLIP off");
    expect_write_okay(RegStCFlip, 32'h0, "ST_C_FLIP off");
    expect_write_okay(RegStCmpFlip, 32'h0, "ST_CMP_FLIP off");
    expect_write_okay(RegStReqFlip, 32'h0, "ST_REQ_FLIP off");
    expect_register(RegErrInfo, 32'h0, 32'hFFFF_FFFF, "no error logged by the self-test");
    expect_register(RegErrCount, 32'h0, 32'hFFFF_FFFF, "no error counted by the self-test");
    expect_register(RegCntCorrected, 32'h0, 32'hFFFF_FFFF, "no corrected error counted");
    expect_register(RegCntUncorrectable, 32'h0, 32'hFFFF_FFFF, "no uncorrectable error counted");
    expect_register(RegIrqStatus, 32'h0, 32'hFFFF_FFFF, "no interrupt from the self-test");
  endtask

  // After an upset, wait for the restart and two VPs, so no epoch rolls back twice
  task automatic wait_new_epoch(input int ctx);
    int unsigned vps;
    int unsigned waited;
    vps = 0;
    waited = 0;
    srr_tb_top.wait_cycles(60);
    while (vps < 2 && waited < 200000 && !srr_tb_top.reset_request &&
           (srr_tb_top.at_halt & srr_tb_top.running_cores()) != srr_tb_top.running_cores()) begin
      @(negedge srr_tb_top.clk);
      if (srr_tb_top.validate[ctx]) begin
        vps++;
      end
      waited++;
    end
  endtask

  // Programs on random memory timing, with upsets, forced VPs and drain handshakes
  int unsigned random_escalations;

  task automatic test_random();
    int unsigned rounds;
    random_state = srr_tb_top.seed * 32'h2545_F491 + 32'd101;
    if (random_state == 0) begin
      random_state = 32'd1;
    end
    rounds = 2;
    random_escalations = 0;
    for (int round = 0; round < int'(rounds); round++) begin
      srr_mode_e mode;
      int unsigned first;
      int unsigned interval;
      int unsigned read_min;
      int unsigned injected;
      int unsigned gap;
      logic [31:0] rollbacks;
      logic [31:0] info;
      bit finished;
      int unsigned intervals[5] = '{16, 64, 256, 700, 1024};
      mode = srr_mode_e'(draw() % 2);
      first = draw() % 4;
      interval = intervals[draw()%5];
      read_min = draw_range(1, 6);
      prepare(mode, program_names[first], program_names[(first+1+draw()%3)%4], interval);
      srr_tb_top.u_mem.set_read_latency(read_min, read_min + draw_range(0, 30));
      srr_tb_top.u_mem.set_write_latency(draw_range(1, 60));
      srr_tb_top.u_mem.set_write_outstanding(draw_range(1, 8));
      srr_tb_top.u_mem.set_ready_percent(draw_range(25, 100));
      srr_tb_top.reg_write(RegWatermark, draw_range(8, 128));
      note($sformatf(
           "random: round %0d, %s mode, %s, interval %0d",
           round,
           mode_name(
               mode
           ),
           srr_tb_top.program_file[0],
           interval
           ));
      srr_tb_top.boot();

      // Upsets and commands while the program runs; stop when every core is at halt or the
      // block has escalated
      injected = 0;
      finished = 1'b0;
      gap = 3 * interval + 400;
      fork
        begin
          while ((srr_tb_top.at_halt & srr_tb_top.running_cores()) !=
                 srr_tb_top.running_cores() && !srr_tb_top.reset_request) begin
            @(posedge srr_tb_top.clk);
          end
          finished = 1'b1;
        end
        begin
          srr_tb_top.wait_cycles(600);
          while (!finished) begin
            int unsigned action;
            int unsigned core;
            srr_tb_top.wait_cycles(draw_range(gap / 4, gap));
            if (finished || srr_tb_top.reset_request) begin
              break;
            end
            action = draw() % 8;
            core   = (mode == MODE_SPLIT || action == 0) ? draw() % 2 : 0;

            // Re-arm the log before each upset, so that an escalation logs its own cause
            if (action < 6) begin
              expect_write_okay(RegErrInfo, ErrInfoValid, "random: ERR_INFO clear");
            end
            if (action < 4) begin
              raise_parity(int'(core));
              injected++;
              wait_new_epoch(mode == MODE_SPLIT ? int'(core) : 0);
            end else if (action < 6 && mode == MODE_LOCKSTEP) begin
              if (draw() % 2 == 0) begin
                srr_tb_top.u_core0.flip_commit(int'(draw_range(1, $bits(srr_commit_t) - 1)));
              end else begin
                srr_tb_top.u_core1.flip_commit(int'(draw_range(1, $bits(srr_commit_t) - 1)));
              end
              injected++;
              wait_new_epoch(0);
            end else if (action == 6) begin
              expect_write_okay(RegCommand, CommandForceVp, "random FORCE_VP");
            end else begin
              expect_write_okay(RegCommand, CommandDrain, "random DRAIN");
              wait_status(StatusDrained, StatusDrained, "random drain");
              expect_write_okay(RegCommand, CommandResume, "random RESUME");
              wait_status(StatusDrained | StatusDrainRequest, 32'h0, "random resume");
            end
            srr_tb_top.wait_cycles(60);
          end
        end
      join

      // An escalation ends the round; the next round resets the block
      if (srr_tb_top.reset_request) begin
        random_escalation(round, mode, injected);
        continue;
      end
      srr_tb_top.wait_cycles(100);
      finish_program();

      // Every upset rolled back once
      read_rollbacks(rollbacks);
      read_register(RegErrInfo, info);
      note($sformatf("random: %0d upsets, %0d rollbacks, ERR_INFO %08x", injected, rollbacks, info
           ));
      check(rollbacks == injected, $sformatf(
            "random: %0d upsets gave %0d rollbacks", injected, rollbacks));
      check(injected == 0 || info[31], "random: upsets but no error logged");
      expect_register(RegStatus, 32'h0, StatusEscalated, "random: no escalation");
    end
    note($sformatf("random: %0d rounds, %0d escalated", rounds, random_escalations));
  endtask

  // An upset may escalate only where the specification turns its rollback into an escalation:
  // inside the trap or SYSTEM window (cause 12) or past the retry limit (cause 11)
  task automatic random_escalation(input int round, input srr_mode_e mode,
                                   input int unsigned injected);
    logic [31:0] info;
    logic [31:0] status;
    int ctx;
    random_escalations++;
    read_register(RegErrInfo, info);
    read_register(RegStatus, status);
    ctx = int'(info[4]);
    note($sformatf(
         "random: round %0d escalated after %0d upsets, ERR_INFO %08x", round, injected, info));
    check(injected != 0, "random: escalation with no upset injected");
    check(status[2], $sformatf("random: reset request without STATUS.ESCALATED, %08x", status));
    check(info[31], "random: escalation with no error logged");
    check(mode == MODE_SPLIT || ctx == 0, $sformatf("random: escalation logged for context %0d", ctx
          ));
    if (info[3:0] == 4'(ERR_SYSTEM_WINDOW)) begin
      check(srr_tb_top.u_campaign.system_window(ctx), $sformatf(
            "random: cause 12 with no trap or SYSTEM commit of context %0d since its VP", ctx));
    end else if (info[3:0] == 4'(ERR_RETRY_LIMIT)) begin
      check(srr_tb_top.u_campaign.retry_reached(ctx), "random: cause 11 below the retry limit");
    end else begin
      srr_tb_top.error(
          $sformatf(
          "random: escalation with cause %0d, which an upset of a core may not escalate", info[3:0]
          ));
    end
    check(srr_tb_top.irq, "random: irq_o low after escalation");
  endtask

  // An error during a restore starts the beats again
  // Random byte, halfword and word traffic over a few words with frequent VPs, so that loads
  // take lanes from the open epoch, a validated entry and memory at once. Memory stalls, and the
  // drain writes to the program's sink page are answered with an error response. The reference
  // model checks every load answer and every memory write.
  task automatic test_epoch_mix();
    for (int round = 0; round < 2; round++) begin
      srr_mode_e mode;
      int unsigned interval;
      int unsigned forces;
      int unsigned stalls;
      int unsigned responses;
      longint unsigned split_before;
      longint unsigned split_after;
      longint unsigned mixed_before;
      longint unsigned mixed_after;
      int unsigned minimum;
      int unsigned maximum;
      longint unsigned count;
      logic [1:0] sink_response;
      logic [31:0] page;
      logic [31:0] slverr_count;
      logic [31:0] rollbacks;
      logic [31:0] info;
      logic [31:0] addr;
      bit finished;
      string what;
      mode = (round == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      interval = draw_range(16, 48);
      sink_response = (draw() % 2 == 0) ? AxiRespSlverr : AxiRespDecerr;
      what = $sformatf("epoch_mix: %s mode, interval %0d", mode_name(mode), interval);
      note(what);
      prepare(mode, "t_epoch_mix", "t_epoch_mix", interval);
      srr_tb_top.u_mem.set_read_latency(2, draw_range(4, 20));
      srr_tb_top.u_mem.set_write_latency(draw_range(20, 80));
      srr_tb_top.u_mem.set_write_outstanding(draw_range(2, 8));
      srr_tb_top.u_mem.set_ready_percent(draw_range(30, 70));
      for (int core = 0; core < NumCores; core++) begin
        if (mode == MODE_SPLIT || core == 0) begin
          page = (srr_tb_top.entry_addr[core] + SlverrOffset) & 32'hFFFF_F000;
          srr_tb_top.u_mem.set_error_range(2'(core), page, 32'h1000, sink_response);
        end
      end

      // Loads of two entries, and of journal and memory, counted by the model
      split_before = 0;
      for (int load_class = 1; load_class <= 2; load_class++) begin
        srr_tb_top.u_model.latency_report(load_class, minimum, maximum, count);
        split_before += count;
      end
      srr_tb_top.u_model.latency_report(4, minimum, maximum, mixed_before);
      srr_tb_top.boot();

      // Forced VPs and write-address stalls at random times until every core is at halt
      forces   = 0;
      stalls   = 0;
      finished = 1'b0;
      fork
        begin
          while ((srr_tb_top.at_halt & srr_tb_top.running_cores()) !=
                 srr_tb_top.running_cores() && !srr_tb_top.reset_request) begin
            @(posedge srr_tb_top.clk);
          end
          finished = 1'b1;
        end
        begin
          while (!finished) begin
            srr_tb_top.wait_cycles(draw_range(10, 90));
            if (finished || srr_tb_top.reset_request) begin
              break;
            end
            if (draw() % 4 == 0) begin
              srr_tb_top.u_mem.set_aw_hold(1'b1);
              srr_tb_top.wait_cycles(draw_range(20, 200));
              srr_tb_top.u_mem.set_aw_hold(1'b0);
              stalls++;
            end else begin
              expect_write_okay(RegCommand, CommandForceVp, {what, ": FORCE_VP"});
              forces++;
            end
          end
        end
      join
      srr_tb_top.u_mem.set_aw_hold(1'b0);
      finish_program();

      // Error responses counted and logged, nothing rolled back
      responses = srr_tb_top.u_mem.error_responses;
      read_register(RegCntSlverr, slverr_count);
      read_rollbacks(rollbacks);
      read_register(RegErrInfo, info);
      read_register(RegErrAddr, addr);
      note($sformatf(
           "%s: %0d forced VPs, %0d write stalls, %0d error responses, CNT_SLVERR %0d, ERR_INFO %08x at %08x",
           what,
           forces,
           stalls,
           responses,
           slverr_count,
           info,
           addr
           ));
      check(responses != 0, {what, ": no drain write got an error response"});
      check(slverr_count == responses, $sformatf(
            "%s: CNT_SLVERR %0d, memory answered %0d", what, slverr_count, responses));
      check(info[31] && info[3:0] == 4'(ERR_DRAIN_RESPONSE) && info[5], $sformatf(
            "%s: ERR_INFO %08x, expected a drain response error", what, info));
      page = (srr_tb_top.entry_addr[info[4]] + SlverrOffset) & 32'hFFFF_F000;
      check(addr >= page && addr < page + 32'h1000, $sformatf(
            "%s: ERR_ADDR %08x outside the sink page %08x", what, addr, page));
      check(rollbacks == 0, $sformatf("%s: %0d rollbacks", what, rollbacks));

      // The case was reached: loads with lanes from two entries, and from journal and memory
      split_after = 0;
      for (int load_class = 1; load_class <= 2; load_class++) begin
        srr_tb_top.u_model.latency_report(load_class, minimum, maximum, count);
        split_after += count;
      end
      srr_tb_top.u_model.latency_report(4, minimum, maximum, mixed_after);
      note($sformatf(
           "%s: %0d loads from two journal entries, %0d from journal and memory",
           what,
           split_after - split_before,
           mixed_after - mixed_before
           ));
      check(split_after > split_before, {
            what, ": no load took lanes from two journal entries, case not reached"});
      check(mixed_after > mixed_before, {
            what, ": no load took lanes from the journal and memory, case not reached"});
    end
  endtask

  task automatic test_restore_error();
    for (int mode = 0; mode < 2; mode++) begin
      int unsigned beats;
      int unsigned waited;
      int victim;
      logic [31:0] rollbacks;
      victim = (srr_mode_e'(mode) == MODE_SPLIT) ? 0 : 1;
      note($sformatf(
           "restore_error: %s mode, second error during the restore", mode_name(srr_mode_e'(mode))
           ));
      prepare(srr_mode_e'(mode), "sort", "crc", 256);
      srr_tb_top.boot();
      srr_tb_top.wait_cycles(2000);
      raise_parity(0);

      // Count beats to core 0 up to its restart; the fourth beat brings the second error
      beats  = 0;
      waited = 0;
      while (!srr_tb_top.dut_core_restore[0].restart && waited < 300) begin
        @(negedge srr_tb_top.clk);
        #1ns;
        if (srr_tb_top.dut_core_restore[0].beat_valid) begin
          beats++;
          if (beats == 4) begin
            raise_parity_now(victim);
          end
        end
        waited++;
      end
      note($sformatf("restore_error: %0d beats before the restart", beats));
      if (srr_tb_top.reset_request) begin
        srr_tb_top.error("restore_error: the block escalated");
        continue;
      end
      check(beats > RestoreBeats, $sformatf(
            "restore_error: %0d beats, the restore did not start again", beats));
      finish_program();
      read_rollbacks(rollbacks);
      check(rollbacks == 1, $sformatf("restore_error: %0d rollbacks counted, expected 1", rollbacks
            ));
    end
  endtask

  // An error right after a SYSTEM instruction escalates and stops every write
  task automatic test_system_escalation();
    for (int mode = 0; mode < 2; mode++) begin
      longint unsigned writes;
      int unsigned waited;
      logic [31:0] info;
      logic [31:0] status;
      note($sformatf("system_escalation: %s mode", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_system", "t_spin", 256);
      srr_tb_top.boot();
      wait_system_issue(0, 400);
      raise_parity(0);
      waited = 0;
      while (!srr_tb_top.reset_request && waited < 200) begin
        @(negedge srr_tb_top.clk);
        waited++;
      end
      check(srr_tb_top.reset_request, "system_escalation: no reset request");
      note($sformatf("system_escalation: reset request %0d cycles after the error", waited));
      read_register(RegErrInfo, info);
      read_register(RegStatus, status);
      check(info[31] && info[3:0] == 4'(ERR_SYSTEM_WINDOW), $sformatf(
            "system_escalation: ERR_INFO %08x", info));
      check(status[2], $sformatf("system_escalation: STATUS %08x", status));
      check(srr_tb_top.irq, "system_escalation: irq_o low after escalation");
      expect_register(RegIrqStatus, IrqEscalation, IrqEscalation, "ESCALATION status bit");
      writes = srr_tb_top.u_mem.write_beats;
      srr_tb_top.wait_cycles(500);
      check(srr_tb_top.u_mem.write_beats == writes, "system_escalation: writes after escalation");
      check(srr_tb_top.reset_request, "system_escalation: reset request dropped");
    end
  endtask

  // Device accesses happen exactly once despite rollbacks
  task automatic test_device_once();
    random_state = srr_tb_top.seed * 32'h6C07_8965 + 32'd7;
    for (int mode = 0; mode < 2; mode++) begin
      int unsigned injected;
      bit finished;
      logic [31:0] a0;
      logic [31:0] s1;
      logic [31:0] rollbacks;
      int unsigned size;
      note($sformatf("device_once: %s mode", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_device", "t_spin", 256);
      srr_tb_top.u_periph.clear_counters();
      srr_tb_top.boot();
      injected = 0;
      finished = 1'b0;
      fork
        begin
          srr_tb_top.wait_halt();
          finished = 1'b1;
        end
        begin
          srr_tb_top.wait_cycles(500);
          while (!finished && injected < 12) begin
            srr_tb_top.wait_cycles(draw_range(150, 450));
            if (!finished) begin
              raise_parity(0);
              injected++;
            end
          end
        end
      join
      srr_tb_top.quiesce();
      a0 = srr_tb_top.u_core0.get_register(10);
      s1 = srr_tb_top.u_core0.get_register(9);
      read_rollbacks(rollbacks);
      note($sformatf(
           "device_once: %0d upsets, %0d rollbacks, %0d side effects",
           injected,
           rollbacks,
           srr_tb_top.u_periph.side_effects
           ));
      check(a0 == 32'd210, $sformatf("device_once: sum of SEQUENCE reads %0d, expected 210", a0));
      check(s1 == 32'd800, $sformatf("device_once: work counter %0d, expected 800", s1));
      check(srr_tb_top.u_periph.fifo_pushes == 20, $sformatf(
            "device_once: %0d FIFO pushes", srr_tb_top.u_periph.fifo_pushes));
      check(srr_tb_top.u_periph.side_effects == 40, $sformatf(
            "device_once: %0d side effects, expected 40", srr_tb_top.u_periph.side_effects));
      check(rollbacks == injected, $sformatf(
            "device_once: %0d upsets gave %0d rollbacks", injected, rollbacks));

      // The accesses came in program order
      size = srr_tb_top.u_periph.log_size();
      for (int index = 0; index < int'(size) && index < 40; index++) begin
        logic write;
        logic [11:0] offset;
        logic [31:0] data;
        srr_tb_top.u_periph.log_entry(index, write, offset, data);
        if (index % 2 == 0) begin
          check(write && offset == PeriphFifo && data == 32'(20 - index / 2), $sformatf(
                "device_once: access %0d is %0d %03x %08x", index, write, offset, data));
        end else begin
          check(!write && offset == PeriphSequence, $sformatf(
                "device_once: access %0d is %0d %03x", index, write, offset));
        end
      end
    end
  endtask

  // Two device stores and a memory store between them in one epoch, then back-to-back device
  // loads, with upsets. Each doorbell must see the flag word as program order left it.
  task automatic test_device_pairs();
    localparam logic [31:0] FlagWord = 32'h8008_0000;
    random_state = srr_tb_top.seed * 32'h2C1B_3C6D + 32'd11;
    for (int mode = 0; mode < 2; mode++) begin
      int unsigned injected;
      bit finished;
      logic [31:0] a0;
      logic [31:0] rollbacks;
      logic [31:0] seen_flag[$];
      longint unsigned pushes_seen;
      note($sformatf("device_pairs: %s mode", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_device_pairs", "t_spin", 256);
      srr_tb_top.u_periph.clear_counters();
      srr_tb_top.boot();
      injected = 0;
      finished = 1'b0;
      pushes_seen = 0;
      fork
        begin
          srr_tb_top.wait_halt();
          finished = 1'b1;
        end
        begin
          // Stop injecting well before the program's closing SYSTEM instruction, because an
          // upset after it escalates as specified
          srr_tb_top.wait_cycles(200);
          while (!finished && injected < 8) begin
            srr_tb_top.wait_cycles(draw_range(40, 120));
            if (!finished) begin
              raise_parity(0);
              injected++;
            end
          end
        end
        begin
          // Sample the flag word in memory at every doorbell
          while (!finished) begin
            @(negedge srr_tb_top.clk);
            if (srr_tb_top.u_periph.fifo_pushes != pushes_seen) begin
              pushes_seen = srr_tb_top.u_periph.fifo_pushes;
              seen_flag.push_back(srr_tb_top.u_mem.read_word(FlagWord));
            end
          end
        end
      join
      srr_tb_top.quiesce();
      a0 = srr_tb_top.u_core0.get_register(10);
      read_rollbacks(rollbacks);
      note($sformatf(
           "device_pairs: %0d upsets, %0d rollbacks, %0d side effects",
           injected,
           rollbacks,
           srr_tb_top.u_periph.side_effects
           ));
      check(a0 == 32'd210, $sformatf("device_pairs: sum of SEQUENCE reads %0d, expected 210", a0));
      check(srr_tb_top.u_periph.fifo_pushes == 20, $sformatf(
            "device_pairs: %0d FIFO pushes, expected 20", srr_tb_top.u_periph.fifo_pushes));
      check(srr_tb_top.u_periph.side_effects == 40, $sformatf(
            "device_pairs: %0d side effects, expected 40", srr_tb_top.u_periph.side_effects));
      check(rollbacks == injected, $sformatf(
            "device_pairs: %0d upsets gave %0d rollbacks", injected, rollbacks));
      check(srr_tb_top.u_mem.read_word(FlagWord) == 32'd2, "device_pairs: final flag word");
      check(seen_flag.size() == 20, $sformatf(
            "device_pairs: flag sampled at %0d doorbells", seen_flag.size()));
      foreach (seen_flag[index]) begin
        check(seen_flag[index] == ((index % 2 == 0) ? 32'd1 : 32'd2), $sformatf(
              "device_pairs: doorbell %0d saw flag %0d", index, seen_flag[index]));
      end

      // The accesses came in program order: two pushes of one value, then two reads
      for (int index = 0; index < int'(srr_tb_top.u_periph.log_size()) && index < 40; index++) begin
        logic write;
        logic [11:0] offset;
        logic [31:0] data;
        srr_tb_top.u_periph.log_entry(index, write, offset, data);
        if (index % 4 < 2) begin
          check(write && offset == PeriphFifo && data == 32'(10 - index / 4), $sformatf(
                "device_pairs: access %0d is %0d %03x %08x", index, write, offset, data));
        end else begin
          check(!write && offset == PeriphSequence, $sformatf(
                "device_pairs: access %0d is %0d %03x", index, write, offset));
        end
      end
    end
  endtask

  // Mode changes through the drain handshake
  task automatic test_drain_switch();
    note("drain_switch: lockstep, then split, then lockstep again");
    prepare(MODE_LOCKSTEP, "t_spin", "", 256);
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(2000);
    drain_and_switch(MODE_SPLIT);
    srr_tb_top.wait_cycles(3000);
    drain_and_switch(MODE_LOCKSTEP);
    finish_program();
  endtask

  task automatic drain_and_switch(input srr_mode_e mode);
    longint unsigned writes;
    expect_write_okay(RegCommand, CommandDrain, "drain_switch: DRAIN");
    wait_status(StatusDrained, StatusDrained, "drain_switch: drain");
    expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, "drain_switch: journal empty");
    writes = srr_tb_top.u_mem.write_beats;
    srr_tb_top.wait_cycles(100);
    check(srr_tb_top.u_mem.write_beats == writes, "drain_switch: writes while drained");
    expect_write_okay(RegCtrl, (mode == MODE_SPLIT) ? CtrlMode : 32'h0, "drain_switch: CTRL");

    // Both cores run the same program from here, so give core 1 the same golden state
    if (mode == MODE_SPLIT) begin
      srr_tb_top.load_program(1, srr_tb_top.program_file[0]);
    end
    srr_tb_top.mode = mode;
    expect_write_okay(RegCommand, CommandResume, "drain_switch: RESUME");
    wait_status(StatusDrained | StatusMode, (mode == MODE_SPLIT) ? StatusMode : 32'h0,
                "drain_switch: resume");
    note($sformatf("drain_switch: running in %s mode", mode_name(mode)));
  endtask

  // Loads looked up while a VP validates the entries they read. Drain writes are held, so that
  // memory does not yet hold the bytes of the validated entry, and are let go only while core 0
  // retires nothing, because a load may have to wait for an older entry to drain.
  int unsigned vp_load_spans;
  int unsigned vp_load_releases;
  bit [15:0] vp_load_offsets;

  task automatic watch_vp_loads();
    bit load_open;
    longint unsigned accepted;
    longint unsigned last_commits;
    int unsigned quiet;
    load_open = 1'b0;
    accepted = 0;
    last_commits = srr_tb_top.commits[0];
    quiet = 0;
    forever begin
      @(negedge srr_tb_top.clk);

      // Count the VPs that come while a load of core 0 is in the block
      if (load_open && srr_tb_top.validate[0]) begin
        vp_load_spans++;
        if (srr_tb_top.cycle - accepted < 16) begin
          vp_load_offsets[4'(srr_tb_top.cycle-accepted)] = 1'b1;
        end
      end
      if (srr_tb_top.dut_core_axi_req[0].ar_valid && srr_tb_top.dut_core_axi_rsp[0].ar_ready) begin
        load_open = 1'b1;
        accepted  = srr_tb_top.cycle;
      end
      if (srr_tb_top.dut_core_axi_rsp[0].r_valid && srr_tb_top.dut_core_axi_req[0].r_ready) begin
        load_open = 1'b0;
      end

      // Let the drain go while core 0 stands still, hold it again once it moves
      if (srr_tb_top.commits[0] != last_commits) begin
        last_commits = srr_tb_top.commits[0];
        quiet = 0;
        srr_tb_top.u_mem.set_write_outstanding(0);
      end else begin
        quiet++;
        if (quiet == 300) begin
          vp_load_releases++;
          srr_tb_top.u_mem.set_write_outstanding(8);
        end
      end
    end
  endtask

  task automatic test_vp_load();
    for (int mode = 0; mode < 2; mode++) begin
      note($sformatf(
           "vp_load: %s mode, interval 16, drain writes held", mode_name(srr_mode_e'(mode))));
      prepare(srr_mode_e'(mode), "t_vp_load", "t_vp_load", 16);
      vp_load_spans = 0;
      vp_load_releases = 0;
      vp_load_offsets = '0;
      srr_tb_top.u_mem.set_write_outstanding(0);
      srr_tb_top.boot();
      fork
        watch_vp_loads();
      join_none
      srr_tb_top.wait_halt();
      disable fork;
      srr_tb_top.u_mem.set_write_outstanding(8);
      note($sformatf(
           "vp_load: %0d VPs while a load was in the block, at offsets %04x, drain let go %0d times",
           vp_load_spans,
           vp_load_offsets,
           vp_load_releases
           ));
      check(vp_load_spans != 0, "vp_load: no VP came while a load of core 0 was in the block");
      finish_program();
    end
  endtask

  // Tag checker self-test: APB timing of ST_TAG_STATUS reads against the START write
  localparam longint unsigned TagRunCycles = 49 * JournalEntries + 5;
  localparam logic [31:0] TagBusy = 32'h0000_0001;
  localparam logic [31:0] TagDone = 32'h0000_0002;
  localparam logic [31:0] TagFail = 32'h0000_0004;

  bit tag_watch;
  longint unsigned tag_cycle;
  longint unsigned tag_setup;
  longint unsigned tag_start;
  longint unsigned tag_read_cycles[$];
  logic [31:0] tag_read_values[$];

  initial begin
    tag_watch = 1'b0;
    tag_cycle = 0;
  end

  // Record the access phase of an accepted START and the setup phase of every status read
  always @(posedge srr_tb_top.clk) begin
    tag_cycle++;
    if (tag_watch && srr_tb_top.apb_req.psel) begin
      if (!srr_tb_top.apb_req.penable) begin
        tag_setup = tag_cycle;
      end else if (srr_tb_top.apb_rsp.pready && !srr_tb_top.apb_rsp.pslverr) begin
        if (srr_tb_top.apb_req.pwrite && srr_tb_top.apb_req.paddr == RegStTagCommand) begin
          tag_start = tag_cycle;
        end
        if (!srr_tb_top.apb_req.pwrite && srr_tb_top.apb_req.paddr == RegStTagStatus) begin
          tag_read_cycles.push_back(tag_setup);
          tag_read_values.push_back(srr_tb_top.apb_rsp.prdata);
        end
      end
    end
  end

  function automatic logic [31:0] tag_result(input bit fail, input int unsigned first,
                                             input int unsigned count);
    return TagDone | (fail ? TagFail : 32'h0) | (32'(first) << 8) | (32'(count) << 16);
  endfunction

  // One run: START, the refused writes of a run, then reads across its end. Every read is
  // checked against the cycle of its setup phase; reads before cycle clean_before must show no
  // failing entry.
  task automatic tag_selftest_run(input string what, input logic [31:0] expected,
                                  input longint unsigned clean_before);
    logic [31:0] value;
    longint unsigned polls;
    longint unsigned elapsed;
    tag_read_cycles.delete();
    tag_read_values.delete();
    tag_start = 0;
    expect_write_okay(RegStTagCommand, 32'h1, {what, ": START"});
    read_register(RegStTagStatus, value);
    check(tag_start != 0, {what, ": START write not seen on APB"});
    expect_write_error(RegStTagCommand, 32'h1, {what, ": START during a run"});
    expect_write_error(RegCtrl, CtrlSelftest, {what, ": CTRL during a run"});
    expect_write_error(RegCommand, CommandStart, {what, ": COMMAND.START during a run"});
    expect_write_okay(RegStJPattern0, 32'h0BAD_F00D, {what, ": self-test pattern during a run"});
    read_register(RegStTagStatus, value);

    // Poll across the last cycles of the run
    elapsed = tag_cycle - tag_start;
    if (elapsed + 24 < TagRunCycles) begin
      srr_tb_top.wait_cycles(32'(TagRunCycles - 24 - elapsed));
    end
    polls = 0;
    do begin
      read_register(RegStTagStatus, value);
      polls++;
    end while ((value & TagBusy) != 0 && polls < TagRunCycles);
    read_register(RegStTagStatus, value);
    @(negedge srr_tb_top.clk);

    // Each read against the cycle of its setup phase
    foreach (tag_read_cycles[index]) begin
      longint unsigned phase;
      logic [31:0] seen;
      phase = tag_read_cycles[index] - tag_start;
      seen  = tag_read_values[index];
      if (phase >= 1 && phase <= TagRunCycles) begin
        check((seen & (TagBusy | TagDone)) == TagBusy, $sformatf(
              "%s: ST_TAG_STATUS %08x in cycle %0d of the run, expected BUSY 1 and DONE 0",
              what,
              seen,
              phase
              ));
        if (phase < clean_before) begin
          check((seen & (TagFail | 32'h00FF_7F00)) == 0, $sformatf(
                "%s: ST_TAG_STATUS %08x in cycle %0d, before any wrong verdict is possible",
                what,
                seen,
                phase
                ));
        end
      end else if (phase > TagRunCycles) begin
        check(seen == expected, $sformatf(
              "%s: ST_TAG_STATUS %08x in cycle %0d, after the run of %0d cycles, expected %08x",
              what,
              seen,
              phase,
              TagRunCycles,
              expected
              ));
      end
    end
    note($sformatf(
         "%s: ST_TAG_STATUS %08x after the run, expected %08x, %0d reads checked",
         what,
         value,
         expected,
         tag_read_cycles.size()
         ));
  endtask

  // Nothing of a run reaches the journal, the log, the counters or the interrupts
  task automatic tag_selftest_quiet(input string what);
    logic [31:0] total;
    expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {what, ": OCCUPANCY"});
    expect_register(RegPeakOccupancy, 32'h0, 32'hFFFF_FFFF, {what, ": PEAK_OCCUPANCY"});
    expect_register(RegErrInfo, 32'h0, 32'hFFFF_FFFF, {what, ": ERR_INFO"});
    expect_register(RegErrCount, 32'h0, 32'hFFFF_FFFF, {what, ": ERR_COUNT"});
    expect_register(RegIrqStatus, 32'h0, 32'hFFFF_FFFF, {what, ": IRQ_STATUS"});
    expect_register(RegCntCorrected, 32'h0, 32'hFFFF_FFFF, {what, ": CNT_CORRECTED"});
    expect_register(RegCntUncorrectable, 32'h0, 32'hFFFF_FFFF, {what, ": CNT_UNCORRECTABLE"});
    expect_register(RegStatus, 32'h0, 32'hFFFF_FFFF, {what, ": STATUS"});
    read_rollbacks(total);
    check(total == 0, $sformatf("%s: %0d rollbacks counted", what, total));
    check(!srr_tb_top.irq && !srr_tb_top.reset_request, {what, ": irq_o or reset_request_o high"});
  endtask

  // Tag checker self-test runs before START: clean, one entry stuck at 0, one stuck at 1, clean
  // again, then a program on the journal the runs leave
  task automatic test_tag_selftest();
    int unsigned low;
    int unsigned high;
    prepare(MODE_LOCKSTEP, "sort", "", 256);
    tag_watch = 1'b1;
    note("tag_selftest: registers before a run");
    expect_register(RegStTagStatus, 32'h0, 32'hFFFF_FFFF, "tag_selftest: reset value");
    expect_write_error(RegStTagCommand, 32'h1, "tag_selftest: START with CTRL.SELFTEST 0");
    expect_write_okay(RegCtrl, CtrlSelftest, "tag_selftest: CTRL.SELFTEST");
    expect_write_error(RegStTagCommand, 32'h0, "tag_selftest: write without START");
    expect_write_error(RegStTagCommand, 32'h3, "tag_selftest: START with a reserved bit");
    expect_register(RegStTagStatus, 32'h0, 32'hFFFF_FFFF, "tag_selftest: after refused writes");

    note("tag_selftest: clean run");
    tag_selftest_run("tag_selftest: clean run", tag_result(1'b0, 0, 0), TagRunCycles + 1);
    tag_selftest_quiet("tag_selftest: after the clean run");

    // Entry low fails alone; nothing of it can show before its own tags are written
    low = draw_range(2, JournalEntries - 1);
    note($sformatf("tag_selftest: check output of entry %0d stuck at 0", low));
    @(negedge srr_tb_top.clk);
    srr_tb_top.u_sites.stick_tag_check(low, 1'b0);
    tag_selftest_run($sformatf("tag_selftest: entry %0d stuck at 0", low), tag_result(1'b1, low, 1),
                     49 * longint'(low));

    high = draw_range(0, JournalEntries - 1);
    note($sformatf("tag_selftest: check output of entry %0d stuck at 1", high));
    @(negedge srr_tb_top.clk);
    srr_tb_top.u_sites.stick_tag_check(high, 1'b1);
    tag_selftest_run($sformatf("tag_selftest: entry %0d stuck at 1", high), tag_result(
                     1'b1, 0, JournalEntries), 1);
    @(negedge srr_tb_top.clk);
    srr_tb_top.u_sites.release_tag_check();

    note("tag_selftest: clean run after the release");
    tag_selftest_run("tag_selftest: clean run after the release", tag_result(1'b0, 0, 0),
                     TagRunCycles + 1);
    tag_selftest_quiet("tag_selftest: after every run");
    tag_watch = 1'b0;

    // CTRL without SELFTEST, then START and the program against its golden state
    note("tag_selftest: sort in lockstep on the journal the runs left");
    srr_tb_top.boot();
    finish_program();
  endtask

  // Drain check of the reference model on made-up journals
  task automatic test_model_selftest();
    int unsigned wrong;
    note("model_selftest: drain check of the reference model on made-up journals");
    @(negedge srr_tb_top.clk);
    wrong = srr_tb_top.u_model.self_test();
    check(wrong == 0, $sformatf(
          "model_selftest: %0d cases of the drain check gave the wrong verdict", wrong));
    note($sformatf("model_selftest: %0d cases gave the wrong verdict", wrong));
  endtask

  // Test selection. Start each test in a fork of its own, so that Verilator builds it as a
  // separate coroutine, because inlined together the tests make one C++ function too large to
  // compile in reasonable time.
  task automatic run(input string name);
    random_state = srr_tb_top.seed + 32'd1;
    case (name)
      "programs_lockstep":
      fork
        test_programs(MODE_LOCKSTEP);
      join
      "programs_split":
      fork
        test_programs(MODE_SPLIT);
      join
      "store_merge":
      fork
        test_store_merge();
      join
      "load_sources":
      fork
        test_load_sources();
      join
      "full_journal":
      fork
        test_full_journal();
      join
      "drain_slverr":
      fork
        test_drain_slverr();
      join
      "core_bursts":
      fork
        test_core_bursts();
      join
      "reset_traffic":
      fork
        test_reset_traffic();
      join
      "registers":
      fork
        test_registers();
      join
      "random":
      fork
        test_random();
      join
      "epoch_mix":
      fork
        test_epoch_mix();
      join
      "restore_error":
      fork
        test_restore_error();
      join
      "system_escalation":
      fork
        test_system_escalation();
      join
      "device_once":
      fork
        test_device_once();
      join
      "drain_switch":
      fork
        test_drain_switch();
      join
      "vp_load":
      fork
        test_vp_load();
      join
      "load_latency":
      fork
        test_load_latency();
      join
      "campaign":
      fork
        srr_tb_top.u_campaign.run();
      join
      "device_pairs":
      fork
        test_device_pairs();
      join
      "model_selftest":
      fork
        test_model_selftest();
      join
      "tag_selftest":
      fork
        test_tag_selftest();
      join
      default: srr_tb_top.error($sformatf("unknown test %s", name));
    endcase
    srr_tb_top.u_model.report();
  endtask

endmodule
/* verilator lint_on UNUSEDSIGNAL */
