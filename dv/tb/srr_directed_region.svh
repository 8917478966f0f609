// Device regions changed in the configuration window, requests to contexts that do not run, and
// the cycle from which self-test results hold

localparam logic [31:0] RegionRelease = 32'h9000_2000;
localparam int unsigned RegionSplitBit = 16;
localparam int unsigned RegionStopBit = 17;
localparam int unsigned RegionPhases = 9;
localparam int unsigned RegionRoundLimit = 40000;
localparam int unsigned RegionInjectLimit = 40000;
localparam int unsigned RegionSettleCycles = 100;
localparam int unsigned RegionReplayLatency = 30;
localparam logic [31:0] RegionPageSize = 32'h0000_1000;

// Instructions from a restart to the first access to a page of the round (t_region: the release
// loop, the page choice and mhartid in split mode)
localparam int unsigned RegionFirstAccessLimit = 32;

// Phases: lockstep or split, and whether the high page of each core is the device region. Every
// change between two phases flips the region, so the eight windows cover both region flips with
// each mode change and with none.
localparam bit [RegionPhases-1:0] RegionPhaseSplit = 9'b001101100;
localparam bit [RegionPhases-1:0] RegionPhaseHigh = 9'b010101010;

// Rollback steps of region_replay
localparam int RegionStepReadOutstanding = 0;
localparam int RegionStepReadAnswered = 1;
localparam int RegionStepStoreAccepted = 2;
localparam int RegionStepLoadCommitted = 3;

// Memory-port accesses per word and cache attribute, commits and the first page access of each
// core after its restart, sampled at the rising edge
bit region_armed;
int unsigned region_device_reads[logic [31:0]];
int unsigned region_device_writes[logic [31:0]];
int unsigned region_normal_reads[logic [31:0]];
int unsigned region_normal_writes[logic [31:0]];
longint unsigned region_commits[NumCores];
longint unsigned region_restart_commits[NumCores];
longint unsigned region_first_access[NumCores];
bit region_restarted[NumCores];

initial begin
  region_armed = 1'b0;
end

function automatic logic [31:0] region_low_page(input int core);
  return (core == 0) ? 32'h4000_0000 : 32'h801F_E000;
endfunction

function automatic logic [31:0] region_high_page(input int core);
  return region_low_page(core) + RegionPageSize;
endfunction

function automatic logic [31:0] region_results(input int core);
  return (core == 0) ? 32'h800F_0000 : 32'h801F_0000;
endfunction

function automatic bit region_on_page(input logic [31:0] addr);
  logic [31:0] page;
  page = addr & ~(RegionPageSize - 1);
  for (int core = 0; core < NumCores; core++) begin
    if (page == region_low_page(core) || page == region_high_page(core)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic int unsigned region_count(ref int unsigned counts[logic [31:0]],
                                             input logic [31:0] word);
  return counts.exists(word) ? counts[word] : 0;
endfunction

function automatic void region_bump(ref int unsigned counts[logic [31:0]], input logic [31:0] word);
  counts[word] = region_count(counts, word) + 1;
endfunction

function automatic int unsigned region_total(ref int unsigned counts[logic [31:0]]);
  int unsigned total;
  total = 0;
  foreach (counts[word]) begin
    total += counts[word];
  end
  return total;
endfunction

function automatic void region_clear();
  region_device_reads.delete();
  region_device_writes.delete();
  region_normal_reads.delete();
  region_normal_writes.delete();
  for (int core = 0; core < NumCores; core++) begin
    region_commits[core] = 0;
    region_restart_commits[core] = 0;
    region_first_access[core] = 0;
    region_restarted[core] = 1'b0;
  end
endfunction

always @(posedge srr_tb_top.clk) begin
  if (srr_tb_top.rst_n && region_armed) begin
    srr_axi_req_t mem_req;
    srr_axi_rsp_t mem_rsp;
    mem_req = srr_tb_top.mem_axi_req;
    mem_rsp = srr_tb_top.mem_axi_rsp;

    // Memory reads and write beats by cache attribute
    if (mem_req.ar_valid && mem_rsp.ar_ready) begin
      if (mem_req.ar.cache == AxiCacheDevice) begin
        region_bump(region_device_reads, {mem_req.ar.addr[31:2], 2'b00});
      end else begin
        region_bump(region_normal_reads, {mem_req.ar.addr[31:2], 2'b00});
      end
    end
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      for (int beat = 0; beat <= int'(mem_req.aw.len); beat++) begin
        logic [31:0] word;
        word = {mem_req.aw.addr[31:2], 2'b00} + 32'(4 * beat);
        if (mem_req.aw.cache == AxiCacheDevice) begin
          region_bump(region_device_writes, word);
        end else begin
          region_bump(region_normal_writes, word);
        end
      end
    end

    // Commits, and the first page request presented after each restart
    for (int core = 0; core < NumCores; core++) begin
      srr_axi_req_t request;
      request = srr_tb_top.dut_core_axi_req[core];
      if (srr_tb_top.dut_core_commit[core].valid) begin
        region_commits[core]++;
      end
      if (srr_tb_top.dut_core_restore[core].restart) begin
        region_restarted[core] = 1'b1;
        region_restart_commits[core] = region_commits[core];
        region_first_access[core] = 0;
      end
      if (region_restarted[core] && region_first_access[core] == 0 &&
          ((request.ar_valid && region_on_page(
              request.ar.addr
          )) || (request.aw_valid && region_on_page(
              request.aw.addr
          )))) begin
        region_first_access[core] = region_commits[core] - region_restart_commits[core] + 1;
      end
    end
  end
end

// Region registers of a phase: the regions being turned off first, and last the size that turns
// on the region of core 0, right before the CTRL or RESUME write that follows. Region 1 spans two
// pages that end at core 1's low page, region 3 three pages from core 1's high page.
function automatic void region_writes(input bit high, output logic [11:0] addr[],
                                      output logic [31:0] data[]);
  logic [31:0] bases[4];
  int unsigned sizes[4];
  int order[4];
  bases[0] = region_low_page(0);
  bases[1] = region_low_page(1) - RegionPageSize;
  bases[2] = region_high_page(0);
  bases[3] = region_high_page(1);
  if (high) begin
    sizes = '{0, 0, 1, 3};
    order = '{1, 0, 3, 2};
  end else begin
    sizes = '{1, 2, 0, 0};
    order = '{3, 2, 1, 0};
  end
  addr = new[8];
  data = new[8];
  foreach (order[index]) begin
    int region;
    region = order[index];
    addr[2*index] = 12'(RegRegionBase0 + RegRegionStride * region);
    data[2*index] = bases[region];
    addr[2*index+1] = 12'(RegRegionSize0 + RegRegionStride * region);
    data[2*index+1] = 32'(sizes[region]);
  end
endfunction

function automatic string region_phase_name(input int phase);
  string mode;
  string page;
  mode = "lockstep";
  page = "low";
  if (RegionPhaseSplit[phase]) begin
    mode = "split";
  end
  if (RegionPhaseHigh[phase]) begin
    page = "high";
  end
  return $sformatf("phase %0d (%s, %s page device)", phase, mode, page);
endfunction

// Rounds released so far, the mode and, for the last round, the stop bit
function automatic logic [31:0] region_release_word(input int unsigned rounds, input bit split,
                                                    input bit stop);
  return 32'(rounds) | (32'(split) << RegionSplitBit) | (32'(stop) << RegionStopBit);
endfunction

// Wait until every core of the mode has ended round `phase` and is back in the release loop
task automatic region_wait_round(input string what, input int phase);
  int unsigned waited;
  bit done;
  done   = 1'b0;
  waited = 0;
  while (!done && waited < RegionRoundLimit && !srr_tb_top.reset_request) begin
    @(negedge srr_tb_top.clk);
    waited++;
    done = srr_tb_top.u_core0.get_register(9) > 32'(phase) &&
        (!RegionPhaseSplit[phase] || srr_tb_top.u_core1.get_register(9) > 32'(phase));
  end
  srr_tb_top.u_tests.check(done, $sformatf("%s: round %0d not ended", what, phase));
  srr_tb_top.wait_cycles(RegionSettleCycles);
endtask

// Raise a parity error of `core` at one step of the first device load or store of its round. Core 0
// takes the four steps in turn over the phases, core 1 always the one after the load's commit.
task automatic region_inject(input string what, input int core, input int phase,
                             output int unsigned injected);
  logic [31:0] device_page;
  logic [31:0] load_word;
  logic [31:0] store_word;
  longint unsigned flag_cycle;
  int unsigned waited;
  bit read_issued;
  bit load_presented;
  int step;
  step = (core == 1) ? RegionStepLoadCommitted : phase % 4;
  device_page = RegionPhaseHigh[phase] ? region_high_page(core) : region_low_page(core);
  load_word = device_page + 8;
  store_word = device_page + 12;
  injected = 0;
  read_issued = 1'b0;
  load_presented = 1'b0;
  waited = 0;
  while (waited < RegionInjectLimit && !srr_tb_top.reset_request) begin
    srr_axi_req_t mem_req;
    srr_axi_rsp_t mem_rsp;
    srr_axi_req_t request;
    srr_axi_rsp_t response;
    @(negedge srr_tb_top.clk);
    #1ns;
    waited++;
    mem_req  = srr_tb_top.mem_axi_req;
    mem_rsp  = srr_tb_top.mem_axi_rsp;
    request  = srr_tb_top.dut_core_axi_req[core];
    response = srr_tb_top.dut_core_axi_rsp[core];
    case (step)
      RegionStepReadOutstanding, RegionStepReadAnswered: begin
        if (read_issued && step == RegionStepReadAnswered && mem_rsp.r_valid && mem_req.r_ready &&
            mem_rsp.r.id == AxiIdWidth'(core + 1)) begin
          @(negedge srr_tb_top.clk);
          parity_now(core, flag_cycle);
          injected = 1;
        end
        if (mem_req.ar_valid && mem_rsp.ar_ready && mem_req.ar.addr == load_word) begin
          read_issued = 1'b1;
          if (step == RegionStepReadOutstanding) begin
            @(negedge srr_tb_top.clk);
            parity_now(core, flag_cycle);
            injected = 1;
          end
        end
      end
      RegionStepStoreAccepted: begin
        if (request.aw_valid && response.aw_ready && request.aw.addr == store_word) begin
          @(negedge srr_tb_top.clk);
          parity_now(core, flag_cycle);
          injected = 1;
        end
      end
      default: begin
        if (load_presented && srr_tb_top.dut_core_commit[core].valid &&
            srr_tb_top.dut_core_commit[core].insn[6:0] == LoadOpcode) begin
          parity_now(core, flag_cycle);
          injected = 1;
        end
        if (request.ar_valid && request.ar.addr == load_word) begin
          load_presented = 1'b1;
        end
      end
    endcase
    if (injected != 0) begin
      srr_tb_top.u_tests.note($sformatf(
                              "%s: core%0d parity error at step %0d of the device access to %08x, flag in cycle %0d",
                              what,
                              core,
                              step,
                              (step == RegionStepStoreAccepted) ? store_word : load_word,
                              flag_cycle
                              ));
      return;
    end
  end
  srr_tb_top.error(
      $sformatf(
      "%s: case not reached, core%0d never came to step %0d of its device access", what, core, step
      ));
endtask

// Accesses of one phase at the memory port, its first page access and, when asked, the commit
// counters against the records seen. After a rollback the normal load back may run again once its
// word has drained, so `exact` holds it to no memory read only in a run without rollbacks.
task automatic region_check_phase(input string what, input int phase, input bit exact,
                                  input bit check_commits);
  int cores;
  int unsigned device_reads;
  int unsigned device_writes;
  cores = RegionPhaseSplit[phase] ? NumCores : 1;
  for (int core = 0; core < cores; core++) begin
    logic [31:0] device_page;
    logic [31:0] normal_page;
    device_page = RegionPhaseHigh[phase] ? region_high_page(core) : region_low_page(core);
    normal_page = RegionPhaseHigh[phase] ? region_low_page(core) : region_high_page(core);

    // The device region's load, store and load back reach memory exactly once as device accesses
    srr_tb_top.u_tests.check(region_count(region_device_reads, device_page + 8
                             ) == 1 && region_count(region_device_writes, device_page + 12
                             ) == 1 && region_count(region_device_reads, device_page + 12) == 1,
                             $sformatf(
                             "%s, core%0d: device page %08x read %0d and %0d times, written %0d times, expected once each",
                             what,
                             core,
                             device_page,
                             region_count(
                                 region_device_reads, device_page + 8
                             ),
                             region_count(
                                 region_device_reads, device_page + 12
                             ),
                             region_count(
                                 region_device_writes, device_page + 12
                             )
                             ));

    // The page next to it is normal memory: its store drains, and its load back is forwarded
    srr_tb_top.u_tests.check(region_count(region_normal_reads, normal_page + 8
                             ) == 1 && region_count(region_normal_writes, normal_page + 12
                             ) == 1 && region_count(region_normal_reads, normal_page + 12
                             ) <= (exact ? 0 : 1), $sformatf(
                             "%s, core%0d: normal page %08x read %0d times, written %0d times, its stored word read %0d times from memory",
                             what,
                             core,
                             normal_page,
                             region_count(
                                 region_normal_reads, normal_page + 8
                             ),
                             region_count(
                                 region_normal_writes, normal_page + 12
                             ),
                             region_count(
                                 region_normal_reads, normal_page + 12
                             )
                             ));
    srr_tb_top.u_tests.check(
        region_first_access[core] != 0 &&
            (phase == 0 || region_first_access[core] <= 64'(RegionFirstAccessLimit)),
        $sformatf(
        "%s, core%0d: case not reached, first page access at instruction %0d after the restart",
        what,
        core,
        region_first_access[core]
        ));
    srr_tb_top.u_tests.note($sformatf(
                            "%s, core%0d: device page %08x, first page access at instruction %0d after the restart",
                            what,
                            core,
                            device_page,
                            region_first_access[core]
                            ));
  end

  // No other device access
  device_reads  = region_total(region_device_reads);
  device_writes = region_total(region_device_writes);
  srr_tb_top.u_tests.check(device_reads == 2 * cores && device_writes == cores, $sformatf(
                           "%s: %0d device reads and %0d device writes at memory, expected %0d and %0d",
                           what,
                           device_reads,
                           device_writes,
                           2 * cores,
                           cores
                           ));

  // Aligned commits counted: every record of the context, none of core 1 in lockstep
  if (check_commits) begin
    logic [31:0] counted[NumCores];
    longint unsigned expected[NumCores];
    srr_tb_top.u_tests.read_register(RegCntCommit0, counted[0]);
    srr_tb_top.u_tests.read_register(RegCntCommit1, counted[1]);
    expected[0] = region_commits[0];
    expected[1] = RegionPhaseSplit[phase] ? region_commits[1] : 0;
    srr_tb_top.u_tests.note($sformatf(
                            "%s: CNT_COMMIT0 %0d, CNT_COMMIT1 %0d, records %0d and %0d",
                            what,
                            counted[0],
                            counted[1],
                            region_commits[0],
                            region_commits[1]
                            ));
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      srr_tb_top.u_tests.check(
          64'(counted[ctx]) == expected[ctx] && (ctx == 1 || expected[ctx] != 0), $sformatf(
          "%s: CNT_COMMIT%0d %0d, expected %0d", what, ctx, counted[ctx], expected[ctx]));
    end
  end
endtask

// Values each round left in memory, and the peripheral accesses of core 0's pages
task automatic region_check_results(input string what, input bit exact_scratch);
  int unsigned sequence_reads;
  int unsigned scratch_reads;
  int unsigned scratch_writes;
  int unsigned low_phases;
  int unsigned wrong;
  wrong = 0;
  for (int phase = 0; phase < RegionPhases; phase++) begin
    for (int core = 0; core < NumCores; core++) begin
      logic [31:0] base;
      logic [31:0] value;
      if (core == 1 && !RegionPhaseSplit[phase]) begin
        continue;
      end

      // Core 0 reads SEQUENCE once per round, core 1 a word that is never written
      value = (core == 0) ? 32'(2 * phase + 2) : 32'(phase + 1);
      base  = region_results(core) + 32'(16 * phase);
      if (srr_tb_top.u_mem.read_word(
              base
          ) != value || srr_tb_top.u_mem.read_word(
              base + 4
          ) != value || srr_tb_top.u_mem.read_word(
              base + 8
          ) != value || srr_tb_top.u_mem.read_word(
              base + 12
          ) != 0) begin
        wrong++;
        srr_tb_top.error($sformatf(
                         "%s: round %0d of core%0d left %08x %08x %08x %08x, expected %08x three times and 0",
                         what,
                         phase,
                         core,
                         srr_tb_top.u_mem.read_word(
                             base
                         ),
                         srr_tb_top.u_mem.read_word(
                             base + 4
                         ),
                         srr_tb_top.u_mem.read_word(
                             base + 8
                         ),
                         srr_tb_top.u_mem.read_word(
                             base + 12
                         ),
                         value
                         ));
      end
    end
  end

  // SEQUENCE is read once per round whatever the page is; SCRATCH is written in every round and
  // read only while the peripheral page is a device region
  sequence_reads = 0;
  scratch_reads  = 0;
  scratch_writes = 0;
  for (int index = 0; index < int'(srr_tb_top.u_periph.log_size()); index++) begin
    logic write;
    logic [11:0] offset;
    logic [31:0] data;
    srr_tb_top.u_periph.log_entry(index, write, offset, data);
    if (!write && offset == PeriphSequence) begin
      sequence_reads++;
    end else if (offset == PeriphScratch) begin
      if (write) begin
        scratch_writes++;
      end else begin
        scratch_reads++;
      end
    end
  end
  low_phases = 0;
  for (int phase = 0; phase < RegionPhases; phase++) begin
    if (!RegionPhaseHigh[phase]) begin
      low_phases++;
    end
  end
  srr_tb_top.u_tests.note($sformatf(
                          "%s: %0d rounds checked, %0d wrong; peripheral: %0d SEQUENCE reads, %0d SCRATCH writes, %0d SCRATCH reads, %0d side effects",
                          what,
                          RegionPhases + 4,
                          wrong,
                          sequence_reads,
                          scratch_writes,
                          scratch_reads,
                          srr_tb_top.u_periph.side_effects
                          ));
  srr_tb_top.u_tests.check(
      sequence_reads == RegionPhases && srr_tb_top.u_periph.side_effects == 64'(RegionPhases) &&
          scratch_writes == RegionPhases,
      $sformatf(
      "%s: %0d SEQUENCE reads, %0d side effects and %0d SCRATCH writes, expected %0d each",
      what,
      sequence_reads,
      srr_tb_top.u_periph.side_effects,
      scratch_writes,
      RegionPhases
      ));
  if (exact_scratch) begin
    srr_tb_top.u_tests.check(
        scratch_reads == low_phases, $sformatf(
        "%s: %0d SCRATCH reads at the peripheral, expected %0d", what, scratch_reads, low_phases));
  end
endtask

// t_region through nine phases. Each window writes CTRL and the four regions with RESUME right
// behind, and the restarted program goes to the pages within a few instructions. With `inject`,
// every core of the phase takes a rollback at its first device load or store of the round.
task automatic region_run(input string what, input bit inject);
  logic [11:0] addr[];
  logic [31:0] data[];
  logic [11:0] regions_addr[];
  logic [31:0] regions_data[];
  longint unsigned cycle_mark;
  int unsigned injections;
  logic [31:0] count;
  begin_case(what);
  config_clear(1'b1);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "t_region", "", 256);
  if (inject) begin
    srr_tb_top.u_mem.set_read_latency(RegionReplayLatency, RegionReplayLatency);
  end
  srr_tb_top.u_periph.clear_counters();
  srr_tb_top.u_mem.write_word(RegionRelease, region_release_word(1, RegionPhaseSplit[0], 1'b0));
  region_clear();
  region_armed = 1'b1;

  // Regions of the first phase and START right behind, from the first cycle after reset
  region_writes(RegionPhaseHigh[0], regions_addr, regions_data);
  addr = new[regions_addr.size() + 1];
  data = new[regions_addr.size() + 1];
  addr[0] = RegCtrl;
  data[0] = 32'h0;
  foreach (regions_addr[index]) begin
    addr[index+1] = regions_addr[index];
    data[index+1] = regions_data[index];
  end
  config_start_chain({what, ", ", region_phase_name(0)}, addr, data, cycle_mark);

  injections = 0;
  for (int phase = 0; phase < RegionPhases; phase++) begin
    int unsigned injected[NumCores];
    string step;
    step = {what, ", ", region_phase_name(phase)};
    injected = '{default: 0};
    fork
      begin
        if (inject) begin
          region_inject(step, 0, phase, injected[0]);
        end
      end
      begin
        if (inject && RegionPhaseSplit[phase]) begin
          region_inject(step, 1, phase, injected[1]);
        end
      end
      region_wait_round(step, phase);
    join
    injections += injected[0] + injected[1];
    if (srr_tb_top.reset_request) begin
      srr_tb_top.error({step, ": the block escalated"});
      break;
    end

    // Last phase: let the program end
    if (phase == RegionPhases - 1) begin
      srr_tb_top.u_mem.write_word(RegionRelease, region_release_word(
                                  RegionPhases, RegionPhaseSplit[phase], 1'b1));
      srr_tb_top.wait_halt();
      srr_tb_top.quiesce();
      region_check_phase(step, phase, !inject, 1'b0);
      break;
    end

    // Drain, check the phase, then the next mode and regions with RESUME right behind
    config_drain(step);
    region_check_phase(step, phase, !inject, !inject);
    region_clear();
    srr_tb_top.u_mem.write_word(RegionRelease, region_release_word(
                                phase + 2, RegionPhaseSplit[phase+1], 1'b0));
    region_writes(RegionPhaseHigh[phase+1], regions_addr, regions_data);
    config_resume_with({what, ", ", region_phase_name(phase + 1)},
                       RegionPhaseSplit[phase+1] ? MODE_SPLIT : MODE_LOCKSTEP, 0, regions_addr,
                       regions_data, cycle_mark);
  end
  region_armed = 1'b0;

  region_check_results(what, !inject);
  srr_tb_top.u_tests.read_register(RollbackParity, count);
  srr_tb_top.u_tests.note(
      $sformatf("%s: %0d parity errors injected, CNT_RB_PARITY %0d", what, injections, count));
  if (inject) begin
    srr_tb_top.u_tests.check(count == injections && injections == RegionPhases + 4, $sformatf(
                             "%s: CNT_RB_PARITY %0d after %0d injections, expected %0d",
                             what,
                             count,
                             injections,
                             RegionPhases + 4
                             ));
  end else begin
    config_check_quiet(what);
  end
  end_case(what, injections);
  config_clear(1'b0);
endtask

task automatic test_region_resume();
  region_run("region_resume: t_region, regions and CTRL.MODE with RESUME back to back", 1'b0);
endtask

task automatic test_region_replay();
  region_run("region_replay: t_region, a rollback at the first device access after each RESUME",
             1'b1);
endtask

// Requests presented on the port of a context that does not run

localparam logic [31:0] IdlePlain = 32'h9000_3000;
localparam int IdleFifoStore = 0;
localparam int IdleSequenceLoad = 1;
localparam int IdlePlainStore = 2;
localparam int IdlePlainLoad = 3;
localparam int unsigned IdleDrainLatency = 150;
localparam int unsigned IdleWaitLimit = 20000;

// First handshakes of each port since the last idle_arm(), sampled at the rising edge
bit idle_watch;
longint unsigned idle_aw_cycle[NumCores];
longint unsigned idle_w_cycle[NumCores];
longint unsigned idle_ar_cycle[NumCores];

initial begin
  idle_watch = 1'b0;
end

function automatic void idle_arm();
  for (int core = 0; core < NumCores; core++) begin
    idle_aw_cycle[core] = 0;
    idle_w_cycle[core]  = 0;
    idle_ar_cycle[core] = 0;
  end
  idle_watch = 1'b1;
endfunction

always @(posedge srr_tb_top.clk) begin
  if (srr_tb_top.rst_n && idle_watch) begin
    for (int core = 0; core < NumCores; core++) begin
      srr_axi_req_t request;
      srr_axi_rsp_t response;
      request  = srr_tb_top.dut_core_axi_req[core];
      response = srr_tb_top.dut_core_axi_rsp[core];
      if (request.aw_valid && response.aw_ready && idle_aw_cycle[core] == 0) begin
        idle_aw_cycle[core] = srr_tb_top.cycle;
      end
      if (request.w_valid && response.w_ready && idle_w_cycle[core] == 0) begin
        idle_w_cycle[core] = srr_tb_top.cycle;
      end
      if (request.ar_valid && response.ar_ready && idle_ar_cycle[core] == 0) begin
        idle_ar_cycle[core] = srr_tb_top.cycle;
      end
    end
  end
end

function automatic string idle_kind_name(input int kind);
  case (kind)
    IdleFifoStore: return "FIFO store";
    IdleSequenceLoad: return "SEQUENCE load";
    IdlePlainLoad: return "plain load";
    default: return "plain store";
  endcase
endfunction

function automatic bit idle_kind_load(input int kind);
  return kind == IdleSequenceLoad || kind == IdlePlainLoad;
endfunction

// One request on a taken port, presented now (just after a falling edge), and its answer; checks
// that the port took it in the cycle it was presented
task automatic idle_request(input string what, input int core, input int kind);
  longint unsigned presented;
  longint unsigned accepted;
  logic [1:0] resp;
  logic [31:0] data;
  int unsigned beats;
  bit last_error;
  bit done;
  int unsigned restarts_before;
  longint unsigned answered;
  presented = srr_tb_top.cycle;
  restarts_before = restarts[core];
  case (kind)
    IdleFifoStore: begin
      srr_tb_top.u_tests.core_write(core, DeviceBase + 32'(PeriphFifo), 8'd0, 3'd2,
                                    32'h1D1E_0000 + 32'(core), 4'hF, resp, done);
    end
    IdleSequenceLoad: begin
      srr_tb_top.u_tests.core_read(core, DeviceBase + 32'(PeriphSequence), 8'd0, 3'd2, data, resp,
                                   beats, last_error);
      done = beats == 1 && !last_error;
    end
    // First word of the data region of the core's program
    IdlePlainLoad: begin
      srr_tb_top.u_tests.core_read(core, srr_tb_top.golden_start[srr_tb_top.program_of(core)], 8'd0,
                                   3'd2, data, resp, beats, last_error);
      done = beats == 1 && !last_error;
    end
    default: begin
      srr_tb_top.u_tests.core_write(core, IdlePlain + 32'(4 * core), 8'd0, 3'd2,
                                    32'h5A5A_0000 + 32'(core), 4'hF, resp, done);
    end
  endcase
  answered = srr_tb_top.cycle - 1;
  if (idle_kind_load(kind)) begin
    accepted = idle_ar_cycle[core];
  end else begin
    accepted = (idle_aw_cycle[core] > idle_w_cycle[core]) ? idle_aw_cycle[core] : idle_w_cycle[core];
    if (idle_aw_cycle[core] == 0 || idle_w_cycle[core] == 0) begin
      accepted = 0;
    end
  end
  srr_tb_top.u_tests.note($sformatf(
                          "%s: core%0d %s presented in cycle %0d, accepted in cycle %0d, answered in cycle %0d%s",
                          what,
                          core,
                          idle_kind_name(
                              kind
                          ),
                          presented,
                          accepted,
                          answered,
                          (restarts[core] != restarts_before) ? $sformatf(
                              ", core restarted in cycle %0d", last_restart[core]
                          ) : ""
                          ));

  // As during a rollback, the answer comes no later than the core's restart
  srr_tb_top.u_tests.check(restarts[core] == restarts_before || answered <= last_restart[core],
                           $sformatf(
                           "%s: core%0d %s accepted in cycle %0d and answered in cycle %0d, after the core's restart in cycle %0d",
                           what,
                           core,
                           idle_kind_name(
                               kind
                           ),
                           accepted,
                           answered,
                           last_restart[core]
                           ));
  srr_tb_top.u_tests.check(done, $sformatf(
                           "%s: core%0d %s not answered", what, core, idle_kind_name(kind)));
  srr_tb_top.u_tests.check(accepted == presented, $sformatf(
                           "%s: core%0d %s presented in cycle %0d and accepted in cycle %0d",
                           what,
                           core,
                           idle_kind_name(
                               kind
                           ),
                           presented,
                           accepted
                           ));
endtask

// Requests of the given kinds on the ports in `ports`, all presented in one cycle: now, or with
// `command` nonzero, in the access phase of that COMMAND write
task automatic idle_requests_now(input string what, input logic [NumCores-1:0] ports,
                                 input int kinds[NumCores], input logic [31:0] command);
  longint unsigned access_cycle;
  for (int core = 0; core < NumCores; core++) begin
    if (ports[core]) begin
      srr_tb_top.u_tests.attach_core_port(core);
    end
  end
  @(negedge srr_tb_top.clk);
  idle_arm();
  access_cycle = 0;
  fork
    begin
      if (command != 0) begin
        srr_tb_top.reg_write(RegCommand, command);
      end
    end
    begin
      if (command != 0) begin
        int unsigned waited;
        waited = 0;
        forever begin
          @(negedge srr_tb_top.clk);
          #1ns;
          waited++;
          if ((srr_tb_top.apb_req.psel && srr_tb_top.apb_req.penable &&
               srr_tb_top.apb_req.pwrite && srr_tb_top.apb_req.paddr == RegCommand) ||
              waited > IdleWaitLimit) begin
            break;
          end
        end
        access_cycle = srr_tb_top.cycle;
      end
      fork
        begin
          if (ports[0]) begin
            idle_request(what, 0, kinds[0]);
          end
        end
        begin
          if (ports[1]) begin
            idle_request(what, 1, kinds[1]);
          end
        end
      join
    end
  join
  idle_watch = 1'b0;
  for (int core = 0; core < NumCores; core++) begin
    if (ports[core]) begin
      srr_tb_top.u_tests.detach_core_port(core);
    end
  end
  if (command != 0) begin
    int index;
    index = config_last_write(RegCommand);
    srr_tb_top.u_tests.check(
        index >= 0 && config_accesses[index].access == access_cycle &&
            config_accesses[index].data == command && !config_accesses[index].slverr,
        $sformatf(
        "%s: case not reached, the requests were not presented in the access phase of the COMMAND write",
        what
        ));
  end
endtask

// The cores of every context of the mode are halted with `abort` high and owe nothing
function automatic bit idle_drain_wait_reached();
  for (int core = 0; core < NumCores; core++) begin
    if (!srr_tb_top.dut_core_restore[core].abort || !srr_tb_top.dut_core_halted[core] ||
        owed_core_writes(
            core
        ) != 0 || owed_core_reads(
            core
        ) != 0) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Requests while a context is halted before START, waits for its drain, is drained or is
// escalated, and in the access phase of START and RESUME. None may reach the journal, memory or
// the peripheral. In lockstep only core 1 presents at START and RESUME, because a request of core
// 0 is compared with core 1's two cycles later, when the context already restores.
task automatic test_idle_requests();
  for (int mode = 0; mode < 2; mode++) begin
    logic [NumCores-1:0] boundary_ports;
    logic [31:0] status;
    logic [31:0] total;
    int kinds[NumCores];
    int unsigned waited;
    bit escalated;
    string what;
    what = $sformatf("idle_requests: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
    begin_case(what);
    config_clear(1'b1);
    boundary_ports = (srr_mode_e'(mode) == MODE_SPLIT) ? 2'b11 : 2'b10;
    srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_fill", "t_fill", 256);
    srr_tb_top.u_periph.clear_counters();
    srr_tb_top.configure();
    if (srr_mode_e'(mode) == MODE_LOCKSTEP) begin
      srr_tb_top.u_core1.load_hex(srr_tb_top.program_file[0]);
    end

    // Halted after reset, in the access phase of START
    kinds = '{IdleFifoStore, IdleSequenceLoad};
    if (srr_mode_e'(mode) == MODE_LOCKSTEP) begin
      kinds[1] = IdleFifoStore;
    end
    idle_requests_now({what, ", START"}, boundary_ports, kinds, CommandStart);

    // Waiting for the drain, with slow memory writes behind a full journal
    srr_tb_top.u_mem.set_write_latency(IdleDrainLatency);
    srr_tb_top.wait_cycles(1500);
    srr_tb_top.reg_write(RegCommand, CommandDrain);
    waited = 0;
    while (!idle_drain_wait_reached() && waited < IdleWaitLimit) begin
      @(negedge srr_tb_top.clk);
      waited++;
    end
    srr_tb_top.u_tests.check(idle_drain_wait_reached(), {
                             what, ": case not reached, the cores never waited for the drain"});
    kinds = '{IdlePlainStore, IdleSequenceLoad};
    idle_requests_now({what, ", drain wait"}, 2'b11, kinds, 32'h0);
    srr_tb_top.u_tests.read_register(RegStatus, status);
    srr_tb_top.u_tests.check(
        (status & StatusDrained) == 0 && status_context_state(status, 0) == 3'(CTX_DRAINING),
        $sformatf(
        "%s: case not reached, STATUS %08x after the answers of the drain wait", what, status));

    // Drained, then in the access phase of RESUME
    srr_tb_top.u_tests.wait_status(StatusDrained, StatusDrained, {what, ": drain"});
    kinds = '{IdleSequenceLoad, IdlePlainStore};
    idle_requests_now({what, ", drained"}, 2'b11, kinds, 32'h0);
    srr_tb_top.u_tests.expect_register(RegStatus, StatusDrained, StatusDrained, {
                                       what, ": still drained"});
    srr_tb_top.u_tests.expect_register(RegOccupancy, 32'h0, 32'hFFFF_FFFF, {
                                       what, ": journal empty when drained"});
    srr_tb_top.u_mem.set_write_latency(20);
    kinds = '{IdlePlainStore, IdleFifoStore};
    idle_requests_now({what, ", RESUME"}, boundary_ports, kinds, CommandResume);
    srr_tb_top.u_tests.finish_program();
    rollbacks(total);
    srr_tb_top.u_tests.check(total == 0, $sformatf("%s: %0d rollbacks", what, total));

    // Escalated: a parity error with RETRY_LIMIT 0 while the cores spin at halt
    srr_tb_top.reg_write(RegRetryLimit, 32'h0);
    @(negedge srr_tb_top.clk);
    begin
      longint unsigned flag_cycle;
      parity_now(0, flag_cycle);
    end
    wait_escalation(200, escalated);
    srr_tb_top.u_tests.check(escalated, {what, ": case not reached, no escalation"});
    srr_tb_top.wait_cycles(20);
    kinds = '{IdleFifoStore, IdlePlainStore};
    idle_requests_now({what, ", escalated"}, 2'b11, kinds, 32'h0);
    srr_tb_top.wait_cycles(200);
    begin
      string first;
      int unsigned late;
      late = writes_after(reset_request_flag(), first);
      srr_tb_top.u_tests.check(late == 0, $sformatf(
                               "%s: %0d AWs after the escalation flag, first: %s", what, late, first
                               ));
    end

    // No request reached the journal, memory or the peripheral
    srr_tb_top.u_tests.note($sformatf(
                            "%s: peripheral side effects %0d, reads %0d, writes %0d; plain words written %0d and %0d times",
                            what,
                            srr_tb_top.u_periph.side_effects,
                            srr_tb_top.u_periph.reads,
                            srr_tb_top.u_periph.writes,
                            srr_tb_top.u_mem.writes_to(
                                IdlePlain
                            ),
                            srr_tb_top.u_mem.writes_to(
                                IdlePlain + 4
                            )
                            ));
    srr_tb_top.u_tests.check(
        srr_tb_top.u_periph.side_effects == 0 && srr_tb_top.u_periph.reads == 0 &&
            srr_tb_top.u_periph.writes == 0,
        {what, ": a request reached the peripheral"});
    srr_tb_top.u_tests.check(srr_tb_top.u_mem.writes_to(IdlePlain
                             ) == 0 && srr_tb_top.u_mem.writes_to(IdlePlain + 4) == 0, {
                             what, ": a plain store reached memory"});
    end_case(what, 0);
    srr_tb_top.reset();
  end
  config_clear(1'b0);
endtask

// A SEQUENCE load presented in the access phase of RESUME, on both ports in split mode and on core
// 1's in lockstep: accepted at once, answered before the core restarts, and no device read
task automatic test_resume_load();
  for (int mode = 0; mode < 2; mode++) begin
    logic [NumCores-1:0] ports;
    logic [31:0] total;
    int kinds[NumCores];
    string what;
    what = $sformatf("resume_load: %s mode", srr_tb_top.u_tests.mode_name(srr_mode_e'(mode)));
    begin_case(what);
    config_clear(1'b1);
    ports = (srr_mode_e'(mode) == MODE_SPLIT) ? 2'b11 : 2'b10;
    srr_tb_top.u_tests.prepare(srr_mode_e'(mode), "t_fill", "t_fill", 256);
    srr_tb_top.u_periph.clear_counters();
    srr_tb_top.boot();
    srr_tb_top.wait_cycles(1500);
    config_drain(what);
    kinds = '{IdleSequenceLoad, IdleSequenceLoad};
    idle_requests_now({what, ", RESUME"}, ports, kinds, CommandResume);
    srr_tb_top.u_tests.finish_program();
    rollbacks(total);
    srr_tb_top.u_tests.check(total == 0, $sformatf("%s: %0d rollbacks", what, total));
    srr_tb_top.u_tests.check(
        srr_tb_top.u_periph.side_effects == 0 && srr_tb_top.u_periph.reads == 0, {
        what, ": a load reached the peripheral"});
    end_case(what, 0);
  end
  config_clear(1'b0);
endtask

// A plain load of the data region and a SEQUENCE load that core 1 presents in the access phase of
// START in lockstep, one per reset: accepted at once, answered before core 1 restarts, and no
// device read
task automatic test_start_load();
  int loads[2];
  loads = '{IdlePlainLoad, IdleSequenceLoad};
  foreach (loads[index]) begin
    logic [31:0] total;
    int kinds[NumCores];
    string what;
    what = $sformatf("start_load: lockstep mode, %s", idle_kind_name(loads[index]));
    begin_case(what);
    config_clear(1'b1);
    srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "t_fill", "t_fill", 256);
    srr_tb_top.u_periph.clear_counters();
    srr_tb_top.configure();
    srr_tb_top.u_core1.load_hex(srr_tb_top.program_file[0]);

    // Present the load with START
    kinds = '{loads[index], loads[index]};
    idle_requests_now({what, ", START"}, 2'b10, kinds, CommandStart);

    // Run the program to its end
    srr_tb_top.u_tests.finish_program();
    srr_tb_top.u_tests.check(restarts[1] != 0, {
                             what, ": case not reached, core1 was never restarted"});
    rollbacks(total);
    srr_tb_top.u_tests.check(total == 0, $sformatf("%s: %0d rollbacks", what, total));
    srr_tb_top.u_tests.check(
        srr_tb_top.u_periph.side_effects == 0 && srr_tb_top.u_periph.reads == 0, {
        what, ": a load reached the peripheral"});
    end_case(what, 0);
  end
  config_clear(1'b0);
endtask

// Self-test registers read back while the self-test words change, and results read at the earliest
// cycle the register description allows, 4 cycles after the access phase of the last write

localparam int unsigned SelftestRounds = 48;
localparam int unsigned SelftestRequestBits = $bits(srr_axi_req_t) + 2;
localparam int unsigned SelftestRecordBits = 204;
localparam int unsigned SelftestJournalSlots = 6;
localparam int unsigned SelftestCheckpointSlots = 4;
localparam int unsigned SelftestResultDelay = 4;

typedef struct {
  bit          active;
  bit          write;
  logic [11:0] addr;
  logic [31:0] data;
} selftest_transfer_t;

// Expected result registers of the four codes
logic [31:0] selftest_journal;
logic [31:0] selftest_checkpoint;
logic [31:0] selftest_compare;
logic [31:0] selftest_request;

// Transfers driven straight onto the APB port from the next falling edge, with no idle cycle
// unless an entry is inactive. Returns the read data and the access cycle of each transfer.
task automatic selftest_transfers(input string what, input selftest_transfer_t transfers[],
                                  output logic [31:0] rdata[], output longint unsigned access[]);
  srr_apb_req_t request;
  rdata  = new[transfers.size()];
  access = new[transfers.size()];
  @(negedge srr_tb_top.clk);
  srr_tb_top.apb_override_req = '0;
  srr_tb_top.apb_override = 1'b1;
  foreach (transfers[index]) begin
    if (!transfers[index].active) begin
      srr_tb_top.apb_override_req = '0;
      access[index] = 0;
      rdata[index] = '0;
      @(negedge srr_tb_top.clk);
      continue;
    end
    request = '0;
    request.psel = 1'b1;
    request.pwrite = transfers[index].write;
    request.paddr = transfers[index].addr;
    request.pwdata = transfers[index].write ? transfers[index].data : 32'h0;
    request.pstrb = transfers[index].write ? 4'hF : 4'h0;
    srr_tb_top.apb_override_req = request;
    @(negedge srr_tb_top.clk);
    request.penable = 1'b1;
    srr_tb_top.apb_override_req = request;
    #1ns;
    srr_tb_top.u_tests.check(srr_tb_top.apb_rsp.pready && !srr_tb_top.apb_rsp.pslverr, $sformatf(
                             "%s: %s of %03x: PREADY %0d PSLVERR %0d",
                             what,
                             transfers[index].write ? "write" : "read",
                             transfers[index].addr,
                             srr_tb_top.apb_rsp.pready,
                             srr_tb_top.apb_rsp.pslverr
                             ));
    rdata[index]  = srr_tb_top.apb_rsp.prdata;
    access[index] = srr_tb_top.cycle;
    @(negedge srr_tb_top.clk);
  end
  srr_tb_top.apb_override_req = '0;
  srr_tb_top.apb_override = 1'b0;
endtask

function automatic selftest_transfer_t selftest_write(input logic [11:0] addr,
                                                      input logic [31:0] data);
  return '{active: 1'b1, write: 1'b1, addr: addr, data: data};
endfunction

function automatic selftest_transfer_t selftest_read(input logic [11:0] addr);
  return '{active: 1'b1, write: 1'b0, addr: addr, data: 32'h0};
endfunction

function automatic selftest_transfer_t selftest_idle();
  return '{active: 1'b0, write: 1'b0, addr: 12'h0, data: 32'h0};
endfunction

// Every result register and its expected value, in a fixed order
function automatic void selftest_results(output logic [11:0] addr[], output logic [31:0] value[]);
  addr  = new[18];
  value = new[18];
  for (int slot = 0; slot < 8; slot++) begin
    addr[slot] = 12'(RegStJResult0 + 4 * slot);
    value[slot] = (slot < SelftestJournalSlots) ? selftest_journal : 32'h0;
    addr[8+slot] = 12'(RegStCResult0 + 4 * slot);
    value[8+slot] = (slot < SelftestCheckpointSlots) ? selftest_checkpoint : 32'h0;
  end
  addr[16]  = RegStCmpResult;
  value[16] = selftest_compare;
  addr[17]  = RegStReqResult;
  value[17] = selftest_request;
endfunction

// One flip field: a position below `width` and its enable; returns the register bits
function automatic logic [31:0] selftest_flip_field(
    inout logic [31:0] state, input int unsigned width, input int unsigned shift,
    inout logic [74:0] flips);
  int unsigned position;
  position = xorshift32(state) % width;
  flips ^= 75'(1) << position;
  return (32'(position) | 32'h80) << shift;
endfunction

// Writes of one code with random pattern and flips, and the new expected results
function automatic void selftest_pattern(inout logic [31:0] state, input int kind,
                                         output logic [11:0] addr[], output logic [31:0] data[],
                                         output logic [31:0] readback[]);
  logic [74:0] flips;
  logic [31:0] flip;
  int unsigned count;
  flips = '0;
  flip  = '0;
  count = xorshift32(state) % 3;
  case (kind)
    0: begin
      logic [66:0] info;
      addr = new[4];
      data = new[4];
      readback = new[4];
      addr[0] = RegStJPattern0;
      addr[1] = RegStJPattern1;
      addr[2] = RegStJPattern2;
      addr[3] = RegStJFlip;
      for (int index = 0; index < 3; index++) begin
        data[index] = xorshift32(state);
        readback[index] = data[index];
      end
      readback[2] = data[2] & 32'h7;
      for (int field = 0; field < int'(count); field++) begin
        flip |= selftest_flip_field(state, 75, 8 * field, flips);
      end
      data[3] = flip;
      readback[3] = flip;
      info = {data[2][2:0], data[1], data[0]};
      selftest_journal = srr_tb_top.u_tests.st_expect(1'b1, 75'(info), flips);
    end
    1: begin
      addr = new[2];
      data = new[2];
      readback = new[2];
      addr[0] = RegStCPattern;
      addr[1] = RegStCFlip;
      data[0] = xorshift32(state);
      for (int field = 0; field < int'(count); field++) begin
        flip |= selftest_flip_field(state, 39, 8 * field, flips);
      end
      data[1] = flip;
      readback[0] = data[0];
      readback[1] = flip;
      selftest_checkpoint = srr_tb_top.u_tests.st_expect(1'b0, 75'(data[0]), flips);
    end
    default: begin
      int unsigned bits;
      logic [SelftestRecordBits-1:0] leader;
      logic [SelftestRecordBits-1:0] follower;
      bits = (kind == 2) ? SelftestRecordBits : SelftestRequestBits;
      addr = new[2];
      data = new[2];
      readback = new[2];
      addr[0] = (kind == 2) ? RegStCmpPattern : RegStReqPattern;
      addr[1] = (kind == 2) ? RegStCmpFlip : RegStReqFlip;
      data[0] = xorshift32(state);
      leader = '0;
      for (int unsigned index = 0; index < bits; index++) begin
        leader[index] = data[0][index%32];
      end
      follower = leader;
      if (count != 0) begin
        int unsigned position;
        position = xorshift32(state) % bits;
        follower[position] = ~follower[position];
        flip = 32'h100 | 32'(position);
      end
      data[1] = flip;
      readback[0] = data[0];
      readback[1] = flip;
      if (kind == 2) begin
        selftest_compare = 32'((leader[SelftestRecordBits-1] != follower[SelftestRecordBits-1]) ||
                               (leader[SelftestRecordBits-1] && leader != follower));
      end else begin
        selftest_request = 32'(srr_tb_top.u_tests.st_request_differ(
                               leader[SelftestRequestBits-1:0], follower[SelftestRequestBits-1:0]));
      end
    end
  endcase
endfunction

// Run `writes` (idle entries allowed), read back one written register in the next cycle, then
// read result register `first` with its setup phase 4 cycles after the last write's access phase,
// then every readback and every result
task automatic selftest_step(input string what, input selftest_transfer_t writes[],
                             input logic [11:0] readback_addr[], input logic [31:0] readback[],
                             input int unsigned pick, input int unsigned first,
                             output int unsigned failures);
  selftest_transfer_t transfers[];
  logic [31:0] rdata[];
  longint unsigned access[];
  logic [11:0] result_addr[];
  logic [31:0] result_value[];
  int unsigned position;
  int unsigned last_write;
  int unsigned first_result;
  selftest_results(result_addr, result_value);
  transfers = new[writes.size() + 3 + readback.size() + result_addr.size()];
  position  = 0;
  foreach (writes[index]) begin
    transfers[position] = writes[index];
    position++;
  end
  last_write = position - 1;
  transfers[position] = selftest_read(readback_addr[pick]);
  position++;
  transfers[position] = selftest_idle();
  position++;
  first_result = position;
  transfers[position] = selftest_read(result_addr[first]);
  position++;
  foreach (readback_addr[index]) begin
    transfers[position] = selftest_read(readback_addr[index]);
    position++;
  end
  foreach (result_addr[index]) begin
    transfers[position] = selftest_read(result_addr[index]);
    position++;
  end
  selftest_transfers(what, transfers, rdata, access);

  // The first result read was set up exactly 4 cycles after the last write's access phase
  srr_tb_top.u_tests.check(
      access[first_result] - 1 == access[last_write] + 64'(SelftestResultDelay), $sformatf(
      "%s: case not reached, result read set up in cycle %0d, last write in cycle %0d",
      what,
      access[first_result] - 1,
      access[last_write]
      ));
  failures = 0;
  if (rdata[last_write+1] != readback[pick]) begin
    failures++;
    srr_tb_top.error($sformatf(
                     "%s: %03x read back %08x in the cycle after the last write, expected %08x",
                     what,
                     readback_addr[pick],
                     rdata[last_write+1],
                     readback[pick]
                     ));
  end
  if (rdata[first_result] != result_value[first]) begin
    failures++;
    srr_tb_top.error($sformatf(
                     "%s: %03x reads %08x 4 cycles after the last write, expected %08x",
                     what,
                     result_addr[first],
                     rdata[first_result],
                     result_value[first]
                     ));
  end
  position = first_result + 1;
  foreach (readback_addr[index]) begin
    if (rdata[position] != readback[index]) begin
      failures++;
      srr_tb_top.error($sformatf(
                       "%s: %03x read back %08x, expected %08x",
                       what,
                       readback_addr[index],
                       rdata[position],
                       readback[index]
                       ));
    end
    position++;
  end
  foreach (result_addr[index]) begin
    if (rdata[position] != result_value[index]) begin
      failures++;
      srr_tb_top.error($sformatf(
                       "%s: %03x reads %08x, expected %08x",
                       what,
                       result_addr[index],
                       rdata[position],
                       result_value[index]
                       ));
    end
    position++;
  end
endtask

// One CTRL write, its read back in the next cycle and the results from 4 cycles after it
task automatic selftest_ctrl(input string what, input logic [31:0] value, input int unsigned first,
                             output int unsigned failures);
  selftest_transfer_t writes[];
  logic [11:0] readback_addr[];
  logic [31:0] readback[];
  writes = new[1];
  readback_addr = new[1];
  readback = new[1];
  writes[0] = selftest_write(RegCtrl, value);
  readback_addr[0] = RegCtrl;
  readback[0] = value;
  selftest_step(what, writes, readback_addr, readback, 0, first, failures);
endtask

task automatic test_selftest_timing();
  logic [31:0] state;
  int unsigned failures;
  int unsigned total;
  string what;
  what = "selftest_timing: pattern and flip writes back to back, results 4 cycles after";
  begin_case(what);
  srr_tb_top.u_tests.prepare(MODE_LOCKSTEP, "t_spin", "", 256);
  state = srr_tb_top.seed * 32'h2545_F491 + 32'd3;

  // Reset patterns: every word clean and zero, both comparators quiet
  selftest_journal = srr_tb_top.u_tests.st_expect(1'b1, '0, '0);
  selftest_checkpoint = srr_tb_top.u_tests.st_expect(1'b0, '0, '0);
  selftest_compare = 32'h0;
  selftest_request = 32'h0;
  total = 0;

  // SELFTEST on, and every result 4 cycles later
  selftest_ctrl({what, ", SELFTEST on"}, CtrlSelftest, 0, failures);
  total += failures;

  // Random patterns of the four codes in turn
  for (int round = 0; round < int'(SelftestRounds); round++) begin
    logic [11:0] addr[];
    logic [31:0] data[];
    logic [31:0] readback[];
    selftest_transfer_t writes[];
    int kind;
    int unsigned first;
    kind = round % 4;
    selftest_pattern(state, kind, addr, data, readback);
    writes = new[addr.size()];
    foreach (addr[index]) begin
      writes[index] = selftest_write(addr[index], data[index]);
    end

    // The result read first is one of the code just written
    case (kind)
      0: first = (round / 4) % SelftestJournalSlots;
      1: first = 8 + (round / 4) % SelftestCheckpointSlots;
      2: first = 16;
      default: first = 17;
    endcase
    selftest_step($sformatf("%s, round %0d", what, round), writes, addr, readback,
                  (round / 4) % addr.size(), first, failures);
    total += failures;
  end

  // SELFTEST off; once the results are final, a new journal pattern leaves them as they are
  begin
    logic [11:0] addr[];
    logic [31:0] data[];
    logic [31:0] readback[];
    logic [31:0] held;
    logic [31:0] written;
    selftest_transfer_t writes[];
    selftest_ctrl({what, ", SELFTEST off"}, 32'h0, 1, failures);
    total += failures;
    held = selftest_journal;
    selftest_pattern(state, 0, addr, data, readback);
    written = selftest_journal;
    selftest_journal = held;
    writes = new[addr.size()];
    foreach (addr[index]) begin
      writes[index] = selftest_write(addr[index], data[index]);
    end
    selftest_step({what, ", pattern written while SELFTEST is off"}, writes, addr, readback, 3, 2,
                  failures);
    total += failures;

    // SELFTEST on again: the results follow that pattern
    selftest_journal = written;
    selftest_ctrl({what, ", SELFTEST on again"}, CtrlSelftest, 3, failures);
    total += failures;
  end

  // Self-test off, and nothing reached recovery
  srr_tb_top.reg_write(RegCtrl, 32'h0);
  srr_tb_top.reg_write(RegStJFlip, 32'h0);
  srr_tb_top.reg_write(RegStCFlip, 32'h0);
  srr_tb_top.reg_write(RegStCmpFlip, 32'h0);
  srr_tb_top.reg_write(RegStReqFlip, 32'h0);
  srr_tb_top.u_tests.expect_register(RegErrInfo, 32'h0, 32'hFFFF_FFFF, {what, ": no error logged"});
  srr_tb_top.u_tests.expect_register(RegErrCount, 32'h0, 32'hFFFF_FFFF, {what, ": no error counted"
                                     });
  srr_tb_top.u_tests.expect_register(RegIrqStatus, 32'h0, 32'hFFFF_FFFF, {
                                     what, ": no interrupt status"});
  srr_tb_top.u_tests.note(
      $sformatf(
      "%s: %0d patterns and 3 CTRL writes checked, %0d mismatches", what, SelftestRounds, total));
  end_case(what, 0);
endtask
