// Sioule-RRU top-level testbench

module srr_tb_top;

  import srr_pkg::*;
  import srr_tb_pkg::*;

  // 96 MHz nominal
  localparam realtime HalfPeriod = 5.208ns;
  localparam int unsigned QuiesceIdleCycles = 64;
  localparam int unsigned QuiescePollLimit = 200000;
  localparam real PerfLossLimit = 0.02;

  // Clock and reset; the models sample the reset both as a level and as an edge
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // Assert the reset at time 0, with the synchronizer output set high just before, so that its
  // fall is an edge to every flop behind it. From a random low start those flops would keep their
  // random values until the first clock edge, which a reset held from power-up never shows.
  initial begin
`ifndef SRR_GATE_LEVEL
    u_dut.u_reset_sync.second_q = 1'b1;
`endif
    rst_n = 1'b0;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Run settings
  srr_mode_e mode;
  bit bypass;
  int unsigned seed;
  int unsigned interval;
  longint unsigned timeout;

  // Core side, as the cores see it
  srr_axi_req_t [NumCores-1:0] core_axi_req;
  srr_axi_rsp_t [NumCores-1:0] core_axi_rsp;
  srr_commit_t [NumCores-1:0] core_commit;
  logic [NumCores-1:0] core_parity_error;
  logic [NumCores-1:0] core_halted;
  srr_restore_t [NumCores-1:0] core_restore;

  // Core side, as the block sees it
  srr_axi_req_t [NumCores-1:0] dut_core_axi_req;
  srr_axi_rsp_t [NumCores-1:0] dut_core_axi_rsp;
  srr_commit_t [NumCores-1:0] dut_core_commit;
  logic [NumCores-1:0] dut_core_parity_error;
  logic [NumCores-1:0] dut_core_halted;
  srr_restore_t [NumCores-1:0] dut_core_restore;

  // Ideal data port and restore driver used with +bypass
  srr_axi_rsp_t [NumCores-1:0] ideal_axi_rsp;
  srr_restore_t [NumCores-1:0] bypass_restore;

  // Memory, registers and block outputs
  srr_axi_req_t mem_axi_req;
  srr_axi_rsp_t mem_axi_rsp;
  srr_apb_req_t apb_req;
  srr_apb_rsp_t apb_rsp;
  logic irq;
  logic reset_request;
  logic device_valid;
  logic device_write;
  logic [11:0] device_offset;
  logic [31:0] device_wdata;
  logic [3:0] device_strb;
  logic [31:0] device_rdata;

  // Epoch events inside the block
  logic [NumContexts-1:0] validate;
  logic [NumContexts-1:0] discard;

  // Direct drivers that a test can put in place of a core's data port or the APB master
  bit port_override[NumCores];
  srr_axi_req_t port_override_req[NumCores];
  bit apb_override;
  srr_apb_req_t apb_override_req;
  srr_apb_req_t apb_master_req;

  initial begin
    for (int core = 0; core < NumCores; core++) begin
      port_override[core] = 1'b0;
      port_override_req[core] = '0;
      bypass_restore[core] = '0;
    end
    apb_override = 1'b0;
    apb_override_req = '0;
    perf_counting = 1'b0;
  end

  // Route the cores to the block or to the ideal port
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      if (bypass) begin
        dut_core_axi_req[core] = '0;
        core_axi_rsp[core] = ideal_axi_rsp[core];
      end else if (port_override[core]) begin
        dut_core_axi_req[core] = port_override_req[core];
        core_axi_rsp[core] = '0;
      end else begin
        dut_core_axi_req[core] = core_axi_req[core];
        core_axi_rsp[core] = dut_core_axi_rsp[core];
      end
      dut_core_commit[core] = bypass ? '0 : core_commit[core];
      dut_core_parity_error[core] = bypass ? 1'b0 : core_parity_error[core];
      dut_core_halted[core] = bypass ? 1'b1 : core_halted[core];
      core_restore[core] = bypass ? bypass_restore[core] : dut_core_restore[core];
    end
    apb_req = apb_override ? apb_override_req : apb_master_req;
  end

  srr_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_axi_req_i     (dut_core_axi_req),
      .core_axi_rsp_o     (dut_core_axi_rsp),
      .core_commit_i      (dut_core_commit),
      .core_parity_error_i(dut_core_parity_error),
      .core_halted_i      (dut_core_halted),
      .core_restore_o     (dut_core_restore),
      .mem_axi_req_o      (mem_axi_req),
      .mem_axi_rsp_i      (mem_axi_rsp),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq),
      .reset_request_o    (reset_request)
  );

  assign validate = u_dut.u_sequencer.seq_journal_validate_o;
  assign discard  = u_dut.u_sequencer.seq_journal_discard_o;

  srr_core_model #(
      .HartId(32'd0)
  ) u_core0 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_req_o     (core_axi_req[0]),
      .axi_rsp_i     (core_axi_rsp[0]),
      .commit_o      (core_commit[0]),
      .parity_error_o(core_parity_error[0]),
      .halted_o      (core_halted[0]),
      .restore_i     (core_restore[0])
  );

  srr_core_model #(
      .HartId(32'd1)
  ) u_core1 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_req_o     (core_axi_req[1]),
      .axi_rsp_i     (core_axi_rsp[1]),
      .commit_o      (core_commit[1]),
      .parity_error_o(core_parity_error[1]),
      .halted_o      (core_halted[1]),
      .restore_i     (core_restore[1])
  );

  srr_axi_mem u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .split_i        (mode == MODE_SPLIT),
      .axi_req_i      (mem_axi_req),
      .axi_rsp_o      (mem_axi_rsp),
      .device_valid_o (device_valid),
      .device_write_o (device_write),
      .device_offset_o(device_offset),
      .device_wdata_o (device_wdata),
      .device_strb_o  (device_strb),
      .device_rdata_i (device_rdata)
  );

  srr_periph_model u_periph (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .device_valid_i (device_valid),
      .device_write_i (device_write),
      .device_offset_i(device_offset),
      .device_wdata_i (device_wdata),
      .device_strb_i  (device_strb),
      .device_rdata_o (device_rdata)
  );

  srr_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_master_req),
      .apb_rsp_i(apb_rsp)
  );

  srr_ref_model u_model (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_axi_req_i     (dut_core_axi_req),
      .core_axi_rsp_i     (dut_core_axi_rsp),
      .core_commit_i      (dut_core_commit),
      .core_parity_error_i(dut_core_parity_error),
      .core_halted_i      (dut_core_halted),
      .core_restore_i     (dut_core_restore),
      .mem_axi_req_i      (mem_axi_req),
      .mem_axi_rsp_i      (mem_axi_rsp),
      .apb_req_i          (apb_req),
      .apb_rsp_i          (apb_rsp),
      .irq_i              (irq),
      .reset_request_i    (reset_request),
      .validate_i         (validate),
      .discard_i          (discard)
  );

`ifndef SRR_GATE_LEVEL
  srr_tests u_tests ();

  // Upset sites, campaign and recovery time
  srr_upset_sites u_sites ();
  srr_campaign u_campaign ();
  srr_recovery_monitor u_recovery ();
  srr_directed_tests u_directed ();
`endif

  // Ideal data port: every request is taken at once and answered in the next cycle. It writes
  // the memory model through its backdoor, so it is a plain always block.
  for (genvar core = 0; core < NumCores; core++) begin : gen_ideal
    logic b_valid_q;
    logic r_valid_q;
    logic [31:0] r_data_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_valid_q <= 1'b0;
        r_valid_q <= 1'b0;
        r_data_q  <= '0;
      end else begin
        b_valid_q <= 1'b0;
        r_valid_q <= 1'b0;
        if (bypass && core_axi_req[core].aw_valid && core_axi_req[core].w_valid) begin
          u_mem.write_strobed(core_axi_req[core].aw.addr, core_axi_req[core].w.data,
                              core_axi_req[core].w.strb);
          b_valid_q <= 1'b1;
        end
        if (bypass && core_axi_req[core].ar_valid) begin
          r_valid_q <= 1'b1;
          r_data_q  <= u_mem.read_word(core_axi_req[core].ar.addr);
        end
      end
    end

    always_comb begin
      ideal_axi_rsp[core]          = '0;
      ideal_axi_rsp[core].aw_ready = 1'b1;
      ideal_axi_rsp[core].w_ready  = 1'b1;
      ideal_axi_rsp[core].ar_ready = 1'b1;
      ideal_axi_rsp[core].b_valid  = b_valid_q;
      ideal_axi_rsp[core].r_valid  = r_valid_q;
      ideal_axi_rsp[core].r.data   = r_data_q;
      ideal_axi_rsp[core].r.last   = 1'b1;
    end
  end

  // Programs
  string program_file[NumCores];
  bit program_loaded[NumCores];
  logic [31:0] entry_addr[NumCores];
  logic [31:0] halt_addr[NumCores];
  logic [31:0] golden_start[NumCores];
  logic [31:0] golden_end[NumCores];
  bit golden_valid[NumCores];
  logic [31:0] golden_regs[NumCores][32];
  logic [31:0] golden_mem0[logic [31:0]];
  logic [31:0] golden_mem1[logic [31:0]];

  // Progress of each core toward its halt loop
  logic [NumCores-1:0] at_halt;
  logic [NumContexts-1:0] vp_after_halt;
  longint unsigned commits[NumCores];
  longint unsigned first_commit_cycle[NumCores];
  longint unsigned halt_cycle[NumCores];
  longint unsigned halt_commits[NumCores];

  // Test bookkeeping
  int unsigned test_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  bit test_running;
  string test_name;
  longint unsigned test_start_cycle;

  function automatic int unsigned program_of(int core);
    return (mode == MODE_SPLIT) ? core : 0;
  endfunction

  function automatic logic [NumCores-1:0] running_cores();
    if (mode == MODE_SPLIT) begin
      return 2'b11;
    end
    return bypass ? 2'b01 : 2'b11;
  endfunction

  function automatic logic core_runs(int core);
    logic [NumCores-1:0] cores;
    cores = running_cores();
    return cores[core];
  endfunction

  function automatic logic [NumCores-1:0] context_cores(int ctx);
    if (mode == MODE_SPLIT) begin
      return NumCores'(1) << ctx;
    end
    return (ctx == 0) ? running_cores() : '0;
  endfunction

  // Track halt arrival, the VP after it, and commit rates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_halt <= '0;
      vp_after_halt <= '0;
      for (int core = 0; core < NumCores; core++) begin
        commits[core] <= 0;
        first_commit_cycle[core] <= 0;
        halt_cycle[core] <= 0;
        halt_commits[core] <= 0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (core_commit[core].valid) begin
          commits[core] <= commits[core] + 1;
          if (commits[core] == 0) begin
            first_commit_cycle[core] <= cycle;
          end
          if (core_commit[core].next_pc == halt_addr[program_of(core)] && !at_halt[core]) begin
            at_halt[core] <= 1'b1;
            halt_cycle[core] <= cycle;
            halt_commits[core] <= commits[core] + 1;
          end
        end
        if (core_restore[core].restart) begin
          at_halt[core] <= 1'b0;
        end
      end
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (validate[ctx] && context_cores(
                ctx
            ) != '0 && (at_halt & context_cores(
                ctx
            )) == context_cores(
                ctx
            )) begin
          vp_after_halt[ctx] <= 1'b1;
        end
        if (discard[ctx] || (at_halt & context_cores(ctx)) != context_cores(ctx)) begin
          vp_after_halt[ctx] <= 1'b0;
        end
      end
    end
  end

  // Messages
  task automatic error(input string message);
    test_errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endtask

  task automatic note(input string message);
    $display("[%0d] %s", cycle, message);
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Assert and release the reset at falling edges, so that no model samples it in the same
  // step as a rising edge, and return in the first cycle after the block leaves reset, which is
  // two rising edges after the release because of its synchronizer
  task automatic reset(input int unsigned cycles = 8);
    @(negedge clk);
    rst_n = 1'b0;
    for (int core = 0; core < NumCores; core++) begin
      bypass_restore[core] = '0;
    end
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Registers
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, slverr);
    if (slverr) begin
      error($sformatf("PSLVERR on write of %08x to %03x", data, addr));
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) begin
      error($sformatf("PSLVERR on read of %03x", addr));
    end
  endtask

  // Read the symbol table written by nm; the symbol type column is read and dropped
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_symbols(input int core, input string file);
    int fd;
    logic [31:0] value;
    string kind;
    string name;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      error($sformatf("cannot read %s", file));
      return;
    end
    entry_addr[core] = '0;
    halt_addr[core] = '0;
    golden_start[core] = '0;
    golden_end[core] = '0;
    while ($fscanf(
        fd, "%h %s %s\n", value, kind, name
    ) == 3) begin
      case (name)
        "_start": entry_addr[core] = value;
        "halt": halt_addr[core] = value;
        "_golden_start": golden_start[core] = value;
        "_golden_end": golden_end[core] = value;
        default: ;
      endcase
    end
    $fclose(fd);
    if (halt_addr[core] == 0 || golden_end[core] < golden_start[core]) begin
      error($sformatf("%s lacks _start, halt or the golden region", file));
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Read a golden file: "pc VALUE", "xN VALUE" and "mem ADDRESS VALUE" lines
  task automatic read_golden(input int core, input string file);
    int fd;
    string line;
    logic [31:0] first;
    logic [31:0] second;
    int index;
    golden_valid[core] = 1'b0;
    if (core == 0) begin
      golden_mem0.delete();
    end else begin
      golden_mem1.delete();
    end
    fd = $fopen(file, "r");
    if (fd == 0) begin
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "mem %h %h", first, second) == 2) begin
        if (core == 0) begin
          golden_mem0[first] = second;
        end else begin
          golden_mem1[first] = second;
        end
      end else if ($sscanf(line, "pc %h", first) == 1) begin
        golden_regs[core][0] = first;
      end else if ($sscanf(line, "x%d %h", index, first) == 2) begin
        if (index > 0 && index < 32) begin
          golden_regs[core][index] = first;
        end
      end
    end
    $fclose(fd);
    golden_valid[core] = 1'b1;
  endtask

  // Load a program for one core, together with its symbols and golden state
  task automatic load_program(input int core, input string hex);
    string base;
    int count;
    logic [39:0] bytes[$];
    if (hex.len() > 4 && hex.substr(hex.len() - 4, hex.len() - 1) == ".hex") begin
      base = hex.substr(0, hex.len() - 5);
    end else begin
      base = hex;
    end
    read_symbols(core, {base, ".sym"});
    read_golden(core, {base, ".golden"});
    u_mem.clear_range(golden_start[core], golden_end[core] - golden_start[core]);
    u_mem.load_hex(hex, count);
    if (count <= 0) begin
      error($sformatf("cannot read %s", hex));
      return;
    end

    // Tell the reference model what memory holds behind the block
    for (logic [31:0] addr = golden_start[core]; addr < golden_end[core]; addr += 4) begin
      u_model.preset_word(addr, u_mem.read_word(addr));
    end
    count = srr_tb_pkg::read_hex(hex, bytes);
    foreach (bytes[index]) begin
      if (bytes[index][9:8] == 2'b00) begin
        u_model.preset_word(bytes[index][39:8], u_mem.read_word(bytes[index][39:8]));
      end
    end
    if (core == 0) begin
      u_core0.load_hex(hex);
    end else begin
      u_core1.load_hex(hex);
    end
    program_file[core]   = hex;
    program_loaded[core] = 1'b1;
  endtask

  task automatic configure();
    if (bypass) begin
      return;
    end
    reg_write(RegCtrl, (mode == MODE_SPLIT) ? CtrlMode : 32'h0);
    reg_write(RegInterval, interval);
    reg_write(RegBootAddr0, entry_addr[0]);
    reg_write(RegBootAddr1, (mode == MODE_SPLIT) ? entry_addr[1] : entry_addr[0]);
    reg_write(RegRegionBase0, DeviceBase);
    reg_write(RegRegionSize0, DeviceSize >> 12);
  endtask

  task automatic start();
    if (!program_loaded[0] || (mode == MODE_SPLIT && !program_loaded[1])) begin
      error("start without a program for every core of the mode");
    end

    // Lockstep runs core 0's program on both cores
    if (mode == MODE_LOCKSTEP && program_loaded[0]) begin
      u_core1.load_hex(program_file[0]);
    end

    if (!bypass) begin
      reg_write(RegCommand, CommandStart);
      return;
    end

    // Restart the cores directly when the block is bypassed
    @(negedge clk);
    for (int core = 0; core < NumCores; core++) begin
      if (core_runs(core)) begin
        bypass_restore[core].restart = 1'b1;
        bypass_restore[core].restart_pc = entry_addr[program_of(core)];
      end
    end
    @(negedge clk);
    for (int core = 0; core < NumCores; core++) begin
      bypass_restore[core] = '0;
    end
  endtask

  task automatic boot();
    string mode_name;
    string suffix;
    mode_name = (mode == MODE_SPLIT) ? "split" : "lockstep";
    suffix = bypass ? ", block bypassed" : "";
    note($sformatf("boot in %s mode, interval %0d%s", mode_name, interval, suffix));
    configure();
    start();
  endtask

  task automatic wait_halt();
    logic [NumCores-1:0] cores;
    cores = running_cores();
    while ((at_halt & cores) != cores) begin
      @(posedge clk);
    end
    note("every core reached halt");
  endtask

  // Let the last epoch validate and drain
  task automatic quiesce();
    logic [NumContexts-1:0] contexts;
    logic [31:0] occupancy;
    int unsigned idle;
    int unsigned polls;
    if (bypass) begin
      wait_cycles(4);
      return;
    end
    contexts = (mode == MODE_SPLIT) ? 2'b11 : 2'b01;
    polls = 0;
    while ((vp_after_halt & contexts) != contexts) begin
      @(posedge clk);
      polls++;
      if (polls > QuiescePollLimit) begin
        error("no VP after the cores reached halt");
        return;
      end
    end
    idle  = 0;
    polls = 0;
    while (idle < QuiesceIdleCycles) begin
      @(negedge clk);
      idle = u_mem.write_side_idle() ? idle + 1 : 0;
      polls++;
      if (polls > QuiescePollLimit) begin
        error("memory write side never went idle");
        return;
      end
    end
    reg_read(RegOccupancy, occupancy);
    if (occupancy != 0) begin
      error($sformatf("journal still holds %0d entries after the drain", occupancy));
    end
    u_model.check_drained();
    note("journal drained");
  endtask

  function automatic logic [31:0] golden_word(int core, logic [31:0] addr);
    return (core == 0) ? golden_mem0[addr] : golden_mem1[addr];
  endfunction

  // Compare registers and the golden data region with the golden run
  task automatic check_final();
    int unsigned mismatches;
    int unsigned words;
    logic [31:0] value;
    logic [31:0] addr;
    for (int core = 0; core < NumCores; core++) begin
      automatic int unsigned slot = program_of(core);
      if (!core_runs(core)) begin
        continue;
      end
      if (!golden_valid[slot]) begin
        error($sformatf("no golden state for %s", program_file[slot]));
        continue;
      end
      mismatches = 0;
      for (int index = 0; index < 32; index++) begin
        value = (core == 0) ? u_core0.get_register(index) : u_core1.get_register(index);
        if (value !== golden_regs[slot][index]) begin
          string register_name;
          mismatches++;
          register_name = (index == 0) ? "pc" : $sformatf("x%0d", index);
          error($sformatf(
                "core%0d %s is %08x, golden %08x",
                core,
                register_name,
                value,
                golden_regs[slot][index]
                ));
        end
      end
      words = 0;
      if (slot == 0) begin
        foreach (golden_mem0[key]) begin
          addr = key;
          words++;
          value = u_mem.read_word(addr);
          if (value !== golden_mem0[key]) begin
            mismatches++;
            if (mismatches <= 16) begin
              error($sformatf("memory %08x is %08x, golden %08x", addr, value, golden_mem0[key]));
            end
          end
        end
      end else begin
        foreach (golden_mem1[key]) begin
          addr = key;
          words++;
          value = u_mem.read_word(addr);
          if (value !== golden_mem1[key]) begin
            mismatches++;
            if (mismatches <= 16) begin
              error($sformatf("memory %08x is %08x, golden %08x", addr, value, golden_mem1[key]));
            end
          end
        end
      end
      if (mismatches > 16) begin
        error($sformatf("core%0d: %0d mismatches in all", core, mismatches));
      end
      note($sformatf(
           "core%0d final state: 32 registers and %0d words checked, %0d mismatches",
           core,
           words,
           mismatches
           ));
    end
  endtask

  task automatic run_program();
    boot();
    wait_halt();
    quiesce();
    check_final();
  endtask

  // Commit rate of every running core from its first commit to its arrival at halt
  task automatic measure_rates(output real rate[NumCores]);
    for (int core = 0; core < NumCores; core++) begin
      rate[core] = 0.0;
      if (core_runs(core) && halt_cycle[core] > first_commit_cycle[core]) begin
        rate[core] = real'(halt_commits[core]) /
            real'(halt_cycle[core] - first_commit_cycle[core] + 1);
        note($sformatf(
             "core%0d retired %0d instructions in %0d cycles, %.4f per cycle",
             core,
             halt_commits[core],
             halt_cycle[core] - first_commit_cycle[core] + 1,
             rate[core]
             ));
      end
    end
  endtask

  // Stall counters of the perf run, by cause, from the core ports and a few named signals
  bit perf_counting;
  longint unsigned perf_cycles[NumCores];
  longint unsigned stall_hold[NumCores];
  longint unsigned stall_space[NumCores];
  longint unsigned stall_queue[NumCores];
  longint unsigned stall_write_other[NumCores];
  longint unsigned stall_read_ready[NumCores];
  longint unsigned stall_load_wait[NumCores];
  longint unsigned intake_lost[NumCores];
  longint unsigned intake_taken[NumCores];
  int unsigned reads_open[NumCores];
  longint unsigned vp_taken[NumContexts];
  longint unsigned vp_deferred[NumContexts];
  longint unsigned vp_block_queue[NumContexts];
  longint unsigned vp_block_insert[NumContexts];
  longint unsigned vp_block_decode[NumContexts];
  longint unsigned vp_block_pending[NumContexts];
  longint unsigned vp_block_error[NumContexts];

  task automatic clear_perf_counters();
    for (int core = 0; core < NumCores; core++) begin
      perf_cycles[core] = 0;
      stall_hold[core] = 0;
      stall_space[core] = 0;
      stall_queue[core] = 0;
      stall_write_other[core] = 0;
      stall_read_ready[core] = 0;
      stall_load_wait[core] = 0;
      intake_lost[core] = 0;
      intake_taken[core] = 0;
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      vp_taken[ctx] = 0;
      vp_deferred[ctx] = 0;
      vp_block_queue[ctx] = 0;
      vp_block_insert[ctx] = 0;
      vp_block_decode[ctx] = 0;
      vp_block_pending[ctx] = 0;
      vp_block_error[ctx] = 0;
    end
  endtask

`ifndef SRR_GATE_LEVEL
  // Classify each cycle of a running core that does not move its request on
  for (genvar core = 0; core < NumCores; core++) begin : gen_stall
    logic write_wait;
    logic read_wait;
    logic port_queue_full;
    assign write_wait = core_axi_req[core].aw_valid && !core_axi_rsp[core].aw_ready;
    assign read_wait = core_axi_req[core].ar_valid && !core_axi_rsp[core].ar_ready;
    assign port_queue_full = u_dut.g_port[core].u_core_port.queue_full;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_open[core] <= 0;
      end else begin
        reads_open[core] <= reads_open[core] +
            32'(core_axi_req[core].ar_valid && core_axi_rsp[core].ar_ready) -
            32'(core_axi_rsp[core].r_valid && core_axi_req[core].r_ready);
        if (perf_counting && !bypass) begin
          if (u_dut.port_journal_req_valid[core]) begin
            if (u_dut.journal_port_req_ready[core]) begin
              intake_taken[core]++;
            end else if (u_dut.journal_port_req_ready[1-core]) begin
              intake_lost[core]++;
            end
          end
        end
        if (perf_counting && !bypass && commits[core] != 0 && !at_halt[core]) begin
          perf_cycles[core]++;
          if (write_wait) begin
            if (u_dut.seq_port_hold_writes[core]) begin
              stall_hold[core]++;
            end else if (!u_dut.journal_port_store_space[core]) begin
              stall_space[core]++;
            end else if (port_queue_full) begin
              stall_queue[core]++;
            end else begin
              stall_write_other[core]++;
            end
          end else if (read_wait) begin
            stall_read_ready[core]++;
          end else if (reads_open[core] != 0) begin
            stall_load_wait[core]++;
          end
        end
      end
    end
  end

  // Count the cycles in which a VP trigger waits, by each condition that holds it off
  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : gen_vp_wait
    always @(posedge clk) begin
      if (perf_counting && !bypass && context_cores(
              ctx
          ) != '0 && u_dut.u_sequencer.g_context[ctx].u_context.live) begin
        if (u_dut.u_sequencer.vp[ctx]) begin
          vp_taken[ctx]++;
        end else if (u_dut.u_sequencer.g_context[ctx].u_context.trigger) begin
          vp_deferred[ctx]++;
          if (!u_dut.u_sequencer.g_context[ctx].u_context.queue_ready_i) vp_block_queue[ctx]++;
          if (!u_dut.u_sequencer.g_context[ctx].u_context.insert_idle_i) vp_block_insert[ctx]++;
          if (u_dut.u_sequencer.g_context[ctx].u_context.decode_busy_i) vp_block_decode[ctx]++;
          if (!u_dut.u_sequencer.g_context[ctx].u_context.pending_empty_i) begin
            vp_block_pending[ctx]++;
          end
          if (u_dut.u_sequencer.error_any[ctx] || u_dut.u_sequencer.escalate_now) begin
            vp_block_error[ctx]++;
          end
        end
      end
    end
  end
`endif

  // Print the stall and VP tables of the perf run
  task automatic report_stalls(input longint unsigned ideal_cycles[NumCores]);
    note("perf: stall cycles by cause, from the first commit to halt");
    note(
        "perf:   core  cycles  over ideal  deferral hold  journal space  port queue  other AW/W  AR low  load wait  intake lost");
    for (int core = 0; core < NumCores; core++) begin
      if (!core_runs(core)) begin
        continue;
      end
      note($sformatf(
           "perf:   %4d %7d %11d %14d %14d %11d %11d %7d %10d %12d",
           core,
           perf_cycles[core],
           longint'(perf_cycles[core]) - longint'(ideal_cycles[core]),
           stall_hold[core],
           stall_space[core],
           stall_queue[core],
           stall_write_other[core],
           stall_read_ready[core],
           stall_load_wait[core],
           intake_lost[core]
           ));
    end
    note(
        "perf: intake lost counts the cycles in which the core's journal request waited while the other core's was taken");
    note("perf: VP trigger cycles without a VP, by each condition that held it off");
    note("perf:   context  VPs  deferred  port queue  insert  decode  pending store  error");
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (context_cores(ctx) == '0) begin
        continue;
      end
      note($sformatf(
           "perf:   %7d %4d %9d %11d %7d %7d %14d %6d",
           ctx,
           vp_taken[ctx],
           vp_deferred[ctx],
           vp_block_queue[ctx],
           vp_block_insert[ctx],
           vp_block_decode[ctx],
           vp_block_pending[ctx],
           vp_block_error[ctx]
           ));
    end
  endtask

  // Perf stream on the ideal port, then through the block
  task automatic run_perf();
    real ideal[NumCores];
    real measured[NumCores];
    real loss;
    longint unsigned ideal_cycles[NumCores];
    bit saved_bypass;
    saved_bypass = bypass;
    u_mem.set_write_latency(20);
    u_mem.set_write_outstanding(8);
    u_mem.set_ready_percent(100);

    note("perf: baseline on the ideal data port");
    bypass = 1'b1;
    reset();
    reload_programs();
    boot();
    wait_halt();
    quiesce();
    check_final();
    measure_rates(ideal);

    for (int core = 0; core < NumCores; core++) begin
      ideal_cycles[core] = halt_cycle[program_of(core)] - first_commit_cycle[program_of(core)] + 1;
    end

    note("perf: through the block");
    bypass = 1'b0;
    reset();
    reload_programs();
    clear_perf_counters();
    perf_counting = 1'b1;
    boot();
    wait_halt();
    perf_counting = 1'b0;
    measure_rates(measured);
    report_stalls(ideal_cycles);
    quiesce();
    check_final();

    // Print the counters that explain a loss
    begin
      logic [31:0] stall0;
      logic [31:0] stall1;
      logic [31:0] peak;
      logic [31:0] vps;
      logic [31:0] watermark_vps;
      reg_read(RegCntFullStall0, stall0);
      reg_read(RegCntFullStall1, stall1);
      reg_read(RegPeakOccupancy, peak);
      reg_read(RegCntVp0, vps);
      reg_read(RegCntVp0 + 12'h004, watermark_vps);
      note($sformatf("perf: stall cycles %0d and %0d, peak occupancy %0d", stall0, stall1, peak));
      note($sformatf("perf: VPs by interval %0d, by watermark %0d", vps, watermark_vps));
    end

    for (int core = 0; core < NumCores; core++) begin
      if (core_runs(core) && ideal[core] > 0.0) begin
        string mode_name;
        loss = 1.0 - measured[core] / ideal[core];
        mode_name = (mode == MODE_SPLIT) ? "split" : "lockstep";
        note($sformatf(
             "perf: %s core%0d ideal %.4f, block %.4f, loss %.2f%%",
             mode_name,
             core,
             ideal[core],
             measured[core],
             100.0 * loss
             ));
        if (loss >= PerfLossLimit) begin
          error($sformatf("commit-rate loss %.2f%% is not under 2%%", 100.0 * loss));
        end
      end
    end
    bypass = saved_bypass;
  endtask

  // Programs named on the command line
  string plusarg_program[NumCores];

  task automatic reload_programs();
    for (int core = 0; core < NumCores; core++) begin
      program_loaded[core] = 1'b0;
      if (plusarg_program[core].len() > 0) begin
        load_program(core, plusarg_program[core]);
      end
    end
  endtask

  // Watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (test_running && cycle - test_start_cycle > timeout) begin
        $display("[%0d] ERROR: test %s hit the watchdog after %0d cycles", cycle, test_name,
                 timeout);
        tests_failed++;
        $display("%0d passed, %0d failed", tests_passed, tests_failed);
        $finish;
      end
    end
  end

  // Test sequence
  initial begin
    string tests;
    string mode_name;
    string names[$];
    int unsigned value;
    int unsigned model_errors;
    int unsigned core_errors;
    int unsigned memory_errors;

    // Settings
    if (!$value$plusargs("test=%s", tests)) tests = "program";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "lockstep";
    if (!$value$plusargs("interval=%d", interval)) interval = 256;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    bypass = $test$plusargs("bypass");
    mode   = (mode_name == "split") ? MODE_SPLIT : MODE_LOCKSTEP;
    if (mode_name != "split" && mode_name != "lockstep") begin
      $display("ERROR: unknown mode %s", mode_name);
    end
    if (!$value$plusargs("prog0=%s", plusarg_program[0])) plusarg_program[0] = "";
    if (!$value$plusargs("prog1=%s", plusarg_program[1])) plusarg_program[1] = "";
    u_mem.set_seed(seed);
    if ($value$plusargs("read_latency_min=%d", value)) u_mem.read_latency_min = value;
    if ($value$plusargs("read_latency_max=%d", value)) u_mem.read_latency_max = value;
    if ($value$plusargs("write_latency=%d", value)) u_mem.set_write_latency(value);
    if ($value$plusargs("write_outstanding=%d", value)) u_mem.set_write_outstanding(value);
    if ($value$plusargs("ready_percent=%d", value)) u_mem.set_ready_percent(value);

    // Split the test list at commas
    names.delete();
    begin
      string current;
      current = "";
      for (int index = 0; index < tests.len(); index++) begin
        if (tests[index] == ",") begin
          if (current.len() > 0) names.push_back(current);
          current = "";
        end else begin
          current = {current, string'(tests[index])};
        end
      end
      if (current.len() > 0) names.push_back(current);
    end

    tests_passed = 0;
    tests_failed = 0;
    foreach (names[index]) begin
      test_name = names[index];
      test_errors = 0;
      model_errors = u_model.error_count();
      core_errors = u_core0.protocol_errors + u_core1.protocol_errors + u_core0.load_errors +
          u_core1.load_errors;
      memory_errors = u_mem.protocol_errors + u_mem.assertion_failures;
      test_start_cycle = cycle;
      test_running = 1'b1;
      $display("[%0d] test %s, seed %0d", cycle, test_name, seed);

      reset();
      u_mem.clear_counters();
      u_periph.clear_counters();
      reload_programs();

`ifndef SRR_GATE_LEVEL
      case (test_name)
        "program": run_program();
        "perf": run_perf();
        default: begin
          if (u_directed.has_test(test_name)) begin
            u_directed.run(test_name);
          end else begin
            u_tests.run(test_name);
          end
        end
      endcase
`else
      // Run programs only on a netlist
      if (test_name == "program") begin
        run_program();
      end else begin
        error($sformatf("test %s is not in the gate-level build", test_name));
      end
`endif

      // Count what the models saw during the test
      if (u_model.error_count() != model_errors) begin
        error($sformatf("reference model counted %0d errors", u_model.error_count() - model_errors
              ));
      end
      if (u_core0.protocol_errors + u_core1.protocol_errors + u_core0.load_errors +
          u_core1.load_errors != core_errors) begin
        error("core models saw protocol errors");
      end
      if (u_mem.protocol_errors + u_mem.assertion_failures != memory_errors) begin
        error("memory model saw protocol errors");
      end

      test_running = 1'b0;
`ifndef SRR_GATE_LEVEL
      u_recovery.report();
`endif
      if (test_errors == 0) begin
        tests_passed++;
        $display("[%0d] PASS %s", cycle, test_name);
      end else begin
        tests_failed++;
        $display("[%0d] FAIL %s, %0d errors", cycle, test_name, test_errors);
      end
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
