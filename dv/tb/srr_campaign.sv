// Upset campaign

module srr_campaign;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;
  import srr_tb_pkg::*;

  localparam int unsigned RecoveryBudget = 48;
  localparam int unsigned TagBits = TagInfoWidth + TagCheckWidth;
  localparam int unsigned CommitBits = $bits(srr_commit_t);
  localparam int unsigned CheckpointWindow = 1000;
  localparam int unsigned CommitWindow = 64;
  localparam int unsigned RegisterWindow = 2000;
  localparam int unsigned EntryWindow = 200000;
  localparam int unsigned NumSites = 5;
  localparam int unsigned NumOutcomes = 6;
  localparam logic [31:0] IrqWatched = IrqRollback | IrqCorrected | IrqEscalation;

  typedef enum int {
    SITE_JOURNAL_WORD,
    SITE_JOURNAL_TAG,
    SITE_CHECKPOINT,
    SITE_REGISTER,
    SITE_COMMIT
  } site_e;

  typedef enum int {
    OUTCOME_CORRECTED,
    OUTCOME_ROLLED_BACK,
    OUTCOME_ESCALATED,
    OUTCOME_MASKED,
    OUTCOME_MISSED,
    OUTCOME_DEAD
  } outcome_e;

  // One injection and what was seen after it
  typedef struct {
    int unsigned           number;
    site_e                 site;
    int unsigned           bits;
    int                    ctx;
    int                    core;
    int unsigned           index;
    int unsigned           word;
    int unsigned           slot;
    bit                    validated;
    bit                    system_opcode;
    logic [31:0]           address;
    logic [CommitBits-1:0] mask;
    longint unsigned       cycle;
    string                 mode;
    string                 program_name;
  } injection_t;

  // Totals
  longint unsigned counts[NumSites][NumOutcomes];
  int unsigned injections_done;
  injection_t masked_in_round[$];
  int unsigned missed_in_round;
  logic [31:0] random_state;

  // Epoch bookkeeping for the trap and SYSTEM window and the retry limit
  longint unsigned last_vp_cycle[NumContexts];
  longint unsigned last_system_cycle[NumContexts];
  int unsigned rollbacks_since_vp[NumContexts];
  bit discard_seen[NumContexts];
  bit validate_seen[NumContexts];
  bit closing[NumContexts];

  always @(posedge srr_tb_top.clk) begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      // Hold the closing mark from the VP until every written entry of the ring is validated
      if (closing[ctx] && ring_settled(ctx)) begin
        closing[ctx] = 1'b0;
      end
      if (srr_tb_top.validate[ctx]) begin
        closing[ctx] = 1'b1;
      end
      if (srr_tb_top.validate[ctx]) begin
        last_vp_cycle[ctx] = srr_tb_top.cycle;
        rollbacks_since_vp[ctx] = 0;
        validate_seen[ctx] = 1'b1;
      end
      if (srr_tb_top.discard[ctx]) begin
        rollbacks_since_vp[ctx] = rollbacks_since_vp[ctx] + 1;
        discard_seen[ctx] = 1'b1;
      end
    end
    for (int core = 0; core < NumCores; core++) begin
      if (srr_tb_top.dut_core_commit[core].valid && (srr_tb_top.dut_core_commit[core].trap ||
          srr_tb_top.dut_core_commit[core].insn[6:0] == 7'b1110011)) begin
        last_system_cycle[(srr_tb_top.mode==MODE_SPLIT)?core : 0] = srr_tb_top.cycle;
      end
    end
  end

  // Ring p of split mode holds the slots of bank p
  function automatic int ring_of_slot(input int unsigned slot);
    return (srr_tb_top.mode == MODE_SPLIT) ? int'(slot % NumBanks) : 0;
  endfunction

  // No written entry of the ring waits for its validate
  function automatic bit ring_settled(input int ctx);
    for (int unsigned slot = 0; slot < JournalEntries; slot++) begin
      if (ring_of_slot(
              slot
          ) == ctx && srr_tb_top.u_sites.entry_occupied(
              slot
          ) && !srr_tb_top.u_sites.entry_validated(
              slot
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A trap or SYSTEM commit of the context since its last VP, the flipped record included
  function automatic bit system_window(input int ctx);
    return last_system_cycle[ctx] != 0 &&
        last_system_cycle[ctx] + 64'(StaggerCycles + 1) >= last_vp_cycle[ctx];
  endfunction

  function automatic bit retry_reached(input int ctx);
    return rollbacks_since_vp[ctx] >= 3;
  endfunction

  function automatic logic [31:0] draw();
    return xorshift32(random_state);
  endfunction

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return low + (draw() % (high - low + 1));
  endfunction

  function automatic string site_name(input site_e site);
    case (site)
      SITE_JOURNAL_WORD: return "journal word";
      SITE_JOURNAL_TAG:  return "journal tag";
      SITE_CHECKPOINT:   return "checkpoint slot";
      SITE_REGISTER:     return "core register";
      default:           return "commit output";
    endcase
  endfunction

  function automatic string outcome_name(input outcome_e outcome);
    case (outcome)
      OUTCOME_CORRECTED:   return "corrected";
      OUTCOME_ROLLED_BACK: return "rolled back";
      OUTCOME_ESCALATED:   return "escalated";
      OUTCOME_MASKED:      return "masked";
      OUTCOME_MISSED:      return "missed";
      default:             return "dead";
    endcase
  endfunction

  function automatic string describe(input injection_t item);
    string where;
    case (item.site)
      SITE_JOURNAL_WORD, SITE_JOURNAL_TAG:
      where = $sformatf(
          "entry %0d (%s, word %08x) bits %0h",
          item.slot,
          item.validated ? "validated" : "open",
          item.address,
          item.mask
      );
      SITE_CHECKPOINT:
      where = $sformatf(
          "file %0d word %0d slot %0d (%s) bits %0h",
          item.index,
          item.word,
          item.slot,
          item.validated ? "checkpoint" : "log",
          item.mask[CheckpointCodeWidth-1:0]
      );
      SITE_REGISTER:
      where = $sformatf(
          "core%0d %s bits %08x",
          item.core,
          (item.index == 0) ? "pc" : $sformatf(
              "x%0d", item.index
          ),
          item.mask[31:0]
      );
      default: where = $sformatf("core%0d record bits %0h", item.core, item.mask);
    endcase
    return $sformatf(
        "#%0d %s, %0d-bit, %s, context %0d, %s %s mode, cycle %0d",
        item.number,
        site_name(
            item.site
        ),
        item.bits,
        where,
        item.ctx,
        item.program_name,
        item.mode,
        item.cycle
    );
  endfunction

  // A mask of one bit or of two distinct bits below width
  function automatic logic [CommitBits-1:0] draw_mask(input int unsigned width,
                                                      input int unsigned bits);
    logic [CommitBits-1:0] mask;
    int unsigned first;
    int unsigned second;
    first = draw() % width;
    mask = '0;
    mask[first] = 1'b1;
    if (bits == 2) begin
      second = (first + 1 + draw() % (width - 1)) % width;
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

  // Allowed outcomes and causes, from the error outcome table of the specification
  function automatic bit outcome_allowed(input injection_t item, input outcome_e outcome,
                                         input logic [31:0] info, output string reason);
    logic [3:0] cause;
    bit window;
    bit retry;
    bit lockstep;
    cause = info[3:0];
    lockstep = (item.mode == "lockstep");
    reason = "";

    // Escalation instead of a rollback needs a trap or SYSTEM commit in the epoch, or the limit
    window = system_window(item.ctx);
    retry = retry_reached(item.ctx);
    if (outcome inside {OUTCOME_MASKED, OUTCOME_MISSED, OUTCOME_DEAD}) begin
      return 1'b1;
    end
    if (!info[31]) begin
      reason = "no error logged";
      return 1'b0;
    end
    if (32'(info[4]) != 32'(item.ctx)) begin
      reason = $sformatf("error logged for context %0d", info[4]);
      return 1'b0;
    end
    if (outcome == OUTCOME_ESCALATED && cause == 4'(ERR_SYSTEM_WINDOW)) begin
      if (!window && !item.system_opcode) begin
        reason = "cause 12 with no trap or SYSTEM commit since the last VP";
        return 1'b0;
      end
      return item.site != SITE_CHECKPOINT || !item.validated;
    end
    if (outcome == OUTCOME_ESCALATED && cause == 4'(ERR_RETRY_LIMIT)) begin
      if (!retry) begin
        reason = "cause 11 below the retry limit";
        return 1'b0;
      end
      return 1'b1;
    end
    case (item.site)
      SITE_JOURNAL_WORD: begin
        if (item.bits == 1) begin
          if (cause != 4'(ERR_JOURNAL_SINGLE)) reason = "cause is not JOURNAL_SINGLE";
          else if (outcome == OUTCOME_ESCALATED) reason = "a single journal error escalated";
          else if (outcome == OUTCOME_ROLLED_BACK && item.validated)
            reason = "a validated entry rolled back";
        end else begin
          if (cause != 4'(ERR_JOURNAL_DOUBLE)) reason = "cause is not JOURNAL_DOUBLE";
          else if (outcome == OUTCOME_CORRECTED) reason = "a double journal error was corrected";
          else if (outcome == OUTCOME_ROLLED_BACK && item.validated)
            reason = "a validated entry rolled back";
        end
      end
      SITE_JOURNAL_TAG: begin
        // The tag code reports every single and double flip. A read already in flight decodes
        // the flipped fields with the entry code (causes 5 and 6). A double flip that takes a
        // check bit leaves at most one field bit wrong, which the repair decode corrects.
        if (!(cause inside {4'(ERR_TAG_PARITY), 4'(ERR_JOURNAL_SINGLE), 4'(ERR_JOURNAL_DOUBLE)}))
          reason = "cause is none of TAG_PARITY, JOURNAL_SINGLE and JOURNAL_DOUBLE";
        else if (!item.validated && outcome != OUTCOME_ROLLED_BACK)
          reason = "a tag error of an open entry did not roll back";
        else if (item.validated && outcome == OUTCOME_ROLLED_BACK)
          reason = "a validated entry rolled back";
        else if (item.validated && item.bits == 1 && outcome != OUTCOME_CORRECTED)
          reason = "a single tag error of a validated entry was not repaired";
        else if (outcome == OUTCOME_CORRECTED && cause == 4'(ERR_JOURNAL_DOUBLE))
          reason = "a tag error was corrected with cause JOURNAL_DOUBLE";
        else if (outcome == OUTCOME_ESCALATED && cause == 4'(ERR_JOURNAL_SINGLE))
          reason = "a tag error escalated with cause JOURNAL_SINGLE";
        else if (item.validated && $countones(
                item.mask[TagInfoWidth-1:0]
            ) == 2 && outcome != OUTCOME_ESCALATED)
          reason = "a double tag error of a validated entry did not escalate";
      end
      SITE_CHECKPOINT: begin
        if (cause != 4'(ERR_CHECKPOINT_ECC)) reason = "cause is not CHECKPOINT_ECC";
        else if (item.bits == 1 && outcome != OUTCOME_CORRECTED)
          reason = "a single checkpoint error was not corrected";
        else if (item.bits == 2 && outcome == OUTCOME_CORRECTED)
          reason = "a double checkpoint error was corrected";
        else if (item.bits == 2 && item.validated && outcome != OUTCOME_ESCALATED)
          reason = "a double error in a checkpoint slot did not escalate";
      end
      SITE_REGISTER: begin
        if (outcome != OUTCOME_ROLLED_BACK) reason = "a register upset did not roll back";
        else if (!(cause == 4'(ERR_PARITY) || (lockstep && cause inside {
                   4'(ERR_COMMIT_MISMATCH), 4'(ERR_AXI_MISMATCH), 4'(ERR_STORE_CHECK)})))
          reason = "cause is not one that a register upset can raise";
      end
      default: begin
        // The core raises its parity error with the flipped record
        if (outcome != OUTCOME_ROLLED_BACK) reason = "a commit upset did not roll back";
        else if (!(cause inside {4'(ERR_PARITY), 4'(ERR_STORE_CHECK)} ||
                   (lockstep && cause == 4'(ERR_COMMIT_MISMATCH))))
          reason = "cause is not one that a commit upset can raise";
      end
    endcase
    return reason.len() == 0;
  endfunction

  // Live sites: occupied journal entries, checkpoint and dirty log slots, registers, records
  task automatic choose_site(output injection_t item);
    int unsigned occupied[$];
    int unsigned weight[NumSites];
    int unsigned total;
    int unsigned pick;
    logic [NumCores-1:0] cores;
    occupied.delete();
    for (int slot = 0; slot < JournalEntries; slot++) begin
      if (srr_tb_top.u_sites.entry_occupied(slot)) begin
        occupied.push_back(slot);
      end
    end
    cores = srr_tb_top.running_cores();

    // Weigh each site class by its live bits
    weight[SITE_JOURNAL_WORD] = occupied.size() * JournalRamWidth;
    weight[SITE_JOURNAL_TAG] = occupied.size() * TagBits;
    weight[SITE_CHECKPOINT] = 0;
    for (int file = 0; file < NumCores; file++) begin
      if (srr_tb_top.mode == MODE_SPLIT || file == 0) begin
        for (int word = 0; word < CheckpointWords; word++) begin
          weight[SITE_CHECKPOINT] += CheckpointCodeWidth *
              (srr_tb_top.u_sites.checkpoint_dirty_word(file, word) ? 2 : 1);
        end
      end
    end
    weight[SITE_REGISTER] = 32 * 32 * $countones(cores);
    weight[SITE_COMMIT] = CommitBits * $countones(cores);
    total = 0;
    for (int site = 0; site < NumSites; site++) begin
      total += weight[site];
    end
    pick = draw() % total;
    item.site = SITE_COMMIT;
    for (int site = 0; site < NumSites; site++) begin
      if (pick < weight[site]) begin
        item.site = site_e'(site);
        break;
      end
      pick -= weight[site];
    end

    item.bits = 1 + draw() % 2;
    item.core = (srr_tb_top.mode == MODE_SPLIT || cores[1]) ? int'(draw() % 2) : 0;
    item.ctx = (srr_tb_top.mode == MODE_SPLIT) ? item.core : 0;
    item.index = 0;
    item.word = 0;
    item.slot = 0;
    item.validated = 1'b0;
    item.system_opcode = 1'b0;
    item.address = '0;
    case (item.site)
      SITE_JOURNAL_WORD, SITE_JOURNAL_TAG: begin
        item.slot = occupied[draw()%occupied.size()];
        item.address = srr_tb_top.u_sites.entry_address(item.slot);
        item.ctx = ring_of_slot(item.slot);

        // An entry of the closing epoch holds validated data from the cycle after its VP
        item.validated = srr_tb_top.u_sites.entry_validated(item.slot) || closing[item.ctx];
        item.core = item.ctx;
        item.mask =
            draw_mask((item.site == SITE_JOURNAL_WORD) ? JournalRamWidth : TagBits, item.bits);
      end
      SITE_CHECKPOINT: begin
        item.index = (srr_tb_top.mode == MODE_SPLIT) ? draw() % 2 : 0;
        item.ctx = int'(item.index);
        item.core = item.ctx;
        item.word = draw() % CheckpointWords;
        item.slot = srr_tb_top.u_sites.checkpoint_slot_of(item.index, item.word);
        item.validated = 1'b1;
        if (srr_tb_top.u_sites.checkpoint_dirty_word(
                item.index, item.word
            ) && draw() % 2 == 1) begin
          item.slot = 1 - item.slot;
          item.validated = 1'b0;
        end
        item.mask = draw_mask(CheckpointCodeWidth, item.bits);
      end
      SITE_REGISTER: begin
        item.index = draw() % 32;
        item.mask  = draw_mask(32, item.bits);
      end
      default: begin
        item.mask = draw_mask(CommitBits, item.bits);
      end
    endcase
  endtask

  task automatic apply(input injection_t item);
    case (item.site)
      SITE_JOURNAL_WORD: begin
        srr_tb_top.u_sites.flip_journal_word(item.slot, item.mask[JournalRamWidth-1:0]);
        srr_tb_top.u_sites.watch_journal_word(item.slot);
      end
      SITE_JOURNAL_TAG: srr_tb_top.u_sites.flip_journal_tag(item.slot, item.mask[TagBits-1:0]);
      SITE_CHECKPOINT:
      srr_tb_top.u_sites.flip_checkpoint(item.index, item.word, item.slot,
                                         item.mask[CheckpointCodeWidth-1:0]);
      SITE_REGISTER: begin
        if (item.core == 0)
          srr_tb_top.u_core0.flip_register_bits(int'(item.index), item.mask[31:0]);
        else srr_tb_top.u_core1.flip_register_bits(int'(item.index), item.mask[31:0]);
      end
      default: begin
        if (item.core == 0) srr_tb_top.u_core0.flip_commit_bits(item.mask[CommitBits-1:0]);
        else srr_tb_top.u_core1.flip_commit_bits(item.mask[CommitBits-1:0]);
      end
    endcase
  endtask

  function automatic logic register_corrupt(input int core, input int unsigned index);
    return (core == 0) ? srr_tb_top.u_core0.register_corrupt(int'(index)) :
        srr_tb_top.u_core1.register_corrupt(int'(index));
  endfunction

  // Parity errors the core has raised, the one presented now included
  function automatic int unsigned core_parity_errors(input int core);
    return (core == 0) ?
        srr_tb_top.u_core0.parity_raised + 32'(srr_tb_top.u_core0.parity_error_o) :
        srr_tb_top.u_core1.parity_raised + 32'(srr_tb_top.u_core1.parity_error_o);
  endfunction

  function automatic logic core_flips_pending(input int core);
    return (core == 0) ? srr_tb_top.u_core0.flips_pending() : srr_tb_top.u_core1.flips_pending();
  endfunction

  function automatic srr_commit_t core_record(input int core);
    return srr_tb_top.core_commit[core];
  endfunction

  // Watch one injection until it is seen or its bound has passed
  task automatic classify(inout injection_t item, output outcome_e outcome, output bit stop);
    longint unsigned start;
    longint unsigned settle;
    bit detected;
    bit rolled;
    bit escalated;
    bit dead;
    logic [31:0] info;
    logic [31:0] error_address;
    logic [31:0] irq_status;
    srr_commit_t record;
    logic [CheckpointCodeWidth-1:0] flipped;
    bit overwritten;
    string reason;
    int unsigned model_errors;
    int unsigned parity_errors;

    start = srr_tb_top.cycle;
    model_errors = srr_tb_top.u_model.error_count();
    parity_errors = core_parity_errors(item.core);
    settle = 0;
    detected = 1'b0;
    dead = 1'b0;
    overwritten = 1'b0;
    flipped = '0;
    discard_seen[item.ctx] = 1'b0;
    stop = 1'b0;

    // A record flip lands on the next valid record of the core
    if (item.site == SITE_COMMIT) begin
      while (core_flips_pending(
          item.core
      ) && !srr_tb_top.reset_request && srr_tb_top.cycle - start < 64'(EntryWindow)) begin
        @(negedge srr_tb_top.clk);
      end
      #1ns;
      record = core_record(item.core);
      item.system_opcode = record.valid && (record.insn[6:0] == 7'b1110011 || record.trap);
      start = srr_tb_top.cycle;
    end

    forever begin
      @(negedge srr_tb_top.clk);

      // A corrected journal upset stays in the entry and can be reported again, so the watch
      // of a journal site lasts until the entry leaves the journal
      if (srr_tb_top.reset_request || discard_seen[item.ctx] ||
          (srr_tb_top.irq && !(item.site inside {SITE_JOURNAL_WORD, SITE_JOURNAL_TAG}))) begin
        detected = 1'b1;
      end
      if (detected) begin
        settle++;
        if (settle > 64'(RecoveryBudget) || srr_tb_top.reset_request) begin
          break;
        end
        continue;
      end
      case (item.site)
        SITE_JOURNAL_WORD: begin
          // A word written again or freed before any read of its row was never seen
          if (srr_tb_top.u_sites.journal_word_rewritten() || (!srr_tb_top.u_sites.entry_occupied(
                  item.slot
              ) && !srr_tb_top.u_sites.journal_word_read())) begin
            dead = 1'b1;
            break;
          end
          if (!srr_tb_top.u_sites.entry_occupied(item.slot)) begin
            detected = 1'b1;
            settle   = 0;
          end
        end
        SITE_JOURNAL_TAG: begin
          // The drain frees the entry at the end of the first cycle with the flipped tag
          if (!srr_tb_top.u_sites.entry_occupied(item.slot)) begin
            dead = srr_tb_top.cycle == start + 1 && !srr_tb_top.irq;
            detected = 1'b1;
            settle = 0;
          end
        end
        SITE_CHECKPOINT: begin
          // A slot written again since the flip no longer holds the upset, and a slot that
          // holds neither the checkpoint nor the dirty log of its word is no longer read
          if (srr_tb_top.cycle == start + 1) begin
            flipped = srr_tb_top.u_sites.checkpoint_value(item.index, item.word, item.slot);
          end else if (srr_tb_top.u_sites.checkpoint_value(
                  item.index, item.word, item.slot
              ) != flipped) begin
            overwritten = 1'b1;
          end
          if (srr_tb_top.u_sites.checkpoint_slot_of(
                  item.index, item.word
              ) != item.slot && !srr_tb_top.u_sites.checkpoint_dirty_word(
                  item.index, item.word
              )) begin
            overwritten = 1'b1;
          end

          // Settle first, so that a scrub correction written back before its report is classed
          if (overwritten) begin
            detected = 1'b1;
            settle   = 0;
          end
          if (srr_tb_top.cycle - start > 64'(CheckpointWindow)) break;
        end
        SITE_REGISTER: begin
          // The retirement that reads a flipped register can also write it, and every
          // retirement reads and writes the PC, so a cleared mark with a parity error is a read
          if (!register_corrupt(item.core, item.index)) begin
            if (core_parity_errors(item.core) == parity_errors) begin
              dead = 1'b1;
              break;
            end
            detected = 1'b1;
            settle   = 0;
            continue;
          end

          // Undo an upset that no instruction read in the window, so that a late read cannot
          // be taken for the next injection
          if (srr_tb_top.cycle - start > 64'(RegisterWindow)) begin
            if (item.core == 0) begin
              srr_tb_top.u_core0.repair_register_bits(int'(item.index), item.mask[31:0]);
            end else begin
              srr_tb_top.u_core1.repair_register_bits(int'(item.index), item.mask[31:0]);
            end
            @(negedge srr_tb_top.clk);
            dead = 1'b1;
            break;
          end
        end
        default: begin
          if (srr_tb_top.cycle - start > 64'(CommitWindow)) break;
        end
      endcase
      if (srr_tb_top.cycle - start > 64'(EntryWindow) ||
          (srr_tb_top.at_halt & srr_tb_top.running_cores()) == srr_tb_top.running_cores()) begin
        if (item.site == SITE_REGISTER && register_corrupt(item.core, item.index)) begin
          if (item.core == 0) begin
            srr_tb_top.u_core0.repair_register_bits(int'(item.index), item.mask[31:0]);
          end else begin
            srr_tb_top.u_core1.repair_register_bits(int'(item.index), item.mask[31:0]);
          end
          @(negedge srr_tb_top.clk);
          dead = 1'b1;
        end
        break;
      end
    end

    // Read the log and decide
    escalated = srr_tb_top.reset_request;
    rolled = discard_seen[item.ctx];
    srr_tb_top.reg_read(RegErrInfo, info);
    srr_tb_top.reg_read(RegErrAddr, error_address);
    srr_tb_top.reg_read(RegIrqStatus, irq_status);
    stop = escalated;
    if (dead && item.site inside {SITE_JOURNAL_WORD, SITE_JOURNAL_TAG}) begin
      outcome = OUTCOME_DEAD;
      if (escalated || rolled || info[31]) begin
        srr_tb_top.error($sformatf(
                         "campaign: %s, ERR_INFO %08x, %s, but the block never saw the upset",
                         describe(
                             item
                         ),
                         info,
                         escalated ? "escalated" : rolled ? "rolled back" : "error logged"
                         ));
      end
    end else if (escalated) begin
      outcome = OUTCOME_ESCALATED;
    end else if (rolled) begin
      outcome = OUTCOME_ROLLED_BACK;
    end else if (info[31]) begin
      outcome = OUTCOME_CORRECTED;
    end else if (dead || overwritten) begin
      outcome = OUTCOME_DEAD;
    end else begin
      outcome = OUTCOME_MASKED;
    end
    if (!outcome_allowed(item, outcome, info, reason)) begin
      srr_tb_top.error($sformatf(
                       "campaign: %s %s, ERR_INFO %08x, ERR_ADDR %08x, not allowed: %s",
                       describe(
                           item
                       ),
                       outcome_name(
                           outcome
                       ),
                       info,
                       error_address,
                       reason
                       ));
    end
    if (item.site == SITE_JOURNAL_WORD) begin
      srr_tb_top.u_sites.unwatch_journal_word();
    end

    // Wrong data seen by the reference model makes a miss, whatever the block did afterwards
    if (srr_tb_top.u_model.error_count() != model_errors) begin
      srr_tb_top.error($sformatf(
                       "campaign: missed %s, classed %s, ERR_INFO %08x, after the reference model saw wrong data",
                       describe(
                           item
                       ),
                       outcome_name(
                           outcome
                       ),
                       info
                       ));
      outcome = OUTCOME_MISSED;
      missed_in_round++;
    end else if (outcome == OUTCOME_MASKED) begin
      srr_tb_top.note($sformatf("campaign: masked %s", describe(item)));
      masked_in_round.push_back(item);
    end else begin
      srr_tb_top.note(
          $sformatf("campaign: %s %s, ERR_INFO %08x", outcome_name(outcome), describe(item), info));
    end

    // Re-arm the log and the interrupt status for the next injection
    if (!escalated) begin
      srr_tb_top.reg_write(RegErrInfo, ErrInfoValid);
      srr_tb_top.reg_write(RegIrqStatus, IrqRollback | IrqCorrected);
    end
  endtask

  // Final registers and golden data; registers flipped and never read again are left out
  task automatic compare_final(output int unsigned mismatches);
    logic [31:0] value;
    mismatches = 0;
    for (int core = 0; core < NumCores; core++) begin
      int unsigned slot;
      if (!srr_tb_top.core_runs(core)) begin
        continue;
      end
      slot = srr_tb_top.program_of(core);
      for (int index = 0; index < 32; index++) begin
        value = (core == 0) ? srr_tb_top.u_core0.get_register(index) :
            srr_tb_top.u_core1.get_register(index);
        if (value !== srr_tb_top.golden_regs[slot][index] && !register_corrupt(core, index)) begin
          mismatches++;
          srr_tb_top.note($sformatf(
                          "campaign: core%0d register %0d is %08x, golden %08x",
                          core,
                          index,
                          value,
                          srr_tb_top.golden_regs[slot][index]
                          ));
        end
      end
      if (slot == 0) begin
        foreach (srr_tb_top.golden_mem0[key]) begin
          if (srr_tb_top.u_mem.read_word(key) !== srr_tb_top.golden_mem0[key]) begin
            mismatches++;
          end
        end
      end else begin
        foreach (srr_tb_top.golden_mem1[key]) begin
          if (srr_tb_top.u_mem.read_word(key) !== srr_tb_top.golden_mem1[key]) begin
            mismatches++;
          end
        end
      end
    end
  endtask

  function automatic void count(input injection_t item, input outcome_e outcome);
    counts[item.site][outcome]++;
    if (outcome != OUTCOME_DEAD) begin
      injections_done++;
    end
  endfunction

  // One program run with injections about one per epoch, or with a single one
  task automatic run_round(input int unsigned round, input int unsigned limit, input bit single);
    srr_mode_e mode;
    int unsigned first;
    int unsigned interval;
    int unsigned injected;
    int unsigned mismatches;
    bit finished;
    bit stop;
    bit replace;
    string program_names[4] = '{"sort", "crc", "matmul", "list"};

    mode = srr_mode_e'(round % 2);
    first = (round / 2) % 4;
    interval = 256;
    srr_tb_top.u_tests.prepare(mode, program_names[first], program_names[(first+1)%4], interval);
    srr_tb_top.u_mem.set_read_latency(draw_range(1, 6), draw_range(6, 30));
    srr_tb_top.u_mem.set_write_latency(draw_range(1, 40));
    srr_tb_top.u_mem.set_write_outstanding(draw_range(2, 8));
    srr_tb_top.u_mem.set_ready_percent(draw_range(40, 100));
    srr_tb_top.note($sformatf(
                    "campaign: round %0d, %s mode, %s, %0d injections done",
                    round,
                    (mode == MODE_SPLIT) ? "split" : "lockstep",
                    srr_tb_top.program_file[0],
                    injections_done
                    ));
    srr_tb_top.boot();
    srr_tb_top.reg_write(RegIrqEnable, IrqWatched);
    masked_in_round.delete();
    missed_in_round = 0;

    injected = 0;
    finished = 1'b0;
    stop = 1'b0;
    replace = 1'b0;
    fork
      begin
        while ((srr_tb_top.at_halt & srr_tb_top.running_cores()) != srr_tb_top.running_cores() &&
               !stop && !srr_tb_top.reset_request) begin
          @(posedge srr_tb_top.clk);
        end
        finished = 1'b1;
      end
      begin
        srr_tb_top.wait_cycles(400);
        while (!finished && !stop && injections_done < limit && !(single && injected > 0)) begin
          injection_t item;
          outcome_e   outcome;
          // A dead upset left nothing behind, so its replacement needs no gap
          if (!replace) begin
            srr_tb_top.wait_cycles(draw_range(interval / 2, 3 * interval / 2));
          end
          @(negedge srr_tb_top.clk);
          if (finished || srr_tb_top.reset_request) begin
            break;
          end

          // Inject only with the log and the interrupt status clear
          if (srr_tb_top.irq) begin
            srr_tb_top.reg_write(RegErrInfo, ErrInfoValid);
            srr_tb_top.reg_write(RegIrqStatus, IrqRollback | IrqCorrected);
            continue;
          end
          choose_site(item);
          item.number = injections_done + 1;
          item.cycle = srr_tb_top.cycle;
          item.mode = (mode == MODE_SPLIT) ? "split" : "lockstep";
          item.program_name = program_names[first];
          apply(item);
          classify(item, outcome, stop);
          count(item, outcome);
          replace = outcome == OUTCOME_DEAD;
          if (outcome != OUTCOME_DEAD) begin
            injected++;
          end
        end
      end
    join

    // An escalated round ends here; the next round resets the block
    if (srr_tb_top.reset_request) begin
      srr_tb_top.note($sformatf(
                      "campaign: round %0d escalated after %0d injections", round, injected));
      return;
    end
    srr_tb_top.quiesce();
    compare_final(mismatches);
    if (mismatches != 0) begin
      if (masked_in_round.size() == 0 && missed_in_round == 0) begin
        srr_tb_top.error($sformatf(
                         "campaign: round %0d ends with %0d mismatches and no undetected upset",
                         round,
                         mismatches
                         ));
      end
      foreach (masked_in_round[index]) begin
        counts[masked_in_round[index].site][OUTCOME_MASKED]--;
        counts[masked_in_round[index].site][OUTCOME_MISSED]++;
        srr_tb_top.error($sformatf("campaign: missed %s", describe(masked_in_round[index])));
      end
    end
    srr_tb_top.note(
        $sformatf(
        "campaign: round %0d ends with %0d injections, %0d mismatches", round, injected, mismatches
        ));
  endtask

  task automatic report();
    longint unsigned total;
    longint unsigned caught;
    longint unsigned outcome_total[NumOutcomes];
    for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
      outcome_total[outcome] = 0;
    end
    for (int site = 0; site < NumSites; site++) begin
      string line;
      line = $sformatf("campaign: site %-16s", site_name(site_e'(site)));
      for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
        line = {
          line, $sformatf(" %s %0d,", outcome_name(outcome_e'(outcome)), counts[site][outcome])
        };
        outcome_total[outcome] += counts[site][outcome];
      end
      $display("%s", line);
    end
    caught = outcome_total[OUTCOME_CORRECTED] + outcome_total[OUTCOME_ROLLED_BACK] +
        outcome_total[OUTCOME_ESCALATED];
    total = caught + outcome_total[OUTCOME_MASKED] + outcome_total[OUTCOME_MISSED];
    $display(
        "campaign: total %0d corrected %0d rolled_back %0d escalated %0d masked %0d missed %0d dead %0d",
        total, outcome_total[OUTCOME_CORRECTED], outcome_total[OUTCOME_ROLLED_BACK],
        outcome_total[OUTCOME_ESCALATED], outcome_total[OUTCOME_MASKED],
        outcome_total[OUTCOME_MISSED], outcome_total[OUTCOME_DEAD]);
    if (total != 0) begin
      $display("campaign: %.3f%% corrected, rolled back or escalated", 100.0 * caught / total);
    end
  endtask

  // Campaign test: +injections=N in all, the first +single_runs=K rounds with one each
  task automatic run();
    int unsigned limit;
    int unsigned single_runs;
    int unsigned round;
    if (!$value$plusargs("injections=%d", limit)) limit = 100;
    if (!$value$plusargs("single_runs=%d", single_runs)) single_runs = 2;
    random_state = srr_tb_top.seed * 32'h9E37_79B9 + 32'd17;
    if (random_state == 0) begin
      random_state = 32'd1;
    end
    for (int site = 0; site < NumSites; site++) begin
      for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
        counts[site][outcome] = 0;
      end
    end
    injections_done = 0;
    round = srr_tb_top.seed % 8;
    for (int index = 0; injections_done < limit && index < int'(4 * limit + 16); index++) begin
      run_round(round, limit, index < int'(single_runs));
      round++;
    end
    report();
  endtask

  initial begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      last_vp_cycle[ctx] = 0;
      last_system_cycle[ctx] = 0;
      rollbacks_since_vp[ctx] = 0;
      discard_seen[ctx] = 1'b0;
      validate_seen[ctx] = 1'b0;
    end
  end

endmodule
