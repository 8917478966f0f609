// Recovery time from error flag to restart

module srr_recovery_monitor;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;

  localparam int unsigned RecoveryBudget = 48;
  localparam int unsigned FlagSlack = 8;

  typedef struct {
    int unsigned     cycles;
    int              ctx;
    longint unsigned flag;
    longint unsigned restart;
    string           source;
  } recovery_t;

  // Flags seen at the ports: parity inputs and the lockstep commit compare
  longint unsigned latest_flag[NumContexts];
  string flag_source[NumContexts];
  bit episode[NumContexts];
  longint unsigned episode_flag[NumContexts];
  string episode_source[NumContexts];
  srr_commit_t core0_history[StaggerCycles];
  longint unsigned parity_due[NumCores][$];
  recovery_t worst;
  int unsigned recoveries;
  int unsigned over_budget;

  function automatic int context_of(input int core);
    return (srr_tb_top.mode == MODE_SPLIT) ? core : 0;
  endfunction

  function automatic int last_core_of(input int ctx);
    return (srr_tb_top.mode == MODE_SPLIT) ? ctx : NumCores - 1;
  endfunction

  function automatic void raise_flag(input int ctx, input longint unsigned flag,
                                     input string source);
    if (flag >= latest_flag[ctx]) begin
      latest_flag[ctx] = flag;
      flag_source[ctx] = source;
    end
    if (episode[ctx] && flag >= episode_flag[ctx]) begin
      episode_flag[ctx]   = flag;
      episode_source[ctx] = source;
    end
  endfunction

  function automatic void clear();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      latest_flag[ctx] = 0;
      episode[ctx] = 1'b0;
    end
    for (int core = 0; core < NumCores; core++) begin
      parity_due[core].delete();
    end
    worst.cycles = 0;
    worst.ctx = 0;
    worst.flag = 0;
    worst.restart = 0;
    worst.source = "";
    recoveries = 0;
    over_budget = 0;
  endfunction

  always @(posedge srr_tb_top.clk) begin
    longint unsigned now;
    now = srr_tb_top.cycle;
    if (!srr_tb_top.rst_n) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        episode[ctx] = 1'b0;
        latest_flag[ctx] = 0;
      end
      for (int core = 0; core < NumCores; core++) begin
        parity_due[core].delete();
      end
    end else begin
      // Parity input of cycle t is flagged with the record of t on the aligned stream
      for (int core = 0; core < NumCores; core++) begin
        if (srr_tb_top.dut_core_parity_error[core]) begin
          raise_flag(context_of(core),
                     now + ((srr_tb_top.mode == MODE_LOCKSTEP && core == 0) ?
                            64'(StaggerCycles + 1) : 64'd1),
                     "parity input");
        end
      end

      // Lockstep compare: core 1's record of t against core 0's record of t-2, flagged at t+1
      if (srr_tb_top.mode == MODE_LOCKSTEP && !episode[0] &&
          (srr_tb_top.dut_core_commit[1].valid || core0_history[StaggerCycles-1].valid) &&
          srr_tb_top.dut_core_commit[1] != core0_history[StaggerCycles-1]) begin
        raise_flag(0, now + 1, "commit compare");
      end

      // A rollback opens an episode; its flag is the latest one seen, or the discard itself
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (srr_tb_top.discard[ctx] && !episode[ctx]) begin
          episode[ctx] = 1'b1;
          if (latest_flag[ctx] != 0 && latest_flag[ctx] + 64'(FlagSlack) >= now &&
              latest_flag[ctx] <= now) begin
            episode_flag[ctx]   = latest_flag[ctx];
            episode_source[ctx] = flag_source[ctx];
          end else begin
            episode_flag[ctx]   = now;
            episode_source[ctx] = "discard";
          end
        end
      end

      // The restart of the last core of the context ends it
      for (int core = 0; core < NumCores; core++) begin
        int ctx;
        ctx = context_of(core);
        if (srr_tb_top.dut_core_restore[core].restart && episode[ctx] && core == last_core_of(
                ctx
            )) begin
          int unsigned cycles;
          cycles = int'(now - episode_flag[ctx]);
          recoveries++;
          if (cycles > RecoveryBudget) begin
            over_budget++;
          end
          if (cycles > worst.cycles) begin
            worst.cycles  = cycles;
            worst.ctx     = ctx;
            worst.flag    = episode_flag[ctx];
            worst.restart = now;
            worst.source  = episode_source[ctx];
          end
          episode[ctx] = 1'b0;
        end
      end
      if (srr_tb_top.reset_request) begin
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          episode[ctx] = 1'b0;
        end
      end
    end
    for (int stage = StaggerCycles - 1; stage > 0; stage--) begin
      core0_history[stage] = core0_history[stage-1];
    end
    core0_history[0] = srr_tb_top.dut_core_commit[0];
  end

  // One line per test, read by make recovery
  always @(posedge srr_tb_top.test_running) begin
    clear();
  end

  function automatic void report();
    string line;
    line = $sformatf("recovery: test %s seed %0d:", srr_tb_top.test_name, srr_tb_top.seed);
    if (recoveries == 0) begin
      $display("%s no rollback", line);
      return;
    end
    line = {
      line,
      $sformatf(" %0d rollbacks, %0d over %0d cycles,", recoveries, over_budget, RecoveryBudget)
    };
    line = {line, $sformatf(" worst %0d cycles, context %0d,", worst.cycles, worst.ctx)};
    line = {line, $sformatf(" flag at cycle %0d (%s),", worst.flag, worst.source)};
    line = {line, $sformatf(" restart at cycle %0d", worst.restart)};
    $display("%s", line);
  endfunction

  initial begin
    clear();
    for (int stage = 0; stage < StaggerCycles; stage++) begin
      core0_history[stage] = '0;
    end
  end

endmodule
