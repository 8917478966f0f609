// Directed device, drain and reset tests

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
            write && offset == PeriphFifo && data == 32'(DeviceSteps - step_index + 100), $sformatf(
            "%s: access %0d is write %0d to %03x of %0d", what, index, write, offset, data));
      end else begin
        srr_tb_top.u_tests.check(
            !write && offset == PeriphSequence && data == 32'(step_index + 1), $sformatf(
            "%s: access %0d is write %0d to %03x returning %0d", what, index, write, offset, data));
      end
      if (write) begin
        pushes++;
      end else begin
        sequence_reads++;
      end
    end
    srr_tb_top.u_tests.check(
        size == (pushes_per_step + 1) * DeviceSteps, $sformatf(
        "%s: %0d device accesses, expected %0d", what, size, (pushes_per_step + 1) * DeviceSteps));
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
  srr_tb_top.u_tests.expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {what, ": journal empty"});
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
    what = $sformatf("reset_first_cycle: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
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
    srr_tb_top.u_tests.expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {what, ": journal empty"
                                       });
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

// A device load right behind a store of the same core: the read goes to memory only after the
// B of that store's write
task automatic test_device_behind_store();
  for (int mode = 0; mode < 2; mode++) begin
    logic [31:0] total;
    logic [31:0] buffer;
    logic [31:0] sum;
    bit escalated;
    string what;
    what =
        $sformatf("device_behind_store: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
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
        "%s: %0d device reads behind a store, %0d before its B", what, behind_loads, behind_early));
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
        "%s: %0d AW and %0d B handshakes when DRAINED read 1", what, aw_handshakes, b_handshakes));
    store_watch_armed = 1'b0;

    // Resume in the same mode and run to the end
    srr_tb_top.reg_write(RegCommand, CommandResume);
    srr_tb_top.u_tests.wait_status(StatusDrained, 32'h0, {what, ": resume"});
    srr_tb_top.u_tests.finish_program();
    end_case(what, 0);
  end
endtask
