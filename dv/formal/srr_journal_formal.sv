// Journal ownership of open words

`include "srr_formal_defs.svh"

module srr_journal_formal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = 4,
    parameter bit          SplitMode    = 1'b0,
    parameter bit          OneStorePort = 1'b0
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input srr_mode_e                           mode_i,
    input logic      [OccupancyWidth-1:0]      watermark_i,
    input logic      [      NumCores-1:0]      req_valid_i,
    input logic      [      NumCores-1:0]      req_write_i,
    input logic      [               1:0]      device_word_i,
    input logic      [      NumCores-1:0]      req_word_i,
    input srr_strb_t [      NumCores-1:0]      req_strb_i,
    input logic      [      NumCores-1:0]      reserve_i,
    input logic                                lookup_ready_i,
    input logic      [      NumBanks-1:0]      forward_read_valid_i,
    input srr_slot_t [      NumBanks-1:0]      forward_read_slot_i,
    input logic      [  JournalDepth-1:0]      slot_hold_i,
    input logic      [      NumBanks-1:0]      drain_read_valid_i,
    input srr_slot_t [      NumBanks-1:0]      drain_read_slot_i,
    input logic      [   NumContexts-1:0]      free_valid_i,
    input logic      [   NumContexts-1:0][2:0] free_count_i,
    input logic      [   NumContexts-1:0]      validate_i,
    input logic      [   NumContexts-1:0]      discard_i
);

  localparam int unsigned SlotBits = $clog2(JournalDepth);
  localparam srr_mode_e Mode = SplitMode ? MODE_SPLIT : MODE_LOCKSTEP;
  localparam int unsigned OwedWidth = $clog2(PortQueueDepth + 1);
  localparam int unsigned NumWords = 2;
  localparam int unsigned CountWidth = 4;

  srr_config_t                                    cfg;
  srr_mem_req_t [    NumCores-1:0]                port_req;
  logic         [    NumCores-1:0]                port_ready;
  logic         [    NumCores-1:0]                store_space;
  logic         [    NumCores-1:0]                core_ring;
  logic         [    NumCores-1:0]                dispatch_store;
  logic         [    NumCores-1:0][OwedWidth-1:0] owed_q;
  logic         [    NumCores-1:0]                device_held_q;
  logic         [    NumCores-1:0]                dispatch_device;
  srr_tag_t     [JournalDepth-1:0]                tags;
  srr_ring_t    [ NumContexts-1:0]                rings;
  logic         [ NumContexts-1:0]                free_hold;
  logic         [ NumContexts-1:0]                insert_idle;
  logic         [ NumContexts-1:0]                decode_busy;
  logic         [ NumContexts-1:0]                ports_idle;
  logic         [ NumContexts-1:0]                ring_active;
  logic         [ NumContexts-1:0]                squash_q;

  // Word addresses 0 and 1 and a zero data word are enough for two stores to meet
  for (genvar core = 0; core < NumCores; core++) begin : g_request
    assign port_req[core] = '{
            write: req_write_i[core],
            device: device_word_i[req_word_i[core]],
            word_addr: WordAddrWidth'(req_word_i[core]),
            data: '0,
            strb: req_strb_i[core]
        };
    assign core_ring[core] = (mode_i == MODE_SPLIT) ? 1'(core) : 1'b0;
    assign dispatch_store[core] = req_valid_i[core] && req_write_i[core] && port_ready[core];
    assign dispatch_device[core] = dispatch_store[core] && device_word_i[req_word_i[core]];
  end

  always_comb begin
    cfg = '0;
    cfg.mode = mode_i;
    cfg.watermark = watermark_i;
  end

  srr_journal #(
      .JournalDepth(JournalDepth)
  ) u_journal (
      .clk_i                            (clk_i),
      .rst_ni                           (rst_ni),
      .cfg_i                            (cfg),
      .port_journal_req_valid_i         (req_valid_i),
      .port_journal_req_i               (port_req),
      .journal_port_req_ready_o         (port_ready),
      .journal_port_store_space_o       (store_space),
      .port_journal_store_reserve_i     (reserve_i),
      .journal_forward_lookup_valid_o   (),
      .journal_forward_lookup_o         (),
      .journal_forward_lookup_match_o   (),
      .journal_forward_closing_o        (),
      .forward_journal_lookup_ready_i   (lookup_ready_i),
      .forward_journal_read_valid_i     (forward_read_valid_i),
      .forward_journal_read_slot_i      (forward_read_slot_i),
      .journal_forward_read_grant_o     (),
      .journal_forward_read_data_valid_o(),
      .journal_forward_read_code_o      (),
      .forward_journal_slot_hold_i      (slot_hold_i),
      .drain_journal_read_valid_i       (drain_read_valid_i),
      .drain_journal_read_slot_i        (drain_read_slot_i),
      .journal_drain_read_grant_o       (),
      .journal_drain_read_data_valid_o  (),
      .journal_drain_read_code_o        (),
      .drain_journal_free_valid_i       (free_valid_i),
      .drain_journal_free_count_i       (free_count_i),
      .journal_drain_free_hold_o        (free_hold),
      .journal_tags_o                   (tags),
      .journal_rings_o                  (rings),
      .seq_journal_validate_i           (validate_i),
      .seq_journal_discard_i            (discard_i),
      .journal_seq_insert_idle_o        (insert_idle),
      .journal_seq_decode_busy_o        (decode_busy),
      .journal_seq_watermark_o          (),
      .journal_seq_empty_o              (),
      .journal_seq_error_o              (),
      .apb_journal_selftest_i           ('0),
      .journal_apb_selftest_merge_o     (),
      .journal_apb_selftest_repair_o    (),
      .apb_journal_tag_start_i          (1'b0),
      .journal_apb_tag_status_o         (),
      .journal_apb_occupancy_o          ()
  );

  // Count the stores each port has reserved and not yet handed to the journal. A squash of the
  // context empties the port queue in the discard cycle.
  for (genvar core = 0; core < NumCores; core++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[core] <= '0;
      end else if (discard_i[core_ring[core]]) begin
        owed_q[core] <= '0;
      end else begin
        owed_q[core] <= owed_q[core] + OwedWidth'(reserve_i[core]) -
            OwedWidth'(dispatch_store[core]);
      end
    end

    // Hold stores behind an open device store until its VP or discard
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        device_held_q[core] <= 1'b0;
      end else if (validate_i[core_ring[core]] || discard_i[core_ring[core]]) begin
        device_held_q[core] <= 1'b0;
      end else if (dispatch_device[core]) begin
        device_held_q[core] <= 1'b1;
      end
    end
  end

  for (genvar ring = 0; ring < NumContexts; ring++) begin : g_context
    assign ring_active[ring] = (mode_i == MODE_SPLIT) || (ring == 0);

    // Keep the ports of a discarded ring squashed until the journal has applied the discard.
    // The squash of a rollback lasts until the restart, far longer.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        squash_q[ring] <= 1'b0;
      end else begin
        squash_q[ring] <= discard_i[ring] || (squash_q[ring] && u_journal.discard_pending_q[ring]);
      end
    end
    assign ports_idle[ring] = (core_ring[0] != 1'(ring) || owed_q[0] == '0) &&
        (core_ring[1] != 1'(ring) || owed_q[1] == '0);
  end

  // Keep to what the ports and the sequencer promise the journal
`ifdef FORMAL
  logic mode_first_q = 1'b1;
  logic [1:0] device_word_held_q;

  always_ff @(posedge clk_i) begin
    mode_first_q <= 1'b0;
    device_word_held_q <= device_word_i;
  end

  // The mode and the device regions change only in the configuration window, with the journal
  // empty, so each task proves one mode and holds the regions for the whole trace
  always_comb begin
    assume (mode_i == Mode);
    if (!mode_first_q) begin
      assume (device_word_i == device_word_held_q);
    end
    for (int core = 0; core < int'(NumCores); core++) begin
      // A port reserves with space only, keeps its queue depth and is silent while squashed
      assume (!reserve_i[core] || (store_space[core] && !discard_i[core_ring[core]] &&
                                   !squash_q[core_ring[core]] &&
                                   owed_q[core] != OwedWidth'(PortQueueDepth)));
      assume (!req_valid_i[core] || !squash_q[core_ring[core]]);
      assume (!(req_valid_i[core] && req_write_i[core]) || owed_q[core] != '0);
      // No store is accepted behind an open device store
      assume (!(req_valid_i[core] && req_write_i[core] && device_word_i[req_word_i[core]]) ||
              (owed_q[core] == OwedWidth'(1) && !reserve_i[core]));
      assume (!reserve_i[core] || !device_held_q[core]);
      // The wrap task keeps core 1 silent and sends stores only, to reach a wrapped ring sooner
      assume (!OneStorePort || core == 0 || (!req_valid_i[core] && !reserve_i[core]));
      assume (!OneStorePort || !req_valid_i[core] || req_write_i[core]);
      // In lockstep core 1's requests are compared, not served
      assume (mode_i == MODE_SPLIT || core == 0 || (!req_valid_i[core] && !reserve_i[core]));
    end
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      assume (forward_read_slot_i[bank][0] == 1'(bank) &&
              forward_read_slot_i[bank] < SlotWidth'(JournalDepth));
      assume (drain_read_slot_i[bank][0] == 1'(bank) &&
              drain_read_slot_i[bank] < SlotWidth'(JournalDepth));
    end
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      // The drain frees validated entries at the head, up to one burst
      assume (!free_valid_i[ring] || (free_count_i[ring] != '0 &&
              free_count_i[ring] <= 3'(DrainBurstMax) && !free_hold[ring] &&
              OccupancyWidth'(free_count_i[ring]) <= rings[ring].validated_count));
      // A VP needs every store decided and no open decode, and never meets a discard
      assume (!validate_i[ring] || (ports_idle[ring] && insert_idle[ring] &&
                                    !decode_busy[ring] && !discard_i[ring] && !squash_q[ring]));
      assume (ring_active[ring] || (!validate_i[ring] && !discard_i[ring]));
    end
  end
`endif

  // Count the open entries and the allocating stores of every word per ring
  logic [NumContexts-1:0][NumWords-1:0][CountWidth-1:0] owners;
  logic [NumContexts-1:0][NumWords-1:0][CountWidth-1:0] open_entries;
  logic [NumContexts-1:0][NumWords-1:0]                 validated_words;
  logic                                                 owners_ok;
  logic                                                 open_beside_validated;

  always_comb begin
    owners = '0;
    open_entries = '0;
    validated_words = '0;
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      logic ring;
      ring = (mode_i == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
      if (tags[slot].written && !tags[slot].validated) begin
        open_entries[ring][tags[slot].word_addr[0]] += 1'b1;
        owners[ring][tags[slot].word_addr[0]] += 1'b1;
      end
      if (tags[slot].written && tags[slot].validated) begin
        validated_words[ring][tags[slot].word_addr[0]] = 1'b1;
      end
    end
    if (u_journal.u_insert.select_q.valid && u_journal.u_insert.select_q.allocate) begin
      owners[u_journal.u_insert.select_q.ring][u_journal.u_insert.select_q.info.word_addr[0]] += 1'b1;
    end
    if (u_journal.u_insert.read_q.valid && u_journal.u_insert.read_q.allocate) begin
      owners[u_journal.u_insert.read_q.ring][u_journal.u_insert.read_q.info.word_addr[0]] += 1'b1;
    end
    if (u_journal.u_insert.merge_q.valid && u_journal.u_insert.merge_q.allocate) begin
      owners[u_journal.u_insert.merge_q.ring][u_journal.u_insert.merge_q.info.word_addr[0]] += 1'b1;
    end
    if (u_journal.write_q.valid && u_journal.write_q.allocate) begin
      owners[u_journal.write_q.ring][u_journal.write_q.info.word_addr[0]] += 1'b1;
    end
    owners_ok = 1'b1;
    open_beside_validated = 1'b0;
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      for (int word = 0; word < int'(NumWords); word++) begin
        if (owners[ring][word] > CountWidth'(1)) begin
          owners_ok = 1'b0;
        end
        if (open_entries[ring][word] == CountWidth'(1) && validated_words[ring][word]) begin
          open_beside_validated = 1'b1;
        end
      end
    end
  end

  `SRR_RESET_FIRST(clk_i, rst_ni)

  `SRR_PROVE(journal_one_owner_per_word, clk_i, rst_ni, owners_ok)
  // Reach the meetings the proof is about
  `SRR_REACH(journal_open_beside_validated, clk_i, rst_ni, open_beside_validated)

  `SRR_REACH(journal_coalesce_open, clk_i, rst_ni,
             u_journal.match_store_go && u_journal.u_insert.use_open)
  `SRR_REACH(journal_coalesce_inflight, clk_i, rst_ni,
             u_journal.match_store_go && u_journal.u_insert.use_base)
  `SRR_REACH(journal_discard_behind_close, clk_i, rst_ni, u_journal.discard_pending_q != '0)

  // Find an open entry in a slot reused after its ring wrapped
  if (OneStorePort) begin : g_wrap
    `SRR_REACH(journal_open_after_wrap, clk_i, rst_ni,
               rings[0].count != rings[0].validated_count &&
               OccupancyWidth'(rings[0].head) + rings[0].count >
               OccupancyWidth'(SplitMode ? JournalDepth / NumBanks : JournalDepth))
  end

endmodule
