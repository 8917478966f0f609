// Epoch and drain-order reference model

// Ports and records are sampled whole, and each check reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module srr_ref_model
  import srr_pkg::*;
  import srr_tb_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input srr_axi_req_t [   NumCores-1:0] core_axi_req_i,
    input srr_axi_rsp_t [   NumCores-1:0] core_axi_rsp_i,
    input srr_commit_t  [   NumCores-1:0] core_commit_i,
    input logic         [   NumCores-1:0] core_parity_error_i,
    input logic         [   NumCores-1:0] core_halted_i,
    input srr_restore_t [   NumCores-1:0] core_restore_i,
    input srr_axi_req_t                   mem_axi_req_i,
    input srr_axi_rsp_t                   mem_axi_rsp_i,
    input srr_apb_req_t                   apb_req_i,
    input srr_apb_rsp_t                   apb_rsp_i,
    input logic                           irq_i,
    input logic                           reset_request_i,
    input logic         [NumContexts-1:0] validate_i,
    input logic         [NumContexts-1:0] discard_i
);

  timeunit 1ns; timeprecision 1ps;

  // Limits from the specification
  localparam int unsigned RecoveryBudget = 48;
  localparam int unsigned ResetSyncCycles = 2;
  localparam int unsigned MaxWritesOutstanding = DrainOutstanding;
  localparam int unsigned MaxBurstBeats = DrainBurstMax;
  localparam int unsigned LockstepCore0Bound = 1 + StaggerCycles;

  // A mismatch seen this close before an abort may come from the error that caused it
  localparam int unsigned AbortWindow = 4;
  localparam int unsigned MaxPrinted = 40;
  localparam int unsigned NumLoadClasses = 6;
  localparam int unsigned MaxTrackedWrites = 4 * DrainOutstanding;
  localparam int unsigned MaxDrainViews = 64;

  // Word addresses of the self-test, in plain memory
  localparam srr_word_addr_t SelfTestBase = srr_word_addr_t'(32'h9000_0000 >> 2);
  localparam srr_word_addr_t SelfTestOther = srr_word_addr_t'(32'h9000_0100 >> 2);
  localparam srr_word_addr_t SelfTestThird = srr_word_addr_t'(32'h9000_0200 >> 2);

  // Context states as far as errors see them. Aborting and restoring after a rollback are
  // tracked as recovery episodes on top of RUNNING.
  typedef enum int {
    CONTEXT_HALTED,
    CONTEXT_RESTORING,
    CONTEXT_RUNNING,
    CONTEXT_DRAINING
  } context_state_e;

  typedef enum int {
    ENTRY_OPEN,
    ENTRY_VALIDATED,
    ENTRY_ISSUED
  } entry_state_e;

  // Predicted journal entry of one context
  typedef struct {
    longint unsigned serial;
    int unsigned     position;
    srr_word_addr_t  word_addr;
    srr_strb_t       mask;
    srr_word_t       data;
    bit              device;
    entry_state_e    state;
  } entry_t;

  // Write transaction on the memory port
  typedef struct {
    srr_addr_t                                   addr;
    int unsigned                                 len;
    int unsigned                                 beats;
    int                                          ctx;
    bit                                          device;
    logic [DrainBurstMax-1:0][WordAddrWidth-1:0] words;
    logic [DrainBurstMax-1:0][StrbWidth-1:0]     masks;
  } mem_txn_t;

  // One assignment of the outstanding writes to rings that fits every beat so far. Every write
  // carries ID 0, so when both rings hold the same words more than one assignment can stay open.
  typedef struct {
    int unsigned issued[NumContexts];
    int unsigned freed[NumContexts];
    int          ring[MaxTrackedWrites];
    int unsigned taken[MaxTrackedWrites];
  } drain_view_t;

  // Core-port request halves waiting for each other
  typedef struct {
    logic [AxiIdWidth-1:0] id;
    srr_addr_t             addr;
    logic [7:0]            len;
    logic [2:0]            size;
  } core_ax_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    bit                    check;
    logic [1:0]            resp;
  } expect_b_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned           beats;
    bit                    burst;
    bit                    check;
    srr_word_t             data;
    srr_strb_t             lanes;
    longint unsigned       accept_cycle;
    int                    load_class;
  } expect_r_t;

  // Commit record kept until the VP that closes its epoch
  typedef struct {
    longint unsigned cycle;
    srr_reg_index_t  rd;
    srr_word_t       value;
    srr_addr_t       next_pc;
    bit              system;
  } commit_rec_t;

  typedef struct {
    int              core;
    longint unsigned cycle;
    string           message;
  } deferred_t;

  // Parity input waiting for the cycle in which the block flags it
  typedef struct {
    int              ctx;
    longint unsigned flag_cycle;
  } parity_flag_t;

  // Configuration seen on APB
  srr_mode_e mode;
  srr_region_t region[NumRegions];
  srr_addr_t boot_addr[NumCores];
  int unsigned retry_limit;
  bit boot_pending[NumCores];

  // Journal prediction, shadow memory and bytes written per context
  entry_t journal[NumContexts][$];
  int unsigned tail_position[NumContexts];
  longint unsigned entry_serial;
  logic [7:0] shadow[logic [31:0]];
  bit written_by[NumContexts][logic [31:0]];

  // Memory port, and the ring assignments of its writes still possible
  mem_txn_t txn_q[$];
  srr_axi_w_t mem_w_q[$];
  drain_view_t views[$];
  bit quiet;

  // Core ports
  core_ax_t core_aw_q[NumCores][$];
  srr_axi_w_t core_w_q[NumCores][$];
  expect_b_t expect_b[NumCores][$];
  expect_r_t expect_r[NumCores][$];
  core_ax_t core_ar_burst_q[NumCores][$];

  // Checkpoint prediction
  commit_rec_t pending_commits[NumCores][$];
  srr_word_t checkpoint_file[NumCores][CheckpointWords];
  srr_word_t restore_expect[NumCores][CheckpointWords];
  int unsigned beat_count[NumCores];
  longint unsigned last_beat_cycle[NumCores];
  longint unsigned last_restart_cycle[NumCores];

  // Recovery episodes
  bit episode[NumContexts];
  longint unsigned episode_start[NumContexts];
  longint unsigned episode_rerestore[NumContexts];
  bit predict_escalation[NumContexts];
  string escalation_reason[NumContexts];
  bit halt_seen[NumCores];
  int unsigned rollbacks_in_epoch[NumContexts];
  parity_flag_t parity_flags[$];
  bit flag_predicts_escalation[NumContexts];
  longint unsigned recovery_deadline[NumContexts];
  context_state_e context_state[NumContexts];
  bit drain_requested;
  bit drained_checked;
  bit drain_abort_seen[NumCores];
  bit start_pending;
  bit resume_pending;

  // Run state
  bit active[NumCores];
  bit escalated;
  longint unsigned escalation_cycle;
  longint unsigned stop_cycle[NumCores];
  longint unsigned cycle;
  int unsigned reset_high_count;
  deferred_t deferred_q[$];

  // Previous-cycle values
  srr_axi_rsp_t core0_rsp_history[StaggerCycles];
  bit core0_active_history[StaggerCycles];
  logic core0_halt_history[StaggerCycles];
  srr_restore_t restore_q[NumCores];
  srr_axi_req_t mem_req_q;
  srr_axi_rsp_t mem_rsp_q;
  srr_axi_rsp_t core_rsp_q[NumCores];
  srr_axi_req_t core_req_q[NumCores];
  logic reset_request_q;

  // Counts
  int unsigned errors;
  bit printed_kinds[string];
  longint unsigned stores_seen;
  longint unsigned stores_coalesced;
  longint unsigned stores_dropped;
  longint unsigned beats_checked;
  longint unsigned transactions_checked;
  longint unsigned loads_checked;
  longint unsigned load_bytes_checked;
  longint unsigned load_bytes_unknown;
  longint unsigned loads_unchecked;
  longint unsigned device_loads;
  longint unsigned bursts_checked;
  longint unsigned vps_seen;
  longint unsigned rollbacks_seen;
  longint unsigned escalations_seen;
  longint unsigned escalations_unpredicted;
  longint unsigned restores_checked;
  longint unsigned restarts_checked;
  longint unsigned mirror_checks;
  longint unsigned reset_checks;
  longint unsigned protocol_checks;
  longint unsigned parity_inputs;
  longint unsigned flags_not_running;
  longint unsigned drain_aborts;
  longint unsigned drained_checks;
  longint unsigned slverr_responses;
  int unsigned worst_recovery;
  int unsigned latency_min[NumLoadClasses];
  int unsigned latency_max[NumLoadClasses];
  longint unsigned latency_count[NumLoadClasses];

  // Reporting
  function automatic void fail(input string message);
    errors++;
    if (quiet) begin
      return;
    end
    if (errors <= MaxPrinted) begin
      $display("[%0d] ERROR: srr_ref_model: %s", cycle, message);
    end else if (errors == MaxPrinted + 1) begin
      $display("[%0d] ERROR: srr_ref_model: further errors are counted, not printed", cycle);
    end
  endfunction

  // Print only the first error of a kind that would repeat on every transfer
  function automatic void fail_kind(input string kind, input string message);
    if (printed_kinds.exists(kind)) begin
      errors++;
      return;
    end
    printed_kinds[kind] = 1'b1;
    fail({message, " (reported once, every further case counted)"});
  endfunction

  function automatic int unsigned error_count();
    return errors;
  endfunction

  // Defer a mismatch that an abort in the next few cycles would excuse
  function automatic void fail_unless_aborted(input int core, input string message);
    deferred_t item;
    item.core = core;
    item.cycle = cycle;
    item.message = message;
    deferred_q.push_back(item);
  endfunction

  function automatic string load_class_name(input int index);
    case (index)
      0: return "journal, one entry";
      1: return "journal, two entries in different banks";
      2: return "journal, two entries in one bank";
      3: return "memory only";
      4: return "memory and journal";
      default: return "other";
    endcase
  endfunction

  // Print the counts of every check
  function automatic void report();
    $display("srr_ref_model: %0d errors", errors);
    $display("  stores seen %0d, coalesced %0d, dropped in recovery %0d", stores_seen,
             stores_coalesced, stores_dropped);
    $display("  write beats checked %0d in %0d transactions", beats_checked, transactions_checked);
    $display("  loads checked %0d (%0d bytes), bytes of unknown memory %0d, unchecked %0d",
             loads_checked, load_bytes_checked, load_bytes_unknown, loads_unchecked);
    $display("  device loads %0d, core-port bursts %0d", device_loads, bursts_checked);
    $display("  VPs %0d, rollbacks %0d, escalations %0d (%0d not predicted)", vps_seen,
             rollbacks_seen, escalations_seen, escalations_unpredicted);
    $display("  restores checked %0d, restarts checked %0d, worst recovery %0d cycles",
             restores_checked, restarts_checked, worst_recovery);
    $display("  lockstep mirror checks %0d, reset checks %0d, protocol checks %0d", mirror_checks,
             reset_checks, protocol_checks);
    $display("  parity inputs %0d, flagged while the context did not run %0d", parity_inputs,
             flags_not_running);
    $display("  aborts of a drain wait %0d, reads of STATUS.DRAINED checked %0d", drain_aborts,
             drained_checks);
    $display("  drain error responses %0d", slverr_responses);
    for (int index = 0; index < NumLoadClasses - 1; index++) begin
      if (latency_count[index] != 0) begin
        $display("  load latency, %s: %0d to %0d cycles over %0d loads", load_class_name(index),
                 latency_min[index], latency_max[index], latency_count[index]);
      end
    end
  endfunction

  function automatic void latency_report(input int index, output int unsigned minimum,
                                         output int unsigned maximum,
                                         output longint unsigned count);
    minimum = latency_min[index];
    maximum = latency_max[index];
    count   = latency_count[index];
  endfunction

  // Memory contents that a test wrote behind the block
  function automatic void preset_word(input srr_addr_t addr, input srr_word_t data);
    for (int lane = 0; lane < StrbWidth; lane++) begin
      shadow[{addr[AddrWidth-1:2], 2'(lane)}] = data[8*lane+:8];
    end
  endfunction

  // Every validated store must have drained once the block is idle
  function automatic void check_drained();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (journal[ctx].size() != 0) begin
        fail($sformatf(
             "context %0d still holds %0d predicted entries, the first for word %08x",
             ctx,
             journal[ctx].size(),
             {
               journal[ctx][0].word_addr, 2'b00
             }
             ));
      end
    end
    if (txn_q.size() != 0) begin
      fail($sformatf("%0d write transactions still outstanding", txn_q.size()));
    end
  endfunction

  // Mode helpers
  function automatic int context_of(input int core);
    return (mode == MODE_SPLIT) ? core : 0;
  endfunction

  function automatic bit served(input int core);
    return mode == MODE_SPLIT || core == 0;
  endfunction

  function automatic bit core_in_context(input int core, input int ctx);
    return (mode == MODE_SPLIT) ? (core == ctx) : (ctx == 0);
  endfunction

  function automatic int last_core_of(input int ctx);
    return (mode == MODE_SPLIT) ? ctx : NumCores - 1;
  endfunction

  function automatic bit context_in_mode(input int ctx);
    return mode == MODE_SPLIT || ctx == 0;
  endfunction

  // An error of a context that is halted, waits for its drain or is drained rolls nothing back
  function automatic bit context_runs(input int ctx);
    return episode[ctx] || context_state[ctx] == CONTEXT_RUNNING ||
        context_state[ctx] == CONTEXT_RESTORING;
  endfunction

  // START and RESUME act from the cycle after their APB access
  function automatic void apply_commands();
    if (!start_pending && !resume_pending) begin
      return;
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      context_state[ctx] = context_in_mode(ctx) ? CONTEXT_RESTORING : CONTEXT_HALTED;
      rollbacks_in_epoch[ctx] = 0;
    end
    start_pending  = 1'b0;
    resume_pending = 1'b0;
  endfunction

  // The drain VP is the first VP of the handshake with every core halted and no record of the
  // context left in the stagger line
  function automatic void check_drain_vp(input int ctx);
    if (!drain_requested || context_state[ctx] != CONTEXT_RUNNING || episode[ctx]) begin
      return;
    end
    for (int core = 0; core < NumCores; core++) begin
      bit settled;
      settled = core_halted_i[core] && pending_commits[core].size() == 0;
      if (core_in_context(core, ctx) && !settled) begin
        return;
      end
    end
    context_state[ctx] = CONTEXT_DRAINING;
  endfunction

  function automatic int unsigned ring_size();
    return (mode == MODE_SPLIT) ? JournalEntries / NumContexts : JournalEntries;
  endfunction

  function automatic bit is_device(input srr_addr_t addr);
    logic [PageNumberWidth:0] page;
    page = {1'b0, addr[AddrWidth-1:12]};
    for (int index = 0; index < NumRegions; index++) begin
      if (region[index].size != 0 && page >= {1'b0, region[index].base} &&
          page < {1'b0, region[index].base} + {1'b0, region[index].size}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Non-bufferable everywhere, so that every B comes from the final destination
  function automatic logic [3:0] expected_cache(input srr_addr_t addr);
    return is_device(addr) ? 4'b0000 : 4'b0010;
  endfunction

  function automatic srr_strb_t load_lanes(input srr_addr_t addr, input logic [2:0] size);
    srr_strb_t   lanes;
    int unsigned bytes;
    int unsigned first;
    int unsigned last;
    bytes = 1 << size;
    first = 32'(addr[1:0]);
    last  = ((first / bytes) * bytes) + bytes - 1;
    lanes = '0;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (lane >= first && lane <= last) begin
        lanes[lane] = 1'b1;
      end
    end
    return lanes;
  endfunction

  function automatic srr_word_t lane_mask(input srr_strb_t strb);
    srr_word_t mask;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // Clear everything the block loses at reset
  function automatic void reset_model();
    mode = MODE_LOCKSTEP;
    retry_limit = 3;
    for (int index = 0; index < NumRegions; index++) begin
      region[index] = '0;
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      journal[ctx].delete();
      tail_position[ctx] = 0;
      episode[ctx] = 1'b0;
      predict_escalation[ctx] = 1'b0;
      rollbacks_in_epoch[ctx] = 0;
      flag_predicts_escalation[ctx] = 1'b0;
      recovery_deadline[ctx] = 0;
      context_state[ctx] = CONTEXT_HALTED;
    end
    parity_flags.delete();
    drain_requested = 1'b0;
    drained_checked = 1'b0;
    start_pending   = 1'b0;
    resume_pending  = 1'b0;

    // Writes cut by the reset may or may not have reached memory
    foreach (txn_q[index]) begin
      for (int beat = 0; beat < int'(txn_q[index].beats); beat++) begin
        forget_bytes(txn_q[index].words[beat], txn_q[index].masks[beat]);
      end
    end
    txn_q.delete();
    mem_w_q.delete();
    clear_views();

    for (int core = 0; core < NumCores; core++) begin
      boot_addr[core] = '0;
      boot_pending[core] = 1'b0;
      core_aw_q[core].delete();
      core_w_q[core].delete();
      expect_b[core].delete();
      expect_r[core].delete();
      core_ar_burst_q[core].delete();
      pending_commits[core].delete();
      beat_count[core] = 0;
      active[core] = 1'b0;
      halt_seen[core] = 1'b0;
      drain_abort_seen[core] = 1'b0;
      for (int word = 0; word < CheckpointWords; word++) begin
        checkpoint_file[core][word] = '0;
      end
    end
    escalated = 1'b0;
    deferred_q.delete();
  endfunction

  // One assignment, with nothing issued
  function automatic void clear_views();
    drain_view_t view;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      view.issued[ctx] = 0;
      view.freed[ctx]  = 0;
    end
    for (int index = 0; index < MaxTrackedWrites; index++) begin
      view.ring[index]  = -1;
      view.taken[index] = 0;
    end
    views.delete();
    views.push_back(view);
  endfunction

  function automatic void forget_bytes(input srr_word_addr_t word_addr, input srr_strb_t mask);
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (mask[lane]) begin
        shadow.delete({word_addr, 2'(lane)});
      end
    end
  endfunction

  // STATUS.DRAINED rises only once no core port owes its core a response. The cores are halted
  // then, so the first read that returns it still finds nothing owed.
  function automatic void check_nothing_owed(input string when);
    drained_checks++;
    for (int core = 0; core < NumCores; core++) begin
      if (expect_b[core].size() != 0 || expect_r[core].size() != 0 ||
          core_aw_q[core].size() != 0) begin
        fail($sformatf(
             "%s while core%0d is owed %0d B and %0d R responses",
             when,
             core,
             expect_b[core].size() + core_aw_q[core].size(),
             expect_r[core].size()
             ));
      end
    end
  endfunction

  // APB: follow the configuration that decides the predictions
  function automatic void observe_apb();
    logic [11:0] addr;
    srr_word_t data;
    if (!(apb_req_i.psel && apb_req_i.penable)) begin
      return;
    end
    protocol_checks++;
    if (!apb_rsp_i.pready) begin
      fail($sformatf("PREADY low in the access phase to %03x", apb_req_i.paddr));
      return;
    end
    if (apb_rsp_i.pslverr) begin
      return;
    end
    if (!apb_req_i.pwrite) begin
      if (apb_req_i.paddr == RegStatus && apb_rsp_i.prdata[1] && !drained_checked) begin
        drained_checked = 1'b1;
        check_nothing_owed("STATUS.DRAINED read 1");
      end
      return;
    end
    addr = apb_req_i.paddr;
    data = apb_req_i.pwdata;
    if (addr == RegCtrl) begin
      if (srr_mode_e'(data[0]) != mode) begin
        for (int ctx = 0; ctx < NumContexts; ctx++) begin
          if (journal[ctx].size() != 0) begin
            fail("mode changed while the journal holds entries");
          end
          written_by[ctx].delete();
          tail_position[ctx] = 0;
        end
      end
      mode = srr_mode_e'(data[0]);
    end else if (addr == RegRetryLimit) begin
      retry_limit = 32'(data[RetryWidth-1:0]);
    end else if (addr == RegBootAddr0) begin
      boot_addr[0] = {data[31:2], 2'b00};
    end else if (addr == RegBootAddr1) begin
      boot_addr[1] = {data[31:2], 2'b00};
    end else if (int'(addr) >= int'(RegRegionBase0) &&
                 int'(addr) < int'(RegRegionBase0) + NumRegions * int'(RegRegionStride)) begin
      int index;
      index = (int'(addr) - int'(RegRegionBase0)) / int'(RegRegionStride);
      if (addr[2] == 1'b0) begin
        region[index].base = data[31:12];
      end else begin
        region[index].size = data[PageNumberWidth-1:0];
      end
    end else if (addr == RegCommand) begin
      if (data == CommandStart) begin
        for (int core = 0; core < NumCores; core++) begin
          boot_pending[core] = 1'b1;
        end
        start_pending = 1'b1;
      end else if (data == CommandDrain) begin
        drain_requested = 1'b1;
        drained_checked = 1'b0;
        for (int core = 0; core < NumCores; core++) begin
          drain_abort_seen[core] = 1'b0;
        end
      end else if (data == CommandResume) begin
        for (int core = 0; core < NumCores; core++) begin
          if (core_restore_i[core].abort || !core_restore_i[core].halt) begin
            fail($sformatf(
                 "RESUME written with abort %0d and halt %0d toward core%0d",
                 core_restore_i[core].abort,
                 core_restore_i[core].halt,
                 core
                 ));
          end
          if (!drain_abort_seen[core]) begin
            fail($sformatf("RESUME written, and core%0d saw no abort in its drain wait", core));
          end
        end
        if (mode == MODE_LOCKSTEP) begin
          for (int word = 0; word < CheckpointWords; word++) begin
            checkpoint_file[1][word] = checkpoint_file[0][word];
          end
        end
        drain_requested = 1'b0;
        resume_pending  = 1'b1;
      end
    end
  endfunction

  // VP: open entries become validated, the closing epoch's commits enter the checkpoint
  function automatic void do_validate(input int ctx);
    longint unsigned bound;
    vps_seen++;
    if (episode[ctx]) begin
      fail($sformatf("VP of context %0d during a recovery", ctx));
    end
    foreach (journal[ctx][index]) begin
      if (journal[ctx][index].state == ENTRY_OPEN) begin
        journal[ctx][index].state = ENTRY_VALIDATED;
      end
    end
    for (int core = 0; core < NumCores; core++) begin
      if (!core_in_context(core, ctx)) begin
        continue;
      end
      bound = (mode == MODE_LOCKSTEP && core == 0) ? 64'(LockstepCore0Bound) : 64'd1;
      while (pending_commits[core].size() != 0 &&
             pending_commits[core][0].cycle + bound <= cycle) begin
        commit_rec_t record;
        record = pending_commits[core].pop_front();
        if (record.rd != 0) begin
          checkpoint_file[core][record.rd] = record.value;
        end
        checkpoint_file[core][0] = record.next_pc;
      end
    end
    rollbacks_in_epoch[ctx] = 0;
    flag_predicts_escalation[ctx] = 1'b0;
    check_drain_vp(ctx);
  endfunction

  // A parity input is flagged with the commit record of its cycle, on the aligned stream
  function automatic void flag_parity_errors();
    for (int index = parity_flags.size() - 1; index >= 0; index--) begin
      parity_flag_t item;
      int ctx;
      item = parity_flags[index];
      ctx  = item.ctx;
      if (item.flag_cycle > cycle) begin
        continue;
      end
      parity_flags.delete(index);
      if (item.flag_cycle != cycle || escalated) begin
        continue;
      end

      // Log and count only, with no rollback and no deadline
      if (!context_runs(ctx)) begin
        flags_not_running++;
        continue;
      end
      if (validate_i[ctx]) begin
        fail($sformatf("VP of context %0d in the cycle its parity error is flagged", ctx));
      end
      if (!episode[ctx]) begin
        for (int core = 0; core < NumCores; core++) begin
          if (!core_in_context(core, ctx)) begin
            continue;
          end
          foreach (pending_commits[core][record]) begin
            if (pending_commits[core][record].system) begin
              flag_predicts_escalation[ctx] = 1'b1;
            end
          end
        end
      end
      recovery_deadline[ctx] = cycle + 64'(RecoveryBudget);
    end

    // Every flagged error ends in a restart or an escalation within the budget
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (recovery_deadline[ctx] != 0 && cycle > recovery_deadline[ctx]) begin
        if (!escalated) begin
          fail($sformatf(
               "context %0d not restarted %0d cycles after its last parity error",
               ctx,
               RecoveryBudget
               ));
        end
        recovery_deadline[ctx] = 0;
      end
    end
  endfunction

  // Start of a recovery: predict its outcome
  function automatic void start_episode(input int ctx);
    if (episode[ctx] || escalated) begin
      return;
    end
    episode[ctx] = 1'b1;
    episode_start[ctx] = cycle;
    episode_rerestore[ctx] = 0;
    predict_escalation[ctx] = 1'b0;
    escalation_reason[ctx] = "";
    if (flag_predicts_escalation[ctx]) begin
      predict_escalation[ctx] = 1'b1;
      escalation_reason[ctx]  = "a trap or SYSTEM instruction retired before the parity error";
    end
    if (rollbacks_in_epoch[ctx] >= retry_limit) begin
      predict_escalation[ctx] = 1'b1;
      escalation_reason[ctx]  = $sformatf("retry limit %0d reached", retry_limit);
    end
    for (int core = 0; core < NumCores; core++) begin
      if (!core_in_context(core, ctx)) begin
        continue;
      end
      halt_seen[core] = 1'b0;
      foreach (pending_commits[core][index]) begin
        if (pending_commits[core][index].system) begin
          predict_escalation[ctx] = 1'b1;
          escalation_reason[ctx]  = $sformatf("core%0d retired a trap or SYSTEM instruction", core);
        end
      end
    end
  endfunction

  // Rollback: the open epoch and every commit record after the last VP are gone
  function automatic void do_discard(input int ctx);
    int unsigned dropped;
    rollbacks_seen++;
    if (!context_runs(ctx) && !escalated) begin
      fail($sformatf("rollback of context %0d, which does not run", ctx));
    end
    start_episode(ctx);
    dropped = 0;
    for (int index = journal[ctx].size() - 1; index >= 0; index--) begin
      if (journal[ctx][index].state == ENTRY_OPEN) begin
        journal[ctx].delete(index);
        dropped++;
      end
    end
    tail_position[ctx] = (tail_position[ctx] + ring_size() - (dropped % ring_size())) % ring_size();
    for (int core = 0; core < NumCores; core++) begin
      if (core_in_context(core, ctx)) begin
        stop_core(core);
      end
    end
  endfunction

  function automatic void stop_core(input int core);
    active[core] = 1'b0;
    stop_cycle[core] = cycle;
    pending_commits[core].delete();
  endfunction

  // Escalation: no restart may follow, and no new write may start
  function automatic void do_escalation();
    escalated = 1'b1;
    escalation_cycle = cycle;
    escalations_seen++;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (episode[ctx] && !predict_escalation[ctx]) begin
        escalations_unpredicted++;
      end
      episode[ctx] = 1'b0;
      recovery_deadline[ctx] = 0;
    end
    $display("[%0d] srr_ref_model: escalation seen", cycle);
    for (int core = 0; core < NumCores; core++) begin
      active[core] = 1'b0;
      stop_cycle[core] = cycle;
    end
  endfunction

  // Restore port of one core
  function automatic void observe_restore(input int core);
    srr_restore_t restore;
    int ctx;
    int unsigned index;
    restore = core_restore_i[core];
    ctx = context_of(core);

    // Abort starts a recovery, except in the drain wait, where it only has the cores take their
    // owed responses. The core gets no stop cycle there, so a mismatch seen just before the
    // abort still counts.
    if (restore.abort && !restore_q[core].abort) begin
      if (context_state[ctx] == CONTEXT_DRAINING && !episode[ctx] && !escalated) begin
        drain_aborts++;
        drain_abort_seen[core] = 1'b1;
        active[core] = 1'b0;
      end else begin
        if (!escalated) begin
          start_episode(ctx);
        end
        stop_core(core);
      end
    end

    if (episode[ctx] && core_halted_i[core]) begin
      halt_seen[core] = 1'b1;
    end

    // Restore beats
    if (restore.beat_valid) begin
      protocol_checks++;
      if (!core_halted_i[core]) begin
        fail($sformatf("restore beat to core%0d while it is not halted", core));
      end
      index = beat_count[core];
      if (restore.beat_index_a == 0 && index != 0) begin
        if (episode[ctx]) begin
          episode_rerestore[ctx] = cycle;
        end
        index = 0;
      end
      if (index > 0 && last_beat_cycle[core] + 1 != cycle) begin
        fail($sformatf("restore beats to core%0d are not in consecutive cycles", core));
      end
      if (index == 0) begin
        for (int word = 0; word < CheckpointWords; word++) begin
          if (boot_pending[core]) begin
            restore_expect[core][word] = '0;
          end else begin
            restore_expect[core][word] = checkpoint_file[(mode==MODE_SPLIT)?core : 0][word];
          end
        end
        if (boot_pending[core]) begin
          restore_expect[core][0] = boot_addr[(mode==MODE_SPLIT)?core : 0];
        end
      end
      if (index >= RestoreBeats) begin
        fail($sformatf("more than %0d restore beats to core%0d", RestoreBeats, core));
      end else begin
        if (restore.beat_index_a != 5'(2 * index) || restore.beat_index_b != 5'(2 * index + 1))
            begin
          fail($sformatf(
               "restore beat %0d to core%0d carries indices %0d and %0d",
               index,
               core,
               restore.beat_index_a,
               restore.beat_index_b
               ));
        end else if (restore.beat_value_a !== restore_expect[core][2*index] ||
                     restore.beat_value_b !== restore_expect[core][2*index+1]) begin
          fail($sformatf(
               {
                 "restore beat %0d to core%0d: %s %08x and x%0d %08x, ",
                 "checkpoint holds %08x and %08x"
               },
               index,
               core,
               (index == 0) ? "pc" : $sformatf(
                   "x%0d", 2 * index
               ),
               restore.beat_value_a,
               2 * index + 1,
               restore.beat_value_b,
               restore_expect[core][2*index],
               restore_expect[core][2*index+1]
               ));
        end
      end
      beat_count[core] = index + 1;
      last_beat_cycle[core] = cycle;
    end

    // Restart
    if (restore.restart) begin
      observe_restart(core);
    end
  endfunction

  function automatic void observe_restart(input int core);
    int ctx;
    int unsigned beats;
    srr_addr_t expected_pc;
    longint unsigned recovery;
    longint unsigned limit;
    ctx   = context_of(core);
    beats = beat_count[core];
    restarts_checked++;
    if (restore_q[core].restart) begin
      fail($sformatf("restart to core%0d lasts more than one cycle", core));
    end
    if (!core_halted_i[core]) begin
      fail($sformatf("restart to core%0d while it is not halted", core));
    end
    if (core_restore_i[core].abort || core_restore_i[core].halt) begin
      fail($sformatf("restart to core%0d with abort or halt still high", core));
    end

    // Beats, then restart one cycle later (core 1 in lockstep two cycles later again)
    if (beats == RestoreBeats) begin
      restores_checked++;
      if (last_beat_cycle[core] + 1 +
          ((mode == MODE_LOCKSTEP && core == 1) ? 64'(StaggerCycles) : 64'd0) != cycle) begin
        fail($sformatf(
             "restart to core%0d is %0d cycles after its last beat",
             core,
             cycle - last_beat_cycle[core]
             ));
      end
      expected_pc = restore_expect[core][0];
    end else if (beats == 0) begin
      if (episode[ctx]) begin
        fail($sformatf("core%0d restarted after a rollback with no restore", core));
      end
      if (boot_pending[core]) begin
        fail($sformatf("core%0d restarted at START with no restore", core));
      end
      expected_pc = checkpoint_file[(mode==MODE_SPLIT)?core : 0][0];
    end else begin
      fail($sformatf("core%0d restarted after %0d of %0d beats", core, beats, RestoreBeats));
      expected_pc = restore_expect[core][0];
    end
    if (core_restore_i[core].restart_pc !== expected_pc) begin
      fail($sformatf(
           "core%0d restarts at %08x, the checkpoint PC is %08x",
           core,
           core_restore_i[core].restart_pc,
           expected_pc
           ));
    end
    if (mode == MODE_LOCKSTEP && core == 1 &&
        last_restart_cycle[0] + 64'(StaggerCycles) != cycle) begin
      fail($sformatf(
           "core1 restarts %0d cycles after core0, not %0d",
           cycle - last_restart_cycle[0],
           StaggerCycles
           ));
    end

    // Every request accepted before the rollback has had its response
    if (expect_b[core].size() != 0 || expect_r[core].size() != 0 ||
        core_aw_q[core].size() != 0) begin
      fail($sformatf(
           "core%0d restarts with %0d writes and %0d reads unanswered",
           core,
           expect_b[core].size() + core_aw_q[core].size(),
           expect_r[core].size()
           ));
    end

    // A boot writes its state into the checkpoint
    if (boot_pending[core] && beats == RestoreBeats) begin
      for (int word = 0; word < CheckpointWords; word++) begin
        checkpoint_file[core][word] = restore_expect[core][word];
      end
    end
    boot_pending[core] = 1'b0;

    // The last core of the context ends the recovery
    if (episode[ctx] && core == last_core_of(ctx)) begin
      recovery = cycle - episode_start[ctx];
      limit = episode_start[ctx] + 64'(RecoveryBudget);
      if (episode_rerestore[ctx] != 0 &&
          episode_rerestore[ctx] + 64'(RecoveryBudget) - 1 > limit) begin
        limit = episode_rerestore[ctx] + 64'(RecoveryBudget) - 1;
      end
      if (cycle > limit) begin
        fail($sformatf("context %0d restarted %0d cycles after its recovery began", ctx, recovery));
      end
      if (recovery > 64'(worst_recovery)) begin
        worst_recovery = int'(recovery);
      end
      if (predict_escalation[ctx]) begin
        fail($sformatf(
             "context %0d rolled back and restarted where escalation was due (%s)",
             ctx,
             escalation_reason[ctx]
             ));
      end
      episode[ctx] = 1'b0;
      rollbacks_in_epoch[ctx]++;
      flag_predicts_escalation[ctx] = 1'b0;
    end
    if (core == last_core_of(ctx)) begin
      recovery_deadline[ctx] = 0;
      context_state[ctx] = CONTEXT_RUNNING;
    end
    if (escalated) begin
      fail($sformatf("core%0d restarted after escalation", core));
    end

    beat_count[core] = 0;
    last_restart_cycle[core] = cycle;
    active[core] = !escalated;
  endfunction

  // Commit port: records wait for the VP that closes their epoch
  function automatic void observe_commit(input int core);
    srr_commit_t record;
    commit_rec_t entry;
    int ctx;
    record = core_commit_i[core];
    ctx = context_of(core);
    if (core_parity_error_i[core]) begin
      parity_flag_t item;
      parity_inputs++;
      item.ctx = ctx;
      item.flag_cycle = cycle + ((mode == MODE_LOCKSTEP && core == 0) ? 64'(LockstepCore0Bound) :
                                 64'd1);
      if (!escalated) begin
        parity_flags.push_back(item);
      end
    end
    if (!record.valid) begin
      return;
    end
    entry.cycle = cycle;
    entry.rd = record.rd;
    entry.value = record.rd_value;
    entry.next_pc = record.next_pc;
    entry.system = record.trap || record.insn[6:0] == 7'b1110011;

    // Records up to the abort acknowledge count for the trap and SYSTEM window
    if (episode[ctx] && !halt_seen[core] && entry.system) begin
      predict_escalation[ctx] = 1'b1;
      escalation_reason[ctx]  = $sformatf("core%0d retired a trap or SYSTEM instruction", core);
    end
    if (active[core]) begin
      pending_commits[core].push_back(entry);
    end
  endfunction

  // Store accepted on a core port
  function automatic void accept_store(input int core, input core_ax_t aw, input srr_axi_w_t w);
    expect_b_t expected;
    int ctx;
    int found;
    entry_t entry;
    expected.id = aw.id;
    expected.check = 1'b0;
    expected.resp = AxiRespOkay;
    ctx = context_of(core);

    // Bursts and wide transfers are refused with no side effect
    if (aw.len != 0 || aw.size > 3'd2) begin
      bursts_checked++;
      expected.check = 1'b1;
      expected.resp  = AxiRespSlverr;
      expect_b[core].push_back(expected);
      return;
    end

    if (!served(core) || !active[core] || core_halted_i[core] || escalated) begin
      if (served(core)) begin
        stores_dropped++;
      end
      expect_b[core].push_back(expected);
      return;
    end

    stores_seen++;
    expected.check = 1'b1;
    expect_b[core].push_back(expected);
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (w.strb[lane]) begin
        written_by[ctx][{aw.addr[AddrWidth-1:2], 2'(lane)}] = 1'b1;
      end
    end

    // Coalesce into the open normal entry of the word, else allocate at the tail
    found = -1;
    if (!is_device(aw.addr)) begin
      foreach (journal[ctx][index]) begin
        if (journal[ctx][index].state == ENTRY_OPEN && !journal[ctx][index].device &&
            journal[ctx][index].word_addr == aw.addr[AddrWidth-1:2]) begin
          found = index;
        end
      end
    end
    if (found >= 0) begin
      stores_coalesced++;
      for (int lane = 0; lane < StrbWidth; lane++) begin
        if (w.strb[lane]) begin
          journal[ctx][found].data[8*lane+:8] = w.data[8*lane+:8];
        end
      end
      journal[ctx][found].mask |= w.strb;
      return;
    end
    entry.serial = entry_serial++;
    entry.position = tail_position[ctx];
    entry.word_addr = aw.addr[AddrWidth-1:2];
    entry.mask = w.strb;
    entry.data = w.data & lane_mask(w.strb);
    entry.device = is_device(aw.addr);
    entry.state = ENTRY_OPEN;
    journal[ctx].push_back(entry);
    tail_position[ctx] = (tail_position[ctx] + 1) % ring_size();
  endfunction

  // Newest byte for a load, and the sources it uses
  function automatic void predict_load(
      input int core, input srr_addr_t addr, input srr_strb_t lanes, output bit check,
      output srr_word_t data, output srr_strb_t known, output int load_class);
    int ctx;
    int other;
    int unsigned journal_lanes;
    int unsigned memory_lanes;
    int first_entry;
    int second_entry;
    int unsigned unsure;
    int unsigned unsure_lanes;
    bit found;
    logic [31:0] byte_addr;
    ctx = context_of(core);
    unsure = maybe_freed(ctx);
    other = (ctx == 0) ? 1 : 0;
    data = '0;
    known = '0;
    journal_lanes = 0;
    memory_lanes = 0;
    unsure_lanes = 0;
    first_entry = -1;
    second_entry = -1;
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (!lanes[lane]) begin
        continue;
      end
      byte_addr = {addr[AddrWidth-1:2], 2'(lane)};
      found = 1'b0;
      for (int index = journal[ctx].size() - 1; index >= 0; index--) begin
        if (!journal[ctx][index].device && journal[ctx][index].word_addr == addr[AddrWidth-1:2] &&
            journal[ctx][index].mask[lane]) begin
          found = 1'b1;

          // An entry freed in one ring assignment only may already have left the journal
          if (index < int'(unsure)) begin
            unsure_lanes++;
            break;
          end
          data[8*lane+:8] = journal[ctx][index].data[8*lane+:8];
          known[lane] = 1'b1;
          journal_lanes++;
          if (first_entry < 0 || first_entry == index) begin
            first_entry = index;
          end else if (second_entry < 0) begin
            second_entry = index;
          end
          break;
        end
      end
      if (found) begin
        continue;
      end
      memory_lanes++;
      if (mode == MODE_SPLIT && written_by[other].exists(byte_addr)) begin
        continue;
      end
      if (shadow.exists(byte_addr)) begin
        data[8*lane+:8] = shadow[byte_addr];
        known[lane] = 1'b1;
      end
    end
    check = known != '0;

    // Latency class from the sources
    if (unsure_lanes != 0) begin
      load_class = NumLoadClasses - 1;
    end else if (memory_lanes != 0) begin
      load_class = (journal_lanes != 0) ? 4 : 3;
    end else if (second_entry < 0) begin
      load_class = 0;
    end else if (mode == MODE_SPLIT ||
                 journal[ctx][first_entry].position[0] == journal[ctx][second_entry].position[0])
        begin
      load_class = 2;
    end else begin
      load_class = 1;
    end
  endfunction

  // Load accepted on a core port
  function automatic void accept_load(input int core, input srr_axi_ax_t ar);
    expect_r_t expected;
    bit check;
    srr_word_t data;
    srr_strb_t known;
    int load_class;
    expected.id = ar.id;
    expected.beats = int'(ar.len) + 1;
    expected.burst = ar.len != 0 || ar.size > 3'd2;
    expected.check = 1'b0;
    expected.data = '0;
    expected.lanes = '0;
    expected.accept_cycle = cycle;
    expected.load_class = NumLoadClasses - 1;
    if (expected.burst) begin
      bursts_checked++;
    end else if (served(core) && active[core] && !core_halted_i[core] && !escalated) begin
      if (is_device(ar.addr)) begin
        device_loads++;
      end else begin
        predict_load(core, ar.addr, load_lanes(ar.addr, ar.size), check, data, known, load_class);
        expected.check = check;
        expected.data = data;
        expected.lanes = known;
        expected.load_class = load_class;
        load_bytes_unknown += $countones(load_lanes(ar.addr, ar.size)) - $countones(known);
      end
    end
    expect_r[core].push_back(expected);
  endfunction

  // Core-port traffic of one core
  function automatic void observe_core_port(input int core);
    srr_axi_req_t request;
    srr_axi_rsp_t response;
    core_ax_t aw;
    request  = core_axi_req_i[core];
    response = core_axi_rsp_i[core];

    // A response shown to a core answers its oldest request still owed, accepted before this cycle
    if (response.b_valid) begin
      if (expect_b[core].size() == 0) begin
        fail_kind(
            $sformatf("core%0d B unowed", core), $sformatf(
            "B with ID %0d shown to core%0d, which has no write outstanding", response.b.id, core));
      end else if (response.b.id != expect_b[core][0].id) begin
        fail_kind($sformatf("core%0d B order", core), $sformatf(
                  "B with ID %0d shown to core%0d, whose oldest write outstanding has ID %0d",
                  response.b.id,
                  core,
                  expect_b[core][0].id
                  ));
      end
    end
    if (response.r_valid) begin
      if (expect_r[core].size() == 0) begin
        fail_kind(
            $sformatf("core%0d R unowed", core), $sformatf(
            "R with ID %0d shown to core%0d, which has no read outstanding", response.r.id, core));
      end else if (response.r.id != expect_r[core][0].id) begin
        fail_kind($sformatf("core%0d R order", core), $sformatf(
                  "R with ID %0d shown to core%0d, whose oldest read outstanding has ID %0d",
                  response.r.id,
                  core,
                  expect_r[core][0].id
                  ));
      end
    end

    // Write halves
    if (request.aw_valid && response.aw_ready) begin
      aw.id   = request.aw.id;
      aw.addr = request.aw.addr;
      aw.len  = request.aw.len;
      aw.size = request.aw.size;
      core_aw_q[core].push_back(aw);
    end
    if (request.w_valid && response.w_ready) begin
      core_w_q[core].push_back(request.w);
    end

    // A write is accepted once its address and every beat are in
    while (core_aw_q[core].size() != 0 &&
           core_w_q[core].size() >= int'(core_aw_q[core][0].len) + 1) begin
      srr_axi_w_t first_beat;
      aw = core_aw_q[core].pop_front();
      first_beat = core_w_q[core][0];
      for (int beat = 0; beat <= int'(aw.len); beat++) begin
        srr_axi_w_t w;
        w = core_w_q[core].pop_front();
        if (w.last != (beat == int'(aw.len)) && aw.len != 0) begin
          fail($sformatf("core%0d write burst has WLAST wrong on beat %0d", core, beat));
        end
      end
      accept_store(core, aw, first_beat);
    end

    // Loads, after the writes of the same cycle
    if (request.ar_valid && response.ar_ready) begin
      accept_load(core, request.ar);
    end

    // B responses
    if (response.b_valid && request.b_ready) begin
      if (expect_b[core].size() == 0) begin
        fail($sformatf("B response to core%0d with no write accepted", core));
      end else begin
        expect_b_t expected;
        expected = expect_b[core].pop_front();
        protocol_checks++;
        if (response.b.id != expected.id) begin
          fail($sformatf(
               "B response to core%0d has ID %0d, the write had %0d",
               core,
               response.b.id,
               expected.id
               ));
        end
        if (expected.check && response.b.resp != expected.resp && served(core)) begin
          fail($sformatf(
               "B response to core%0d is %0d, expected %0d", core, response.b.resp, expected.resp));
        end
      end
    end

    // R responses
    if (response.r_valid && request.r_ready) begin
      observe_read_response(core, response.r);
    end
  endfunction

  function automatic void observe_read_response(input int core, input srr_axi_r_t r);
    expect_r_t   expected;
    srr_word_t   mask;
    int unsigned latency;
    if (expect_r[core].size() == 0) begin
      fail($sformatf("R response to core%0d with no read accepted", core));
      return;
    end
    expected = expect_r[core][0];
    protocol_checks++;
    if (r.id != expected.id) begin
      fail($sformatf("R response to core%0d has ID %0d, the read had %0d", core, r.id, expected.id
           ));
    end
    if (expected.beats > 1) begin
      if (r.last) begin
        fail($sformatf("RLAST to core%0d with %0d beats still owed", core, expected.beats - 1));
      end
      expect_r[core][0].beats = expected.beats - 1;
      if (expected.burst && served(core) && r.resp != AxiRespSlverr) begin
        fail($sformatf("read burst to core%0d answered %0d, not SLVERR", core, r.resp));
      end
      return;
    end
    void'(expect_r[core].pop_front());
    if (!r.last) begin
      fail($sformatf("last R beat to core%0d lacks RLAST", core));
    end
    if (expected.burst) begin
      if (served(core) && r.resp != AxiRespSlverr) begin
        fail($sformatf("read burst to core%0d answered %0d, not SLVERR", core, r.resp));
      end
      return;
    end
    if (!expected.check) begin
      if (served(core)) begin
        loads_unchecked++;
      end
      return;
    end
    if (!active[core] || core_halted_i[core]) begin
      loads_unchecked++;
      return;
    end

    // Newest byte per lane
    loads_checked++;
    load_bytes_checked += $countones(expected.lanes);
    mask = lane_mask(expected.lanes);
    if ((r.data & mask) !== (expected.data & mask)) begin
      fail_unless_aborted(core, $sformatf(
                          {
                            "load by core%0d accepted in cycle %0d returned %08x, ",
                            "newest bytes are %08x under lanes %04b"
                          },
                          core,
                          expected.accept_cycle,
                          r.data,
                          expected.data,
                          expected.lanes
                          ));
    end
    latency = int'(cycle - expected.accept_cycle);
    if (latency_count[expected.load_class] == 0 || latency < latency_min[expected.load_class]) begin
      latency_min[expected.load_class] = latency;
    end
    if (latency > latency_max[expected.load_class]) begin
      latency_max[expected.load_class] = latency;
    end
    latency_count[expected.load_class]++;
  endfunction

  // Memory port: address, attributes and outstanding limits
  function automatic void observe_mem_aw(input srr_axi_ax_t aw);
    mem_txn_t txn;
    int slot;
    protocol_checks++;
    if (aw.id != MemWriteId || aw.size != 3'd2 || aw.burst != AxiBurstIncr || aw.lock != 1'b0 ||
        aw.cache != expected_cache(
            aw.addr
        ) || aw.prot != 3'd0 || aw.addr[1:0] != 2'b00) begin
      fail_kind("aw attributes", $sformatf(
                "memory AW %08x has id %0d size %0d burst %0d lock %0d cache %0d prot %0d",
                aw.addr,
                aw.id,
                aw.size,
                aw.burst,
                aw.lock,
                aw.cache,
                aw.prot
                ));
    end
    if (int'(aw.len) + 1 > MaxBurstBeats) begin
      fail($sformatf("memory AW %08x has %0d beats", aw.addr, aw.len + 1));
    end
    if (int'(aw.addr[11:2]) + int'(aw.len) > 1023) begin
      fail($sformatf("memory AW %08x with %0d beats crosses a 4 KiB page", aw.addr, aw.len + 1));
    end
    if (txn_q.size() >= MaxWritesOutstanding) begin
      fail($sformatf("more than %0d writes outstanding on the memory port", MaxWritesOutstanding));
    end
    foreach (txn_q[index]) begin
      if (txn_q[index].device) begin
        fail($sformatf("memory AW %08x issued while a device write is outstanding", aw.addr));
      end
    end
    txn.addr = aw.addr;
    txn.len = 32'(aw.len);
    txn.beats = 0;
    txn.ctx = -1;
    txn.device = is_device(aw.addr);
    txn.words = '0;
    txn.masks = '0;
    if (txn.device) begin
      if (aw.len != 0) begin
        fail($sformatf("device write %08x is a burst", aw.addr));
      end
      if (txn_q.size() != 0) begin
        fail($sformatf("device write %08x issued with %0d writes outstanding", aw.addr, txn_q.size()
             ));
      end
    end

    // The write has no ring yet in any assignment
    slot = txn_q.size();
    if (slot >= MaxTrackedWrites) begin
      fail($sformatf(
           "memory AW %08x: %0d writes outstanding, more than the model tracks", aw.addr, slot + 1
           ));
    end else begin
      foreach (views[index]) begin
        views[index].ring[slot]  = -1;
        views[index].taken[slot] = 0;
      end
    end
    txn_q.push_back(txn);
  endfunction

  function automatic bit beat_matches(input entry_t entry, input srr_word_addr_t word_addr,
                                      input srr_axi_w_t w);
    return entry.word_addr == word_addr && entry.mask == w.strb &&
        (entry.data & lane_mask(w.strb)) == (w.data & lane_mask(w.strb));
  endfunction

  // Whether the next entry a view would issue from a ring is validated and carries the beat
  function automatic bit next_matches(input drain_view_t view, input int ctx,
                                      input srr_word_addr_t word_addr, input srr_axi_w_t w);
    int unsigned index;
    index = view.issued[ctx];
    if (index >= journal[ctx].size()) begin
      return 1'b0;
    end
    return journal[ctx][index].state == ENTRY_VALIDATED && beat_matches(
        journal[ctx][index], word_addr, w
    );
  endfunction

  function automatic bit views_equal(input drain_view_t first, input drain_view_t second);
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (first.issued[ctx] != second.issued[ctx] || first.freed[ctx] != second.freed[ctx]) begin
        return 1'b0;
      end
    end
    for (int slot = 0; slot < txn_q.size() && slot < MaxTrackedWrites; slot++) begin
      if (first.ring[slot] != second.ring[slot] || first.taken[slot] != second.taken[slot]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Keep one copy of each view, then mark the entries that every view has issued
  function automatic void settle_views();
    drain_view_t kept  [$];
    int unsigned least;
    foreach (views[index]) begin
      bit duplicate;
      duplicate = 1'b0;
      foreach (kept[other]) begin
        if (views_equal(views[index], kept[other])) begin
          duplicate = 1'b1;
          break;
        end
      end
      if (!duplicate) begin
        kept.push_back(views[index]);
      end
    end
    views = kept;
    if (views.size() > MaxDrainViews) begin
      fail($sformatf(
           "%0d ring assignments of the memory writes are open, more than the model tracks",
           views.size()
           ));
      views = views[0:MaxDrainViews-1];
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      least = views[0].issued[ctx];
      foreach (views[index]) begin
        if (views[index].issued[ctx] < least) begin
          least = views[index].issued[ctx];
        end
      end
      for (int unsigned index = 0; index < least; index++) begin
        journal[ctx][index].state = ENTRY_ISSUED;
      end
    end
  endfunction

  // Ring of a write when every view agrees on it, else -1
  function automatic int agreed_ring(input int slot);
    int ring;
    ring = views[0].ring[slot];
    foreach (views[index]) begin
      if (views[index].ring[slot] != ring) begin
        return -1;
      end
    end
    return ring;
  endfunction

  // Entries of a ring that some view holds freed while another does not
  function automatic int unsigned maybe_freed(input int ctx);
    int unsigned most;
    most = 0;
    foreach (views[index]) begin
      if (views[index].freed[ctx] > most) begin
        most = views[index].freed[ctx];
      end
    end
    return most;
  endfunction

  // One write beat with its address: in some view it is the next validated entry of the ring
  // that the write drains. A write takes its ring at its first beat, every ring that fits is
  // kept, and a later beat drops the views it does not fit, so the check fails only when no
  // view is left.
  function automatic void check_beat(input int txn_index, input srr_axi_w_t w);
    srr_word_addr_t word_addr;
    int unsigned beat;
    drain_view_t fitting[$];
    bit device_fits;
    beat = txn_q[txn_index].beats;
    word_addr = txn_q[txn_index].addr[AddrWidth-1:2] + WordAddrWidth'(beat);
    beats_checked++;
    if (w.last != (beat == txn_q[txn_index].len)) begin
      fail($sformatf("memory W beat %0d of %08x has WLAST %0d", beat, txn_q[txn_index].addr, w.last
           ));
    end

    // Extend every view that the beat fits
    device_fits = 1'b0;
    if (txn_index < MaxTrackedWrites) begin
      foreach (views[index]) begin
        drain_view_t view;
        int ring;
        view = views[index];
        ring = view.ring[txn_index];
        for (int candidate = 0; candidate < NumContexts; candidate++) begin
          if ((ring >= 0 && candidate != ring) || (mode == MODE_LOCKSTEP && candidate != 0)) begin
            continue;
          end
          if (next_matches(view, candidate, word_addr, w)) begin
            drain_view_t extended;
            extended = view;
            if (journal[candidate][view.issued[candidate]].device == txn_q[txn_index].device) begin
              device_fits = 1'b1;
            end
            extended.issued[candidate]++;
            extended.ring[txn_index] = candidate;
            extended.taken[txn_index]++;
            fitting.push_back(extended);
          end
        end
      end
    end

    if (fitting.size() != 0) begin
      views = fitting;
      settle_views();
      txn_q[txn_index].ctx = agreed_ring(txn_index);
      if (!device_fits) begin
        fail($sformatf(
             "write %08x: device flag of the entry and of the region differ", {word_addr, 2'b00}));
      end
    end else begin
      string reason;
      reason = "it matches no predicted entry";
      for (int candidate = 0; candidate < NumContexts; candidate++) begin
        foreach (journal[candidate][index]) begin
          if (beat_matches(journal[candidate][index], word_addr, w)) begin
            reason = (journal[candidate][index].state == ENTRY_OPEN) ?
                $sformatf("it matches an unvalidated entry of context %0d", candidate) : $sformatf(
                "it matches entry %0d of context %0d out of drain order", index, candidate);
          end
        end
      end
      if (escalated) begin
        reason = {reason, ", after escalation"};
      end
      fail($sformatf(
           "write %08x data %08x strobes %04b reached memory, but %s",
           {
             word_addr, 2'b00
           },
           w.data,
           w.strb,
           reason
           ));
    end

    // Memory holds the bytes once the write lands
    for (int lane = 0; lane < StrbWidth; lane++) begin
      if (w.strb[lane]) begin
        shadow[{word_addr, 2'(lane)}] = w.data[8*lane+:8];
      end
    end
    txn_q[txn_index].words[beat] = word_addr;
    txn_q[txn_index].masks[beat] = w.strb;
    txn_q[txn_index].beats = beat + 1;
  endfunction

  // Pair queued W beats with their transactions in order
  function automatic void pair_beats();
    while (mem_w_q.size() != 0) begin
      int index;
      index = -1;
      foreach (txn_q[candidate]) begin
        if (txn_q[candidate].beats <= txn_q[candidate].len) begin
          index = candidate;
          break;
        end
      end
      if (index < 0) begin
        return;
      end
      check_beat(index, mem_w_q.pop_front());
    end
  endfunction

  // B frees the transaction's entries at the head of its ring, in every view
  function automatic void observe_mem_b(input srr_axi_b_t b);
    mem_txn_t txn;
    bit decided;
    protocol_checks++;
    if (txn_q.size() == 0) begin
      fail("memory B with no write outstanding");
      return;
    end
    txn = txn_q.pop_front();
    if (b.id != MemWriteId) begin
      fail($sformatf("memory B carries ID %0d", b.id));
    end
    if (txn.beats != txn.len + 1) begin
      fail($sformatf("memory B for %08x before its last W beat", txn.addr));
    end
    if (b.resp == AxiRespSlverr || b.resp == AxiRespDecerr) begin
      slverr_responses++;
      for (int beat = 0; beat < int'(txn.beats); beat++) begin
        forget_bytes(txn.words[beat], txn.masks[beat]);
      end
    end

    decided = 1'b1;
    foreach (views[index]) begin
      if (views[index].ring[0] < 0) begin
        decided = 1'b0;
      end else begin
        views[index].freed[views[index].ring[0]] += views[index].taken[0];
      end
      for (int slot = 0; slot + 1 < MaxTrackedWrites; slot++) begin
        views[index].ring[slot]  = views[index].ring[slot+1];
        views[index].taken[slot] = views[index].taken[slot+1];
      end
      views[index].ring[MaxTrackedWrites-1]  = -1;
      views[index].taken[MaxTrackedWrites-1] = 0;
    end
    if (decided) begin
      transactions_checked++;
    end
    settle_views();

    // Drop the entries that every view has freed
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      int unsigned common;
      common = views[0].freed[ctx];
      foreach (views[index]) begin
        if (views[index].freed[ctx] < common) begin
          common = views[index].freed[ctx];
        end
      end
      for (int unsigned count = 0; count < common; count++) begin
        void'(journal[ctx].pop_front());
      end
      foreach (views[index]) begin
        views[index].freed[ctx] -= common;
        views[index].issued[ctx] -= common;
      end
    end
  endfunction

  // Self-test of the drain check: made-up journals and writes, with the block idle
  function automatic void self_test_entry(input int ctx, input srr_word_addr_t word_addr,
                                          input srr_word_t data, input entry_state_e state);
    entry_t entry;
    entry.serial = entry_serial++;
    entry.position = tail_position[ctx];
    entry.word_addr = word_addr;
    entry.mask = '1;
    entry.data = data;
    entry.device = 1'b0;
    entry.state = state;
    journal[ctx].push_back(entry);
    tail_position[ctx] = (tail_position[ctx] + 1) % ring_size();
  endfunction

  // Write sequential words from word_addr, then answer them when asked
  function automatic void self_test_write(input srr_word_addr_t word_addr,
                                          input srr_word_t data[DrainBurstMax],
                                          input int unsigned beats, input bit respond);
    srr_axi_ax_t aw;
    srr_axi_w_t  w;
    aw = '0;
    aw.id = MemWriteId;
    aw.addr = {word_addr, 2'b00};
    aw.len = 8'(beats - 1);
    aw.size = 3'd2;
    aw.burst = AxiBurstIncr;
    aw.cache = expected_cache(aw.addr);
    observe_mem_aw(aw);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      w.data = data[beat];
      w.strb = '1;
      w.last = beat + 1 == beats;
      mem_w_q.push_back(w);
    end
    pair_beats();
    if (respond) begin
      self_test_response();
    end
  endfunction

  function automatic void self_test_response();
    srr_axi_b_t b;
    b.id   = MemWriteId;
    b.resp = AxiRespOkay;
    observe_mem_b(b);
  endfunction

  function automatic void self_test_begin(output int unsigned start);
    reset_model();
    mode  = MODE_SPLIT;
    start = errors;
  endfunction

  // Compare the errors of one case with what it must give
  function automatic int unsigned self_test_end(input string name, input int unsigned start,
                                                input bit faulty);
    int unsigned found;
    check_drained();
    found = errors - start;
    if ((found != 0) != faulty) begin
      $display("[%0d] ERROR: srr_ref_model: self-test, %s: %0d errors, expected %s", cycle, name,
               found, faulty ? "at least one" : "none");
      return 1;
    end
    $display("[%0d] srr_ref_model: self-test, %s: %0d errors, as expected", cycle, name, found);
    return 0;
  endfunction

  // Run every case of the self-test and return the number that gave the wrong verdict. Call it
  // between clock edges while the block is idle and unconfigured, right after a reset. The
  // model's error count, counters and memory image are restored afterwards.
  function automatic int unsigned self_test();
    logic [7:0] saved_shadow[logic [31:0]];
    int unsigned saved_errors;
    longint unsigned saved_beats;
    longint unsigned saved_transactions;
    longint unsigned saved_protocol;
    int unsigned wrong;
    int unsigned start;
    srr_word_t data[DrainBurstMax];
    saved_shadow = shadow;
    saved_errors = errors;
    saved_beats = beats_checked;
    saved_transactions = transactions_checked;
    saved_protocol = protocol_checks;
    quiet = 1'b1;
    wrong = 0;
    data = '{default: '0};

    // Both rings cover the burst, and ring 1 differs in its second beat
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase + 1, 32'h3333_0001, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h3333_0001;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    wrong += self_test_end("both rings cover a burst that differs in a later beat", start, 1'b0);

    // Identical bursts in both rings, answered before a later write tells the rings apart
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestOther, 32'h4444_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestThird, 32'h5555_0001, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    data[0] = 32'h5555_0001;
    self_test_write(SelfTestThird, data, 1, 1'b1);
    data[0] = 32'h1111_0000;
    self_test_write(SelfTestBase, data, 2, 1'b0);
    data[0] = 32'h4444_0000;
    self_test_write(SelfTestOther, data, 1, 1'b0);
    self_test_response();
    self_test_response();
    wrong += self_test_end("identical bursts in both rings, told apart later", start, 1'b0);

    // A burst drained twice
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestOther, 32'h4444_0001, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    self_test_write(SelfTestBase, data, 2, 1'b1);
    data[0] = 32'h4444_0001;
    self_test_write(SelfTestOther, data, 1, 1'b1);
    wrong += self_test_end("a burst drained twice", start, 1'b1);

    // A burst drained twice while its first copy is outstanding, with the same words in ring 1
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b0);
    self_test_write(SelfTestBase, data, 2, 1'b0);
    self_test_write(SelfTestBase, data, 2, 1'b0);
    self_test_response();
    self_test_response();
    self_test_response();
    wrong += self_test_end("a burst of two identical rings drained three times", start, 1'b1);

    // Bursts of one ring drained out of order
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestOther, 32'h4444_0000, ENTRY_VALIDATED);
    data[0] = 32'h4444_0000;
    self_test_write(SelfTestOther, data, 1, 1'b1);
    data[0] = 32'h1111_0000;
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    wrong += self_test_end("bursts of one ring drained out of order", start, 1'b1);

    // Entries of one ring joined into a burst against their ring order
    self_test_begin(start);
    self_test_entry(0, SelfTestBase + 1, 32'h2222_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h2222_0000;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    wrong += self_test_end("a burst whose beats reverse the ring order", start, 1'b1);

    // One burst taking its beats from both rings
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(0, SelfTestOther, 32'h4444_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase + 1, 32'h3333_0001, ENTRY_VALIDATED);
    data[0] = 32'h1111_0000;
    data[1] = 32'h3333_0001;
    self_test_write(SelfTestBase, data, 2, 1'b1);
    data[0] = 32'h4444_0000;
    self_test_write(SelfTestOther, data, 1, 1'b1);
    wrong += self_test_end("a burst with beats from both rings", start, 1'b1);

    // A write of ring 1's unvalidated entry while ring 0 holds the word validated
    self_test_begin(start);
    self_test_entry(0, SelfTestBase, 32'h1111_0000, ENTRY_VALIDATED);
    self_test_entry(1, SelfTestBase, 32'h9999_0001, ENTRY_OPEN);
    data[0] = 32'h9999_0001;
    self_test_write(SelfTestBase, data, 1, 1'b1);
    data[0] = 32'h1111_0000;
    self_test_write(SelfTestBase, data, 1, 1'b1);
    journal[1].delete();
    wrong += self_test_end("an unvalidated entry drained from the other ring", start, 1'b1);

    // Back to the state of an idle block after reset
    reset_model();
    quiet = 1'b0;
    shadow = saved_shadow;
    errors = saved_errors;
    beats_checked = saved_beats;
    transactions_checked = saved_transactions;
    protocol_checks = saved_protocol;
    return wrong;
  endfunction

  // Memory reads: attributes, and device reads only on an empty journal
  function automatic void observe_mem_ar();
    srr_axi_ax_t ar;
    int core;
    ar = mem_axi_req_i.ar;
    protocol_checks++;
    core = int'(ar.id) - int'(MemReadIdBase);
    if (core < 0 || core >= NumCores || (mode == MODE_LOCKSTEP && core != 0)) begin
      fail($sformatf("memory AR %08x carries ID %0d", ar.addr, ar.id));
      return;
    end
    if (ar.len != 0 || ar.size != 3'd2 || ar.burst != AxiBurstIncr || ar.lock != 1'b0 ||
        ar.cache != expected_cache(
            ar.addr
        ) || ar.prot != 3'd0 || ar.addr[1:0] != 2'b00) begin
      fail_kind("ar attributes", $sformatf(
                "memory AR %08x has len %0d size %0d burst %0d lock %0d cache %0d prot %0d",
                ar.addr,
                ar.len,
                ar.size,
                ar.burst,
                ar.lock,
                ar.cache,
                ar.prot
                ));
    end
    if (is_device(ar.addr) && journal[context_of(core)].size() != 0) begin
      fail($sformatf(
           "device read %08x issued while context %0d holds %0d journal entries",
           ar.addr,
           context_of(
               core
           ),
           journal[context_of(
               core
           )].size()
           ));
    end
  endfunction

  // Valid held and payload stable until the handshake
  function automatic void check_stable(input string name, input logic valid_q, input logic ready_q,
                                       input logic valid, input logic [255:0] payload_q,
                                       input logic [255:0] payload);
    if (valid_q && !ready_q) begin
      protocol_checks++;
      if (!valid) begin
        fail($sformatf("%s valid dropped before its handshake", name));
      end else if (payload !== payload_q) begin
        fail($sformatf("%s payload changed before its handshake", name));
      end
    end
  endfunction

  function automatic void observe_stability();
    check_stable("memory AW", mem_req_q.aw_valid, mem_rsp_q.aw_ready, mem_axi_req_i.aw_valid,
                 256'(mem_req_q.aw), 256'(mem_axi_req_i.aw));
    check_stable("memory W", mem_req_q.w_valid, mem_rsp_q.w_ready, mem_axi_req_i.w_valid,
                 256'(mem_req_q.w), 256'(mem_axi_req_i.w));
    check_stable("memory AR", mem_req_q.ar_valid, mem_rsp_q.ar_ready, mem_axi_req_i.ar_valid,
                 256'(mem_req_q.ar), 256'(mem_axi_req_i.ar));
    for (int core = 0; core < NumCores; core++) begin
      check_stable($sformatf("core%0d B", core), core_rsp_q[core].b_valid, core_req_q[core].b_ready,
                   core_axi_rsp_i[core].b_valid, 256'(core_rsp_q[core].b),
                   256'(core_axi_rsp_i[core].b));
      check_stable($sformatf("core%0d R", core), core_rsp_q[core].r_valid, core_req_q[core].r_ready,
                   core_axi_rsp_i[core].r_valid, 256'(core_rsp_q[core].r),
                   256'(core_axi_rsp_i[core].r));
    end
  endfunction

  // Readys, valids and the payload of each valid response
  function automatic bit mirrored(input srr_axi_rsp_t late, input srr_axi_rsp_t early);
    if (late.aw_ready !== early.aw_ready || late.w_ready !== early.w_ready ||
        late.ar_ready !== early.ar_ready || late.b_valid !== early.b_valid ||
        late.r_valid !== early.r_valid) begin
      return 1'b0;
    end
    if (late.b_valid && late.b !== early.b) begin
      return 1'b0;
    end
    if (late.r_valid && late.r !== early.r) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Lockstep: core 1 sees core 0's inputs two cycles late
  function automatic void observe_lockstep();
    bit recovering;
    if (mode != MODE_LOCKSTEP || reset_high_count < ResetSyncCycles + 2 * StaggerCycles + 2) begin
      return;
    end
    recovering = episode[0] || escalated;
    if (core_restore_i[1].abort != core_restore_i[0].abort && !escalated) begin
      fail_unless_aborted(0, "abort to core1 differs from abort to core0");
    end
    if ((core_restore_i[0].beat_valid || core_restore_i[1].beat_valid) &&
        (core_restore_i[0].beat_valid != core_restore_i[1].beat_valid ||
         core_restore_i[0].beat_value_a != core_restore_i[1].beat_value_a ||
         core_restore_i[0].beat_value_b != core_restore_i[1].beat_value_b)) begin
      fail("restore beats to the two cores differ in lockstep");
    end
    if (!recovering && core_restore_i[1].halt != core0_halt_history[StaggerCycles-1]) begin
      fail_unless_aborted(0, "halt to core1 is not halt to core0 delayed by two cycles");
    end
    if (active[1] && core0_active_history[StaggerCycles-1] && !recovering) begin
      mirror_checks++;
      if (!mirrored(core_axi_rsp_i[1], core0_rsp_history[StaggerCycles-1])) begin
        fail_unless_aborted(0, $sformatf(
                            "core1 AXI response %x differs from core0's %x",
                            core_axi_rsp_i[1],
                            core0_rsp_history[StaggerCycles-1]
                            ));
      end
    end
  endfunction

  // Report deferred mismatches that no abort excused
  function automatic void settle_deferred();
    while (deferred_q.size() != 0 && deferred_q[0].cycle + 64'(AbortWindow) <= cycle) begin
      deferred_t item;
      bit excused;
      item = deferred_q.pop_front();
      excused = escalated && escalation_cycle >= item.cycle;
      for (int core = 0; core < NumCores; core++) begin
        if ((item.core == core || mode == MODE_LOCKSTEP) && stop_cycle[core] >= item.cycle) begin
          excused = 1'b1;
        end
      end
      if (!excused) begin
        fail(item.message);
      end
    end
  endfunction

  // Readys and valids stay low while the block is in reset
  function automatic void check_reset_outputs();
    reset_checks++;
    for (int core = 0; core < NumCores; core++) begin
      if (core_axi_rsp_i[core].aw_ready || core_axi_rsp_i[core].w_ready ||
          core_axi_rsp_i[core].ar_ready || core_axi_rsp_i[core].b_valid ||
          core_axi_rsp_i[core].r_valid) begin
        fail($sformatf("core%0d port ready or valid high in reset", core));
      end
      if (core_restore_i[core].beat_valid || core_restore_i[core].restart) begin
        fail($sformatf("restore beat or restart to core%0d in reset", core));
      end
    end
    if (mem_axi_req_i.aw_valid || mem_axi_req_i.w_valid || mem_axi_req_i.ar_valid ||
        mem_axi_req_i.b_ready || mem_axi_req_i.r_ready) begin
      fail("memory port valid or ready high in reset");
    end
    if (apb_rsp_i.pready) begin
      fail("PREADY high in reset");
    end
    if (irq_i || reset_request_i) begin
      fail("irq_o or reset_request_o high in reset");
    end
  endfunction

  initial begin
    errors = 0;
    quiet = 1'b0;
    cycle = 0;
    entry_serial = 0;
    reset_high_count = 0;
    worst_recovery = 0;
    drain_aborts = 0;
    drained_checks = 0;
    reset_request_q = 1'b0;
    for (int index = 0; index < NumLoadClasses; index++) begin
      latency_min[index]   = 0;
      latency_max[index]   = 0;
      latency_count[index] = 0;
    end
    for (int core = 0; core < NumCores; core++) begin
      last_restart_cycle[core] = 0;
      stop_cycle[core] = 0;
      last_beat_cycle[core] = 0;
    end
    reset_model();
  end

  // Sample every port at the rising edge, before the edge updates anything
  always @(posedge clk_i) begin
    sample_cycle();
  end

  task automatic sample_cycle();
    cycle++;
    if (!rst_ni) begin
      reset_high_count = 0;
      reset_model();
      check_reset_outputs();
    end else begin
      if (reset_high_count < ResetSyncCycles) begin
        check_reset_outputs();
      end
      if (reset_high_count < 1000) begin
        reset_high_count++;
      end
      observe_apb();

      // Escalation ends every recovery
      if (reset_request_i && !reset_request_q) begin
        do_escalation();
      end

      // Epoch events come before this cycle's stores, which belong to the next epoch
      flag_parity_errors();
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (validate_i[ctx] && discard_i[ctx]) begin
          fail($sformatf("validate and discard of context %0d in one cycle", ctx));
        end
        if (validate_i[ctx]) begin
          do_validate(ctx);
        end
        if (discard_i[ctx]) begin
          do_discard(ctx);
        end
      end

      for (int core = 0; core < NumCores; core++) begin
        observe_restore(core);
      end
      for (int core = 0; core < NumCores; core++) begin
        observe_commit(core);
      end
      for (int core = 0; core < NumCores; core++) begin
        observe_core_port(core);
      end

      // Memory port
      if (mem_axi_req_i.aw_valid && mem_axi_rsp_i.aw_ready) begin
        observe_mem_aw(mem_axi_req_i.aw);
      end
      if (mem_axi_req_i.w_valid && mem_axi_rsp_i.w_ready) begin
        mem_w_q.push_back(mem_axi_req_i.w);
      end
      pair_beats();
      if (mem_axi_rsp_i.b_valid && mem_axi_req_i.b_ready) begin
        observe_mem_b(mem_axi_rsp_i.b);
      end
      if (mem_axi_req_i.ar_valid && mem_axi_rsp_i.ar_ready) begin
        observe_mem_ar();
      end
      if (escalated && mem_axi_req_i.aw_valid && !mem_req_q.aw_valid) begin
        fail("AWVALID raised on the memory port after escalation");
      end

      observe_stability();
      observe_lockstep();
      settle_deferred();
    end

    apply_commands();

    // History for the next cycle
    for (int stage = StaggerCycles - 1; stage > 0; stage--) begin
      core0_rsp_history[stage] = core0_rsp_history[stage-1];
      core0_active_history[stage] = core0_active_history[stage-1];
      core0_halt_history[stage] = core0_halt_history[stage-1];
    end
    core0_rsp_history[0] = core_axi_rsp_i[0];
    core0_active_history[0] = active[0];
    core0_halt_history[0] = core_restore_i[0].halt;
    for (int core = 0; core < NumCores; core++) begin
      restore_q[core]  = core_restore_i[core];
      core_rsp_q[core] = core_axi_rsp_i[core];
      core_req_q[core] = core_axi_req_i[core];
    end
    mem_req_q = mem_axi_req_i;
    mem_rsp_q = mem_axi_rsp_i;
    reset_request_q = reset_request_i;
  endtask

  final begin
    report();
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
