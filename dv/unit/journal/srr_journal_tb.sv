// Store journal unit testbench

module srr_journal_tb;
  import srr_pkg::*;

  parameter int unsigned JournalDepth = srr_pkg::JournalEntries;

  localparam int unsigned DeviceWords = 3;
  localparam int unsigned LookupDepth = 2;
  localparam int unsigned TagBits = TagInfoWidth + TagCheckWidth;
  localparam int unsigned WatermarkReset = 'h60;
  localparam int unsigned MaxWatermark = 128;

  typedef struct {
    logic           write;
    logic           device;
    srr_word_addr_t word_addr;
    srr_word_t      data;
    srr_strb_t      strb;
  } request_t;

  typedef struct {
    srr_load_lookup_t        lookup;
    logic [JournalDepth-1:0] match;
    logic                    ring;
    srr_word_t               expected;
  } load_t;

  // Clock, reset and the device under test
  logic clk = 1'b0;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  srr_config_t                                 cfg;
  logic              [      NumCores-1:0]      port_valid;
  srr_mem_req_t      [      NumCores-1:0]      port_req;
  logic              [      NumCores-1:0]      port_ready;
  logic              [      NumCores-1:0]      store_space;
  logic              [      NumCores-1:0]      store_reserve;
  logic                                        lookup_valid;
  srr_load_lookup_t                            lookup;
  logic              [  JournalDepth-1:0]      lookup_match;
  logic                                        lookup_ready;
  logic              [      NumBanks-1:0]      forward_read_valid;
  srr_slot_t         [      NumBanks-1:0]      forward_read_slot;
  logic              [      NumBanks-1:0]      forward_read_grant;
  logic              [      NumBanks-1:0]      forward_read_data_valid;
  srr_journal_code_t [      NumBanks-1:0]      forward_read_code;
  logic              [  JournalDepth-1:0]      slot_hold;
  logic              [      NumBanks-1:0]      drain_read_valid;
  srr_slot_t         [      NumBanks-1:0]      drain_read_slot;
  logic              [      NumBanks-1:0]      drain_read_grant;
  logic              [      NumBanks-1:0]      drain_read_data_valid;
  srr_journal_code_t [      NumBanks-1:0]      drain_read_code;
  logic              [   NumContexts-1:0]      free_valid;
  logic              [   NumContexts-1:0][2:0] free_count;
  logic              [   NumContexts-1:0]      free_hold;
  srr_tag_t          [  JournalDepth-1:0]      tags;
  srr_ring_t         [   NumContexts-1:0]      rings;
  logic              [   NumContexts-1:0]      validate;
  logic              [   NumContexts-1:0]      discard;
  logic              [   NumContexts-1:0]      insert_idle;
  logic              [   NumContexts-1:0]      decode_busy;
  logic              [   NumContexts-1:0]      watermark;
  logic              [   NumContexts-1:0]      empty;
  logic              [   NumContexts-1:0]      settled;
  srr_error_t        [   NumContexts-1:0]      errors;
  logic              [OccupancyWidth-1:0]      occupancy;

  // A VP may leave decided stores in the insert pipeline, which close the epoch when they land, so
  // the ring checks wait for the in-flight table of the ring to empty
  assign settled = ~dut.inflight_ring_busy & ~dut.validate_pending_q;

  srr_journal #(
      .JournalDepth(JournalDepth)
  ) dut (
      .clk_i                            (clk),
      .rst_ni                           (rst_n),
      .cfg_i                            (cfg),
      .port_journal_req_valid_i         (port_valid),
      .port_journal_req_i               (port_req),
      .journal_port_req_ready_o         (port_ready),
      .journal_port_store_space_o       (store_space),
      .port_journal_store_reserve_i     (store_reserve),
      .journal_forward_lookup_valid_o   (lookup_valid),
      .journal_forward_lookup_o         (lookup),
      .journal_forward_lookup_match_o   (lookup_match),
      .journal_forward_closing_o        (),
      .forward_journal_lookup_ready_i   (lookup_ready),
      .forward_journal_read_valid_i     (forward_read_valid),
      .forward_journal_read_slot_i      (forward_read_slot),
      .journal_forward_read_grant_o     (forward_read_grant),
      .journal_forward_read_data_valid_o(forward_read_data_valid),
      .journal_forward_read_code_o      (forward_read_code),
      .forward_journal_slot_hold_i      (slot_hold),
      .drain_journal_read_valid_i       (drain_read_valid),
      .drain_journal_read_slot_i        (drain_read_slot),
      .journal_drain_read_grant_o       (drain_read_grant),
      .journal_drain_read_data_valid_o  (drain_read_data_valid),
      .journal_drain_read_code_o        (drain_read_code),
      .drain_journal_free_valid_i       (free_valid),
      .drain_journal_free_count_i       (free_count),
      .journal_drain_free_hold_o        (free_hold),
      .journal_tags_o                   (tags),
      .journal_rings_o                  (rings),
      .seq_journal_validate_i           (validate),
      .seq_journal_discard_i            (discard),
      .journal_seq_insert_idle_o        (insert_idle),
      .journal_seq_decode_busy_o        (decode_busy),
      .journal_seq_watermark_o          (watermark),
      .journal_seq_empty_o              (empty),
      .journal_seq_error_o              (errors),
      .journal_apb_occupancy_o          (occupancy),
      .apb_journal_selftest_i           ('0),
      .journal_apb_selftest_merge_o     (),
      .journal_apb_selftest_repair_o    (),
      .apb_journal_tag_start_i          (1'b0),
      .journal_apb_tag_status_o         ()
  );

  // Reference model of the rings, indexed by ring position
  logic model_written[NumContexts][JournalDepth];
  logic model_validated[NumContexts][JournalDepth];
  logic model_device[NumContexts][JournalDepth];
  logic model_newer_open[NumContexts][JournalDepth];
  logic model_newer_validated[NumContexts][JournalDepth];
  srr_word_addr_t model_word_addr[NumContexts][JournalDepth];
  srr_strb_t model_mask[NumContexts][JournalDepth];
  srr_word_t model_data[NumContexts][JournalDepth];
  int unsigned model_head[NumContexts];
  int unsigned model_start[NumContexts];
  int unsigned model_tail[NumContexts];
  int unsigned model_count[NumContexts];
  int unsigned model_validated_count[NumContexts];

  // Program-order image of each ring, and the image at the last validation point
  srr_word_t image_current[NumContexts][srr_word_addr_t];
  srr_word_t image_validated[NumContexts][srr_word_addr_t];
  srr_word_t memory[srr_word_addr_t];

  // Port, forwarding, drain and sequencer stand-ins
  request_t port_queue[NumCores][$];
  int unsigned port_load_out[NumCores];
  srr_word_t port_expected[NumCores][$];
  srr_word_addr_t port_owed_words[NumCores][$];
  srr_word_addr_t recent_words[NumContexts][$];
  load_t lookup_queue[$];
  load_t load;
  logic load_busy;
  logic load_squashed;
  logic load_reading[NumBanks];
  logic load_read_open[NumBanks];
  int unsigned load_reads_left;
  srr_word_t load_open_data;
  srr_word_t load_newest_data;
  srr_slot_t load_open_slot;
  srr_slot_t load_newest_slot;
  srr_strb_t load_open_lanes;
  srr_strb_t load_newest_lanes;
  srr_strb_t load_memory_lanes;
  logic load_planned;
  int unsigned load_delay;
  logic noise_request[NumBanks];
  logic noise_reading[NumBanks];
  logic load_open_pending;
  logic load_newest_pending;
  int unsigned drain_position[NumContexts];
  int unsigned drain_done[NumContexts];
  logic drain_reading;
  logic drain_noise_request[NumBanks];
  logic drain_noise_reading[NumBanks];
  logic drain_ring;
  logic drain_bank;

  // Run control and statistics
  int unsigned seed;
  int unsigned cycles;
  int unsigned failures;
  int unsigned stat_stores;
  int unsigned stat_loads;
  int unsigned stat_coalesced;
  int unsigned stat_merge_reads;
  int unsigned stat_loads_checked;
  int unsigned stat_drained;
  int unsigned stat_validates;
  int unsigned stat_discards;
  int unsigned stat_quiet_checks;
  int unsigned stat_full_cycles;
  int unsigned cover_wait_final;
  int unsigned cover_base_used;
  int unsigned cover_read_captured;
  int unsigned cover_hold_block;
  int unsigned cover_bypass;
  int unsigned cover_table_full;
  int unsigned cover_both_ports;
  logic generating;
  logic expect_errors;
  logic watermark_checked;
  logic [OccupancyWidth-1:0] previous_count[NumContexts];
  logic [OccupancyWidth-1:0] previous_validated_count[NumContexts];
  logic error_seen;
  srr_error_t error_first;
  logic skip_ring_checks;
  logic directed_validate;
  logic directed_discard;
  logic watermark_vp;
  request_t directed_queue[$];
  int directed_core;
  srr_slot_t inject_slot;
  int unsigned inject_bit;
  logic [TagBits-1:0] inject_mask;
  event inject_tag;
  event inject_address;
  logic free_block;
  logic directed_free;
  int unsigned held_free_cycles;
  logic trace;
  logic allow_discard;
  int unsigned validate_percent;
  int unsigned store_percent;
  int unsigned lookup_ready_percent;
  int unsigned drain_percent;
  int unsigned noise_percent;
  int unsigned delay_percent;
  int unsigned delay_length;
  int unsigned load_percent;
  logic relaxed;
  logic partial_only;
  int unsigned word_range;

  // Handshakes seen just before the clock edge
  logic [NumCores-1:0] seen_intake;
  logic seen_lookup;
  srr_load_lookup_t seen_lookup_load;
  logic [JournalDepth-1:0] seen_lookup_match;
  logic [NumBanks-1:0] seen_forward_grant;
  logic [NumBanks-1:0] seen_drain_grant;

  function automatic int unsigned ring_size();
    return (cfg.mode == MODE_SPLIT) ? JournalDepth / NumBanks : JournalDepth;
  endfunction

  function automatic logic core_ring(int core);
    return (cfg.mode == MODE_SPLIT) ? 1'(core) : 1'b0;
  endfunction

  function automatic srr_slot_t position_slot(logic ring, int unsigned position);
    return srr_ring_slot(cfg.mode, ring, SlotWidth'(position));
  endfunction

  function automatic srr_word_t memory_word(srr_word_addr_t word_addr);
    if (memory.exists(word_addr)) begin
      return memory[word_addr];
    end
    return {word_addr[13:0], 2'b01, word_addr[15:0]} ^ 32'h5a5a_0000;
  endfunction

  function automatic srr_word_t image_word(logic ring, srr_word_addr_t word_addr);
    if (image_current[ring].exists(word_addr)) begin
      return image_current[ring][word_addr];
    end
    return memory_word(word_addr);
  endfunction

  function automatic srr_word_t merge_bytes(srr_word_t old_word, srr_word_t new_word,
                                            srr_strb_t lanes);
    srr_word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = lanes[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return result;
  endfunction

  // Syndrome from the code rows, independent of the design's decoder
  function automatic logic [JournalCheckWidth-1:0] syndrome(srr_journal_code_t code);
    logic [ JournalInfoWidth-1:0] info;
    logic [JournalCheckWidth-1:0] result;
    info = code.info;
    for (int row = 0; row < int'(JournalCheckWidth); row++) begin
      result[row] = code.check[row] ^ (^(info & srr_hsiao_pkg::HsiaoJournalRows[row]));
    end
    return result;
  endfunction

  task automatic fail(string message);
    failures++;
    if (failures <= 20) begin
      $display("journal: ERROR at %0t: %s", $time, message);
    end
  endtask

  // Apply the model events of one ring
  task automatic model_validate(logic ring);
    for (int position = 0; position < int'(JournalDepth); position++) begin
      if (model_written[ring][position] && !model_validated[ring][position]) begin
        model_validated[ring][position] = 1'b1;
      end
      model_newer_validated[ring][position] |= model_newer_open[ring][position];
      model_newer_open[ring][position] = 1'b0;
    end
    model_start[ring] = model_tail[ring];
    model_validated_count[ring] = model_count[ring];
    image_validated[ring] = image_current[ring];
    stat_validates++;
  endtask

  task automatic model_discard(logic ring);
    for (int position = 0; position < int'(JournalDepth); position++) begin
      if (model_written[ring][position] && !model_validated[ring][position]) begin
        model_written[ring][position] = 1'b0;
      end
      model_newer_open[ring][position] = 1'b0;
    end
    model_tail[ring] = model_start[ring];
    model_count[ring] = model_validated_count[ring];
    image_current[ring] = image_validated[ring];
    stat_discards++;
  endtask

  task automatic model_free(logic ring, int unsigned amount);
    for (int index = 0; index < int'(amount); index++) begin
      int unsigned position;
      position = (model_head[ring] + index) % ring_size();
      if (!model_written[ring][position] || !model_validated[ring][position]) begin
        fail($sformatf("free of position %0d in ring %0d that is not validated", position, ring));
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (model_mask[ring][position][lane]) begin
          srr_word_t word;
          word = memory_word(model_word_addr[ring][position]);
          word[lane*8+:8] = model_data[ring][position][lane*8+:8];
          memory[model_word_addr[ring][position]] = word;
        end
      end
      model_written[ring][position] = 1'b0;
      model_validated[ring][position] = 1'b0;
      model_newer_open[ring][position] = 1'b0;
      model_newer_validated[ring][position] = 1'b0;
    end
    model_head[ring] = (model_head[ring] + amount) % ring_size();
    model_count[ring] -= amount;
    model_validated_count[ring] -= amount;
    stat_drained += amount;
  endtask

  task automatic model_store(logic ring, request_t request);
    int open_position;
    open_position = -1;
    for (int position = 0; position < int'(JournalDepth); position++) begin
      if (model_written[ring][position] && !model_validated[ring][position] &&
          model_word_addr[ring][position] == request.word_addr) begin
        if (open_position >= 0) begin
          fail($sformatf("model holds two open entries for word %h", request.word_addr));
        end
        open_position = position;
      end
    end

    if (!request.device && open_position >= 0) begin
      if ((model_mask[ring][open_position] & ~request.strb) != '0) begin
        stat_merge_reads++;
      end
      model_mask[ring][open_position] |= request.strb;
      model_data[ring][open_position] =
          merge_bytes(model_data[ring][open_position], request.data, request.strb);
      stat_coalesced++;
    end else begin
      int unsigned position;
      position = model_tail[ring];
      if (model_written[ring][position]) begin
        fail($sformatf("model ring %0d overflows at position %0d", ring, position));
      end
      for (int other = 0; other < int'(JournalDepth); other++) begin
        if (model_written[ring][other] && model_validated[ring][other] &&
            model_word_addr[ring][other] == request.word_addr) begin
          model_newer_open[ring][other] = 1'b1;
        end
      end
      model_written[ring][position] = 1'b1;
      model_validated[ring][position] = 1'b0;
      model_device[ring][position] = request.device;
      model_newer_open[ring][position] = 1'b0;
      model_newer_validated[ring][position] = 1'b0;
      model_word_addr[ring][position] = request.word_addr;
      model_mask[ring][position] = request.strb;
      model_data[ring][position] = merge_bytes('0, request.data, request.strb);
      model_tail[ring] = (model_tail[ring] + 1) % ring_size();
      model_count[ring]++;
    end

    if (!request.device) begin
      image_current[ring][request.word_addr] =
          merge_bytes(image_word(ring, request.word_addr), request.data, request.strb);
    end
    stat_stores++;
  endtask

  // Compare the tag array and pointers of a ring with the model
  task automatic check_ring(logic ring);
    int unsigned queued_stores;
    if (rings[ring].head != SlotWidth'(model_head[ring]) ||
        rings[ring].start != SlotWidth'(model_start[ring]) ||
        rings[ring].tail != SlotWidth'(model_tail[ring]) ||
        rings[ring].count != OccupancyWidth'(model_count[ring]) ||
        rings[ring].validated_count != OccupancyWidth'(model_validated_count[ring])) begin
      fail($sformatf(
           "ring %0d pointers %0d/%0d/%0d count %0d/%0d, model %0d/%0d/%0d %0d/%0d",
           ring,
           rings[ring].head,
           rings[ring].start,
           rings[ring].tail,
           rings[ring].count,
           rings[ring].validated_count,
           model_head[ring],
           model_start[ring],
           model_tail[ring],
           model_count[ring],
           model_validated_count[ring]
           ));
    end

    for (int position = 0; position < int'(ring_size()); position++) begin
      srr_tag_t tag;
      tag = tags[position_slot(ring, position)];
      if (tag.written != model_written[ring][position] ||
          tag.validated != model_validated[ring][position]) begin
        fail($sformatf(
             "ring %0d position %0d flags w%0d v%0d, model w%0d v%0d",
             ring,
             position,
             tag.written,
             tag.validated,
             model_written[ring][position],
             model_validated[ring][position]
             ));
      end else if (tag.written && (tag.word_addr != model_word_addr[ring][position] ||
                                   tag.mask != model_mask[ring][position] ||
                                   tag.device != model_device[ring][position] ||
                                   tag.newer_open != model_newer_open[ring][position] ||
                                   tag.newer_validated != model_newer_validated[ring][position])) begin
        fail($sformatf(
             "ring %0d position %0d tag %h/%b/%0d/%0d%0d, model %h/%b/%0d/%0d%0d",
             ring,
             position,
             tag.word_addr,
             tag.mask,
             tag.device,
             tag.newer_open,
             tag.newer_validated,
             model_word_addr[ring][position],
             model_mask[ring][position],
             model_device[ring][position],
             model_newer_open[ring][position],
             model_newer_validated[ring][position]
             ));
      end
    end

    queued_stores = 0;
    for (int core = 0; core < int'(NumCores); core++) begin
      if (core_ring(core) == ring) begin
        foreach (port_queue[core][index]) begin
          if (port_queue[core][index].write) begin
            queued_stores++;
          end
        end
      end
    end

    for (int core = 0; core < int'(NumCores); core++) begin
      if (core_ring(
              core
          ) == ring && store_space[core] != (model_count[ring] + queued_stores < ring_size())) begin
        fail($sformatf(
             "ring %0d space %0d with %0d entries and %0d reserved",
             ring,
             store_space[core],
             model_count[ring],
             queued_stores
             ));
      end
    end

    if (empty[ring] && (model_count[ring] != 0 || queued_stores != 0)) begin
      fail($sformatf("ring %0d empty with %0d entries", ring, model_count[ring]));
    end
    stat_quiet_checks++;
  endtask

  // A threshold above the ring size acts as the ring size
  function automatic int unsigned watermark_threshold();
    int unsigned threshold;
    threshold = (cfg.mode == MODE_SPLIT) ? int'(cfg.watermark) / 2 : int'(cfg.watermark);
    return (threshold > ring_size()) ? ring_size() : threshold;
  endfunction

  // Tell whether a load of the word is still owed an answer
  function automatic logic load_owed(int core, srr_word_addr_t word_addr);
    foreach (port_queue[core][index]) begin
      if (!port_queue[core][index].write && port_queue[core][index].word_addr == word_addr) begin
        return 1'b1;
      end
    end
    foreach (port_owed_words[core][index]) begin
      if (port_owed_words[core][index] == word_addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic srr_strb_t random_lanes(logic full_allowed);
    case ($urandom_range(
        full_allowed ? 3 : 2, 1
    ))
      3: return 4'b1111;
      2: return 4'b0011 << (2 * $urandom_range(1));
      default: return 4'b0001 << $urandom_range(3);
    endcase
  endfunction

  // Generate the next request of a core
  task automatic generate_request(int core);
    request_t request;
    logic     ring;
    int       kind;
    ring = core_ring(core);
    kind = $urandom_range(99);
    request.data = $urandom();
    if (port_queue[core].size() >= PortQueueDepth) begin
      return;
    end
    if (kind < int'(store_percent)) begin
      if (!store_space[core]) begin
        return;
      end
      request.write = 1'b1;
      request.device = 1'b0;
      request.word_addr = srr_word_addr_t'(32'h400 * (ring + 1) + $urandom_range(word_range - 1));
      request.strb = random_lanes(!partial_only);

      // Keep words with loads in flight untouched when stores may pass loads
      if (relaxed && load_owed(core, request.word_addr)) begin
        return;
      end

      // Send an occasional device store, at most one open per word
      if ($urandom_range(15) == 0) begin
        srr_word_addr_t device_word;
        logic           busy;
        device_word = srr_word_addr_t'(32'h4000 + 32'h10 * ring + $urandom_range(DeviceWords - 1));
        busy = 1'b0;
        for (int position = 0; position < int'(JournalDepth); position++) begin
          if (model_written[ring][position] && !model_validated[ring][position] &&
              model_word_addr[ring][position] == device_word) begin
            busy = 1'b1;
          end
        end
        foreach (port_queue[core][index]) begin
          if (port_queue[core][index].word_addr == device_word) begin
            busy = 1'b1;
          end
        end
        if (!busy) begin
          request.device = 1'b1;
          request.word_addr = device_word;
          request.strb = 4'b1111;
        end
      end
      store_reserve[core] = 1'b1;
      if (!request.device) begin
        recent_words[ring].push_back(request.word_addr);
        if (recent_words[ring].size() > 8) begin
          void'(recent_words[ring].pop_front());
        end
      end
    end else if (kind < int'(store_percent) + int'(load_percent)) begin
      request.write  = 1'b0;
      request.device = 1'b0;
      if (relaxed && recent_words[ring].size() != 0 && $urandom_range(3) != 0) begin
        request.word_addr = recent_words[ring][$urandom_range(recent_words[ring].size()-1)];
      end else begin
        request.word_addr = srr_word_addr_t'(32'h400 * (ring + 1) + $urandom_range(word_range - 1));
      end
      request.strb = random_lanes(1'b1);
    end else begin
      return;
    end
    port_queue[core].push_back(request);
  endtask

  // Process the events of the cycle that has just ended
  task automatic process_events();
    // Discard first: the journal drops whatever the ring handed over in that cycle
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (discard[ring]) begin
        model_discard(1'(ring));
        for (int core = 0; core < int'(NumCores); core++) begin
          if (core_ring(core) == 1'(ring)) begin
            port_queue[core].delete();
            port_expected[core].delete();
            port_owed_words[core].delete();
            port_load_out[core] = 0;
            seen_intake[core]   = 1'b0;
          end
        end
        for (int index = lookup_queue.size() - 1; index >= 0; index--) begin
          if (lookup_queue[index].ring == 1'(ring)) begin
            lookup_queue.delete(index);
          end
        end
        if (seen_lookup && core_ring(int'(seen_lookup_load.core)) == 1'(ring)) begin
          seen_lookup = 1'b0;
        end
        if (load_busy && load.ring == 1'(ring)) begin
          // Abandon reads not yet granted; granted ones still return their data
          load_squashed = 1'b1;
          load_open_pending = 1'b0;
          load_newest_pending = 1'b0;
          load_reads_left = int'(load_reading[0]) + int'(load_reading[1]);
        end
      end
    end

    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (validate[ring]) begin
        model_validate(1'(ring));
      end
      if (free_valid[ring]) begin
        model_free(1'(ring), int'(free_count[ring]));
        drain_done[ring] -= int'(free_count[ring]);
      end
    end

    // Take the request the journal accepted
    for (int core = 0; core < int'(NumCores); core++) begin
      if (seen_intake[core]) begin
        request_t request;
        request = port_queue[core].pop_front();
        if (trace) begin
          $display("%0t intake core %0d write %0d word %h strb %b data %h", $time, core,
                   request.write, request.word_addr, request.strb, request.data);
        end
        if (request.write) begin
          model_store(core_ring(core), request);
        end else begin
          port_expected[core].push_back(image_word(core_ring(core), request.word_addr));
          port_owed_words[core].push_back(request.word_addr);
          port_load_out[core]++;
          stat_loads++;
        end
      end
    end

    if (seen_lookup) begin
      load_t entry;
      if (trace) begin
        $display("%0t lookup core %0d word %h", $time, seen_lookup_load.core,
                 seen_lookup_load.word_addr);
      end
      entry.lookup = seen_lookup_load;
      entry.match  = seen_lookup_match;
      entry.ring   = core_ring(int'(seen_lookup_load.core));
      if (port_expected[seen_lookup_load.core].size() == 0) begin
        fail($sformatf(
             "lookup of %h from core %0d without a load",
             seen_lookup_load.word_addr,
             seen_lookup_load.core
             ));
        entry.expected = '0;
      end else begin
        entry.expected = port_expected[seen_lookup_load.core].pop_front();
      end
      lookup_queue.push_back(entry);
    end

    // Collect read data
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      if (forward_read_data_valid[bank] && noise_reading[bank]) begin
        noise_reading[bank] = 1'b0;
      end else if (forward_read_data_valid[bank]) begin
        if (!load_reading[bank]) begin
          fail($sformatf("forwarding data on bank %0d without a read", bank));
        end else begin
          load_reading[bank] = 1'b0;
          load_reads_left--;
          check_code(forward_read_code[bank], "forwarding");
          if (load_read_open[bank]) begin
            load_open_data = forward_read_code[bank].info.data;
          end else begin
            load_newest_data = forward_read_code[bank].info.data;
          end
        end
      end
      if (seen_forward_grant[bank] && noise_request[bank]) begin
        noise_reading[bank] = 1'b1;
      end else if (seen_forward_grant[bank]) begin
        load_reading[bank]   = 1'b1;
        load_read_open[bank] = load_open_pending && load_open_slot[0] == 1'(bank);
        if (load_read_open[bank]) begin
          load_open_pending = 1'b0;
        end else begin
          load_newest_pending = 1'b0;
        end
      end
      if (drain_read_data_valid[bank] && drain_noise_reading[bank]) begin
        drain_noise_reading[bank] = 1'b0;
      end else if (drain_read_data_valid[bank]) begin
        drain_collect(drain_read_code[bank]);
      end
      if (seen_drain_grant[bank] && drain_noise_request[bank]) begin
        drain_noise_reading[bank] = 1'b1;
      end else if (seen_drain_grant[bank]) begin
        drain_reading = 1'b1;
      end
    end
  endtask

  task automatic check_code(srr_journal_code_t code, string source);
    if (syndrome(code) != '0) begin
      fail($sformatf(
           "%s code word for %h has syndrome %h", source, code.info.word_addr, syndrome(code)));
    end
  endtask

  // Check one drained entry against the model
  task automatic drain_collect(srr_journal_code_t code);
    logic        ring;
    int unsigned position;
    srr_strb_t   mask;
    ring = drain_ring;
    position = drain_position[ring];
    mask = model_mask[ring][position];
    check_code(code, "drain");
    if (!model_written[ring][position] || !model_validated[ring][position]) begin
      fail($sformatf("drain read position %0d of ring %0d, not validated", position, ring));
    end else if (code.info.word_addr != model_word_addr[ring][position] ||
                 code.info.mask != mask || code.info.device != model_device[ring][position] ||
                 merge_bytes(
            '0, code.info.data, mask
        ) != merge_bytes(
            '0, model_data[ring][position], mask
        )) begin
      fail($sformatf(
           "drain ring %0d position %0d: %h/%b/%0d data %h, model %h/%b/%0d data %h",
           ring,
           position,
           code.info.word_addr,
           code.info.mask,
           code.info.device,
           code.info.data,
           model_word_addr[ring][position],
           mask,
           model_device[ring][position],
           model_data[ring][position]
           ));
    end
    drain_position[ring] = (position + 1) % ring_size();
    drain_done[ring]++;
    drain_reading = 1'b0;
  endtask

  // Plan and finish the load at the head of forwarding
  task automatic forward_step();
    logic      [JournalDepth-1:0] live;
    logic      [JournalDepth-1:0] open_hit;
    logic      [JournalDepth-1:0] newest_hit;
    logic      [JournalDepth-1:0] older_hit;
    srr_strb_t                    open_mask;
    srr_strb_t                    newest_mask;
    srr_strb_t                    older_mask;
    srr_strb_t                    needed;

    if (!load_busy && lookup_queue.size() != 0) begin
      load = lookup_queue.pop_front();
      load_busy = 1'b1;
      load_squashed = 1'b0;
      load_planned = 1'b0;
    end
    if (!load_busy) begin
      return;
    end

    if (load_squashed && load_reads_left == 0 && !load_open_pending && !load_newest_pending) begin
      load_busy = 1'b0;
      return;
    end

    if (!load_planned && !load_squashed) begin
      open_mask = '0;
      newest_mask = '0;
      older_mask = '0;
      load_open_slot = '0;
      load_newest_slot = '0;
      for (int slot = 0; slot < int'(JournalDepth); slot++) begin
        live[slot] = load.match[slot] && tags[slot].written;
        open_hit[slot] = live[slot] && !tags[slot].validated;
        newest_hit[slot] = live[slot] && tags[slot].validated && !tags[slot].newer_validated;
        older_hit[slot] = live[slot] && tags[slot].validated && tags[slot].newer_validated;
        if (open_hit[slot]) begin
          open_mask |= tags[slot].mask;
          load_open_slot = SlotWidth'(slot);
        end
        if (newest_hit[slot]) begin
          newest_mask |= tags[slot].mask;
          load_newest_slot = SlotWidth'(slot);
        end
        if (older_hit[slot]) begin
          older_mask |= tags[slot].mask;
        end
      end
      if ($countones(open_hit) > 1 || $countones(newest_hit) > 1) begin
        fail($sformatf(
             "load of %h matches %0d open and %0d newest validated entries",
             load.lookup.word_addr,
             $countones(
                 open_hit
             ),
             $countones(
                 newest_hit
             )
             ));
      end
      needed = load.lookup.lanes;
      load_open_lanes = needed & ~load.lookup.inflight_lanes & open_mask;
      load_newest_lanes = needed & ~load.lookup.inflight_lanes & ~open_mask & newest_mask;
      load_memory_lanes = needed & ~load.lookup.inflight_lanes & ~open_mask & ~newest_mask;
      if ((load_memory_lanes & older_mask) != '0) begin
        return;
      end
      load_open_pending = load_open_lanes != '0;
      load_newest_pending = load_newest_lanes != '0;
      load_reads_left = int'(load_open_pending) + int'(load_newest_pending);
      load_planned = 1'b1;
      load_delay = ($urandom_range(99) < delay_percent) ? $urandom_range(delay_length, 1) : 0;
    end

    // Keep the slots held for a while before reading them
    if (load_delay != 0) begin
      load_delay--;
      return;
    end

    if (load_planned && !load_squashed && load_reads_left == 0 && !load_open_pending &&
        !load_newest_pending) begin
      srr_word_t result;
      result = memory_word(load.lookup.word_addr);
      result = merge_bytes(result, load_newest_data, load_newest_lanes);
      result = merge_bytes(result, load_open_data, load_open_lanes);
      result = merge_bytes(result, load.lookup.inflight_data, load.lookup.inflight_lanes);
      if (merge_bytes(
              '0, result, load.lookup.lanes
          ) != merge_bytes(
              '0, load.expected, load.lookup.lanes
          )) begin
        fail($sformatf(
             "load of %h lanes %b returned %h, expected %h (in flight %b, open %b, newest %b)",
             load.lookup.word_addr,
             load.lookup.lanes,
             result,
             load.expected,
             load.lookup.inflight_lanes,
             load_open_lanes,
             load_newest_lanes
             ));
      end
      stat_loads_checked++;
      if (port_load_out[load.lookup.core] != 0) begin
        port_load_out[load.lookup.core]--;
        void'(port_owed_words[load.lookup.core].pop_front());
      end
      load_busy = 1'b0;
    end
  endtask

  // Drive the inputs for the next cycle
  task automatic drive_inputs();
    port_valid = '0;
    port_req = '0;
    store_reserve = '0;
    lookup_ready = 1'b0;
    forward_read_valid = '0;
    forward_read_slot = '0;
    drain_read_valid = '0;
    drain_read_slot = '0;
    free_valid = '0;
    free_count = '0;
    validate = '0;
    discard = '0;

    // Sequencer
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (ring == 0 || cfg.mode == MODE_SPLIT) begin
        if (directed_discard) begin
          discard[ring] = 1'b1;
        end else if (directed_validate) begin
          validate[ring] = insert_idle[ring] && !decode_busy[ring];
        end else if (watermark_vp) begin
          validate[ring] = watermark[ring] && insert_idle[ring] && !decode_busy[ring];
        end else if (allow_discard && generating && $urandom_range(999) < 4) begin
          discard[ring] = 1'b1;
        end else if (insert_idle[ring] && !decode_busy[ring] && $urandom_range(
                99
            ) < validate_percent) begin
          validate[ring] = 1'b1;
        end
      end
    end

    // Core ports
    for (int core = 0; core < int'(NumCores); core++) begin
      if (core == 0 || cfg.mode == MODE_SPLIT) begin
        if (generating && !discard[core_ring(core)]) begin
          generate_request(core);
        end else if (core == directed_core && directed_queue.size() != 0 &&
                     (store_space[core] || !directed_queue[0].write) &&
                     port_queue[core].size() < PortQueueDepth) begin
          store_reserve[core] = directed_queue[0].write;
          port_queue[core].push_back(directed_queue.pop_front());
        end
        if (port_queue[core].size() != 0 && $urandom_range(9) != 0) begin
          request_t request;
          request = port_queue[core][0];
          if (!(request.write && port_load_out[core] != 0 && !relaxed)) begin
            port_valid[core] = 1'b1;
            port_req[core].write = request.write;
            port_req[core].device = request.device;
            port_req[core].word_addr = request.word_addr;
            port_req[core].data = request.data;
            port_req[core].strb = request.strb;
          end
        end

        // Present no store in a VP cycle of its ring, as the sequencer's port condition ensures
        if (validate[core_ring(core)] && port_req[core].write) begin
          port_valid[core] = 1'b0;
        end
      end
    end

    // Forwarding
    lookup_ready = (lookup_queue.size() < LookupDepth) &&
        ($urandom_range(99) < lookup_ready_percent);
    slot_hold = '0;
    foreach (lookup_queue[index]) begin
      slot_hold |= lookup_queue[index].match;
    end
    if (load_busy && !load_squashed) begin
      slot_hold |= load.match;
    end
    noise_request = '{default: 1'b0};
    if (load_busy && load_planned && !load_squashed && load_delay == 0) begin
      if (load_open_pending && !load_reading[load_open_slot[0]]) begin
        forward_read_valid[load_open_slot[0]] = 1'b1;
        forward_read_slot[load_open_slot[0]]  = load_open_slot;
      end else if (load_newest_pending && !load_reading[load_newest_slot[0]]) begin
        forward_read_valid[load_newest_slot[0]] = 1'b1;
        forward_read_slot[load_newest_slot[0]]  = load_newest_slot;
      end
    end

    // Read random rows to compete for the banks
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      if (!forward_read_valid[bank] && !load_reading[bank] && !noise_reading[bank] &&
          $urandom_range(
              99
          ) < noise_percent) begin
        noise_request[bank] = 1'b1;
        forward_read_valid[bank] = 1'b1;
        forward_read_slot[bank] =
            SlotWidth'($urandom_range(JournalDepth / NumBanks - 1) * 2 + bank);
      end
    end

    // Drain
    if (drain_reading) begin
      drain_read_valid = '0;
    end else begin
      logic [NumContexts-1:0] ready;
      for (int ring = 0; ring < int'(NumContexts); ring++) begin
        ready[ring] = (ring == 0 || cfg.mode == MODE_SPLIT) &&
            drain_done[ring] < int'(rings[ring].validated_count) &&
            drain_done[ring] < model_validated_count[ring];
      end
      if (ready != '0 && $urandom_range(99) < drain_percent) begin
        srr_slot_t slot;
        drain_ring = ready[drain_ring^1'b1] ? drain_ring ^ 1'b1 : drain_ring;
        if (!ready[drain_ring]) begin
          drain_ring = !drain_ring;
        end
        slot = position_slot(drain_ring, drain_position[drain_ring]);
        drain_bank = slot[0];
        drain_read_valid[drain_bank] = 1'b1;
        drain_read_slot[drain_bank] = slot;
      end
    end
    drain_noise_request = '{default: 1'b0};
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      if (!drain_read_valid[bank] && !(drain_reading && drain_bank == 1'(bank)) &&
          !drain_noise_reading[bank] && $urandom_range(
              199
          ) < noise_percent) begin
        drain_noise_request[bank] = 1'b1;
        drain_read_valid[bank] = 1'b1;
        drain_read_slot[bank] = SlotWidth'($urandom_range(JournalDepth / NumBanks - 1) * 2 + bank);
      end
    end
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      // The drain keeps a free back while the journal holds it
      if (drain_done[ring] != 0 && free_hold[ring]) begin
        held_free_cycles++;
      end
      if (drain_done[ring] != 0 && !discard[ring] && !free_hold[ring] && !free_block &&
          (directed_free || $urandom_range(
              3
          ) == 0)) begin
        free_valid[ring] = 1'b1;
        free_count[ring] = 3'(drain_done[ring] > DrainBurstMax ? DrainBurstMax : drain_done[ring]);
      end
    end
  endtask

  // Check the quiet rings and the error outputs
  task automatic check_state();
    // The watermark and the occupancy follow the ring counts of the cycle before
    if (watermark_checked && occupancy != previous_count[0] + previous_count[1]) begin
      fail($sformatf(
           "occupancy %0d after %0d entries", occupancy, previous_count[0] + previous_count[1]));
    end
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (watermark_checked && watermark[ring] !=
          ((int'(previous_count[ring]) >= watermark_threshold()) &&
           (previous_count[ring] != previous_validated_count[ring]))) begin
        fail($sformatf(
             "ring %0d watermark %0d after %0d entries", ring, watermark[ring], previous_count[ring]
             ));
      end
      previous_count[ring] = rings[ring].count;
      previous_validated_count[ring] = rings[ring].validated_count;
    end
    watermark_checked = 1'b1;

    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      if (errors[ring].valid && !expect_errors) begin
        fail($sformatf("ring %0d reports error cause %0d", ring, errors[ring].cause));
      end
      if (errors[ring].valid && ring == 0 && !error_seen) begin
        error_seen  = 1'b1;
        error_first = errors[ring];
      end
      if ((ring == 0 || cfg.mode == MODE_SPLIT) && settled[ring] && !decode_busy[ring] &&
          !skip_ring_checks) begin
        check_ring(1'(ring));
      end
    end
    if (model_count[0] + model_count[1] == ring_size() * (cfg.mode == MODE_SPLIT ? 2 : 1)) begin
      stat_full_cycles++;
    end
  endtask

  // Run one clock cycle of stimulus and checks. Verilator inlines a task into every caller, and the
  // inlined copies of this body took minutes to build, so the body runs in a process of its own and
  // step only hands the cycle to it.
  event step_begin;
  event step_end;

  always @(step_begin) begin
    @(negedge clk);
    process_events();
    check_state();
    forward_step();
    drive_inputs();
    #1;
    seen_intake = port_valid & port_ready;
    seen_lookup = lookup_valid && lookup_ready;
    seen_lookup_load = lookup;
    seen_lookup_match = lookup_match;
    seen_forward_grant = forward_read_grant;
    seen_drain_grant = drain_read_grant;
    sample_coverage();
    ->step_end;
  end

  task automatic step();
    ->step_begin;
    @(step_end);
  endtask

  // Count the pipeline situations the random traffic reached
  task automatic sample_coverage();
    if (dut.match_q.valid && dut.match_q.write && dut.u_insert.use_base && !dut.u_insert.base_ready) begin
      cover_wait_final++;
    end
    if (dut.match_store_go && dut.u_insert.use_base) begin
      cover_base_used++;
    end
    if (dut.u_insert.read_q.valid && !dut.u_insert.read_move) begin
      cover_read_captured++;
    end
    if (dut.match_q.valid && dut.match_q.write && dut.decide_allocate && !dut.decision_ready) begin
      cover_hold_block++;
    end
    if (dut.u_insert.select_move_write && dut.u_insert.read_q.valid) begin
      cover_bypass++;
    end
    if (dut.inflight_full && (port_valid & ~port_ready) != '0) begin
      cover_table_full++;
    end
    if (port_valid == '1) begin
      cover_both_ports++;
    end
  endtask

  task automatic reset_model();
    for (int ring = 0; ring < int'(NumContexts); ring++) begin
      for (int position = 0; position < int'(JournalDepth); position++) begin
        model_written[ring][position] = 1'b0;
        model_validated[ring][position] = 1'b0;
        model_device[ring][position] = 1'b0;
        model_newer_open[ring][position] = 1'b0;
        model_newer_validated[ring][position] = 1'b0;
        model_word_addr[ring][position] = '0;
        model_mask[ring][position] = '0;
        model_data[ring][position] = '0;
      end
      model_head[ring] = 0;
      model_start[ring] = 0;
      model_tail[ring] = 0;
      model_count[ring] = 0;
      model_validated_count[ring] = 0;
      drain_position[ring] = 0;
      drain_done[ring] = 0;
    end
  endtask

  // Let the journal run dry, then validate and drain everything
  task automatic quiesce();
    int unsigned guard;
    generating = 1'b0;
    guard = 0;
    while ((port_queue[0].size() != 0 || port_queue[1].size() != 0 || load_busy ||
            lookup_queue.size() != 0 || settled != '1 || model_count[0] != 0 ||
            model_count[1] != 0 || !empty[0] || !empty[1]) && guard < 20000) begin
      step();
      guard++;
    end
    if (guard >= 20000) begin
      fail("journal did not drain");
    end
  endtask

  task automatic set_traffic(int unsigned stores, int unsigned loads, int unsigned validates,
                             int unsigned lookups, int unsigned drains, int unsigned words);
    store_percent = stores;
    load_percent = loads;
    validate_percent = validates;
    lookup_ready_percent = lookups;
    drain_percent = drains;
    word_range = words;
    noise_percent = 0;
    delay_percent = 0;
    delay_length = 1;
    relaxed = 1'b0;
    partial_only = 1'b0;
  endtask

  task automatic run_phase(srr_mode_e mode, int unsigned length);
    string name;
    name = (mode == MODE_SPLIT) ? "split" : "lockstep";
    $display("journal: %s mode, %0d cycles", name, length);
    if (cfg.mode != mode) begin
      cfg.mode = mode;
      for (int ring = 0; ring < int'(NumContexts); ring++) begin
        drain_position[ring] = 0;
        model_head[ring] = 0;
        model_start[ring] = 0;
        model_tail[ring] = 0;
      end
      step();
    end
    generating = 1'b1;
    for (int cycle = 0; cycle < int'(length); cycle++) begin
      step();
    end
    quiesce();
  endtask

  // Flip tag bits of one entry: word address, mask, device flag and check bits from bit 0 up
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_inject
    always @(inject_tag) begin
      if (inject_slot == SlotWidth'(slot)) begin
        dut.u_tags.g_fields[slot].word_addr_field_q ^= inject_mask[WordAddrWidth-1:0];
        dut.u_tags.g_fields[slot].mask_field_q ^= inject_mask[WordAddrWidth+:StrbWidth];
        dut.u_tags.g_fields[slot].device_field_q ^= inject_mask[TagInfoWidth-1];
        dut.u_tags.g_fields[slot].check_field_q ^= inject_mask[TagInfoWidth+:TagCheckWidth];
      end
    end
  end

  // Flip one address bit of a tag entry
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_inject_address
    always @(inject_address) begin
      if (inject_slot == SlotWidth'(slot)) begin
        dut.u_tags.g_fields[slot].word_addr_field_q[inject_bit] =
            !dut.u_tags.g_fields[slot].word_addr_field_q[inject_bit];
      end
    end
  end

  task automatic flip_ram_bit(srr_slot_t slot, int unsigned bit_index);
    if (slot[0]) begin
      dut.g_bank[1].u_bank.u_ram.memory[int'(slot)/2][bit_index] =
          !dut.g_bank[1].u_bank.u_ram.memory[int'(slot)/2][bit_index];
    end else begin
      dut.g_bank[0].u_bank.u_ram.memory[int'(slot)/2][bit_index] =
          !dut.g_bank[0].u_bank.u_ram.memory[int'(slot)/2][bit_index];
    end
  endtask

  task automatic send_store(srr_word_addr_t word_addr, srr_strb_t strb, srr_word_t data);
    request_t request;
    int unsigned guard;
    logic ring;
    ring = core_ring(directed_core);
    request.write = 1'b1;
    request.device = 1'b0;
    request.word_addr = word_addr;
    request.strb = strb;
    request.data = data;
    directed_queue.push_back(request);
    guard = 0;
    while ((directed_queue.size() != 0 || port_queue[directed_core].size() != 0 || !settled[ring]) &&
           guard < 200) begin
      step();
      guard++;
    end
    step();
  endtask

  task automatic pulse_sequencer(logic validate_ring, logic discard_ring);
    directed_validate = validate_ring;
    directed_discard  = discard_ring;
    step();
    directed_validate = 1'b0;
    directed_discard  = 1'b0;
    step();
  endtask

  // Wait for the error of ring 0 and compare it
  task automatic expect_error(srr_error_cause_e cause, logic validated, srr_word_addr_t word_addr,
                              string name, logic uncorrectable = 1'b0, logic check_addr = 1'b1,
                              logic verbose = 1'b1);
    int unsigned guard;
    guard = 0;
    while (!error_seen && guard < 20) begin
      step();
      guard++;
    end
    if (!error_seen) begin
      fail($sformatf("%s: no error reported", name));
    end else if (error_first.cause != cause || error_first.validated != validated ||
                 error_first.uncorrectable != uncorrectable ||
                 (check_addr && error_first.addr != {word_addr, 2'b00})) begin
      fail($sformatf(
           "%s: cause %0d validated %0d uncorrectable %0d addr %h, expected %0d %0d %0d %h",
           name,
           error_first.cause,
           error_first.validated,
           error_first.uncorrectable,
           error_first.addr,
           cause,
           validated,
           uncorrectable,
           {
             word_addr, 2'b00
           }
           ));
    end else if (verbose) begin
      $display("journal: %s reported as %s", name, cause.name());
    end
    error_seen = 1'b0;
  endtask

  task automatic expect_quiet(string name);
    step();
    step();
    if (errors[0].valid) begin
      fail($sformatf("%s: error still reported", name));
    end
    error_seen = 1'b0;
  endtask

  // Inject upsets into open and validated entries and check the reports
  task automatic error_tests();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    $display("journal: error injection in lockstep mode");
    set_traffic(0, 0, 0, 100, 0, 1);
    if (cfg.mode != MODE_LOCKSTEP) begin
      run_phase(MODE_LOCKSTEP, 0);
    end
    expect_errors = 1'b1;

    // Correct a single data error when a partial store merges
    word_addr = srr_word_addr_t'(32'h600);
    slot = position_slot(1'b0, model_tail[0]);
    send_store(word_addr, 4'b1111, 32'h1234_5678);
    error_seen = 1'b0;
    flip_ram_bit(slot, 20);
    send_store(word_addr, 4'b0001, 32'h0000_00ab);
    expect_error(ERR_JOURNAL_SINGLE, 1'b0, word_addr, "single error in a merge");
    expect_quiet("single error in a merge");
    check_ring(1'b0);

    // Report a double error in the same way
    error_seen = 1'b0;
    flip_ram_bit(slot, 9);
    flip_ram_bit(slot, 30);
    send_store(word_addr, 4'b0010, 32'h0000_cd00);
    expect_error(ERR_JOURNAL_DOUBLE, 1'b0, word_addr, "double error in a merge");
    pulse_sequencer(1'b0, 1'b1);
    expect_quiet("double error after the discard");

    // Report a tag check error in an open entry until it is discarded
    word_addr = srr_word_addr_t'(32'h610);
    slot = position_slot(1'b0, model_tail[0]);
    send_store(word_addr, 4'b0110, 32'h0055_6600);
    error_seen  = 1'b0;
    inject_slot = slot;
    inject_mask = TagBits'(1) << TagInfoWidth;
    ->inject_tag;
    expect_error(ERR_TAG_PARITY, 1'b0, word_addr, "tag check bit in an open entry");
    step();
    if (!errors[0].valid) begin
      fail("tag check bit in an open entry: report did not persist");
    end
    pulse_sequencer(1'b0, 1'b1);
    expect_quiet("tag check bit after the discard");

    // Repair a flipped check bit of a validated entry
    word_addr = srr_word_addr_t'(32'h620);
    slot = position_slot(1'b0, model_tail[0]);
    send_store(word_addr, 4'b1111, 32'hcafe_f00d);
    pulse_sequencer(1'b1, 1'b0);
    error_seen  = 1'b0;
    inject_slot = slot;
    inject_mask = TagBits'(1) << TagInfoWidth;
    ->inject_tag;
    expect_error(ERR_TAG_PARITY, 1'b1, word_addr, "tag check bit in a validated entry");
    expect_quiet("tag check bit repaired");
    check_ring(1'b0);

    tag_double_open();
    tag_single_validated();
    tag_double_validated_repaired();

    repair_with_waiting_load();

    // Report a written bit that disagrees with the pointers
    slot = position_slot(1'b0, (model_tail[0] + 3) % ring_size());
    skip_ring_checks = 1'b1;
    dut.u_tags.written_q[int'(slot)] = 1'b1;
    expect_error(ERR_JOURNAL_STATE, 1'b1, '0, "written bit outside the ring");
    dut.u_tags.written_q[int'(slot)] = 1'b0;
    expect_quiet("written bit cleared by hand");
    skip_ring_checks = 1'b0;

    repair_around_free(1'b0);
    repair_around_free(1'b1);
    repair_uncorrectable();
    tag_double_validated_escalated();
    expect_errors = 1'b0;
  endtask

  // Hold a load at the lookup while a validated tag of its word is repaired
  task automatic repair_with_waiting_load();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    request_t       load_request;
    int unsigned    waited;
    int unsigned    checked;
    logic           looked_up;
    word_addr = srr_word_addr_t'(32'h640);
    store_validated(word_addr, 4'b1111, 32'h1357_9bdf, slot);

    // Park the load in the match stage
    lookup_ready_percent = 0;
    load_request.write = 1'b0;
    load_request.device = 1'b0;
    load_request.word_addr = word_addr;
    load_request.strb = 4'b1111;
    load_request.data = '0;
    directed_queue.push_back(load_request);
    for (int cycle = 0; cycle < 50 && port_expected[0].size() == 0; cycle++) begin
      step();
    end
    step();
    if (!lookup_valid) begin
      fail("repair with a waiting load: the load is not at the lookup");
    end
    if (!tags[slot].written || !tags[slot].validated || tags[slot].word_addr != word_addr) begin
      fail("repair with a waiting load: the entry left the journal before the flip");
    end

    // Flip an address bit, then let forwarding take lookups again
    error_seen = 1'b0;
    skip_ring_checks = 1'b1;
    checked = stat_loads_checked;
    inject_slot = slot;
    inject_bit = 4;
    ->inject_address;
    lookup_ready_percent = 100;
    waited = 0;
    looked_up = 1'b0;
    for (int cycle = 0; cycle < 40 && !looked_up; cycle++) begin
      step();
      if (lookup_ready && !lookup_valid) begin
        waited++;
      end
      if (seen_lookup) begin
        looked_up = 1'b1;
        if (tags[slot].word_addr != word_addr) begin
          fail("repair with a waiting load: lookup handed over before the repair");
        end
      end
    end
    if (!looked_up || waited == 0) begin
      fail(
          $sformatf(
          "repair with a waiting load: lookup taken %0d after %0d waiting cycles", looked_up, waited
          ));
    end
    expect_error(ERR_TAG_PARITY, 1'b1, word_addr, "address bit in a validated entry");
    for (int cycle = 0; cycle < 40 && stat_loads_checked == checked; cycle++) begin
      step();
    end
    if (stat_loads_checked == checked) begin
      fail("repair with a waiting load: the load was not answered");
    end
    skip_ring_checks = 1'b0;
    expect_quiet("address bit repaired");
    check_tag(slot, word_addr, 4'b1111, "address bit repaired");
    check_ring(1'b0);
    drain_repaired("address bit repaired");
    $display("journal: repair held the lookup for %0d cycles", waited);
  endtask

  // Fill the ring, drain-read every entry, then flip the head entry's tag around its free while a
  // store waits to reallocate the head slot. With at_free set the free lands at the edge that
  // follows the flip, so the entry leaves and is not repaired; otherwise the free comes later and
  // must wait for the repair.
  task automatic repair_around_free(logic at_free);
    srr_slot_t      slot;
    srr_word_addr_t head_word;
    request_t       waiting_store;
    int unsigned    held_before;
    int unsigned    guard;
    string          name;
    name = at_free ? "flip at the free" : "free during the repair";
    set_traffic(0, 0, 5, 100, 75, 1);
    quiesce();
    set_traffic(0, 0, 0, 100, 100, 1);
    free_block = 1'b1;
    slot = position_slot(1'b0, model_head[0]);
    head_word = srr_word_addr_t'(32'h700);
    for (int index = 0; index < int'(ring_size()); index++) begin
      send_store(srr_word_addr_t'(32'h700 + index), 4'b1111, 32'h7700_0000 + index);
    end
    pulse_sequencer(1'b1, 1'b0);
    guard = 0;
    while (drain_done[0] != ring_size() && guard < 4 * ring_size() + 100) begin
      step();
      guard++;
    end
    if (drain_done[0] != ring_size() || model_count[0] != ring_size()) begin
      fail($sformatf("%s: ring holds %0d, %0d read", name, model_count[0], drain_done[0]));
    end

    // A store waits for the slot at the head
    waiting_store.write = 1'b1;
    waiting_store.device = 1'b0;
    waiting_store.word_addr = srr_word_addr_t'(32'h7ff0);
    waiting_store.strb = 4'b1111;
    waiting_store.data = 32'h5eed_0001;
    directed_queue.push_back(waiting_store);
    step();
    step();

    error_seen = 1'b0;
    skip_ring_checks = 1'b1;
    held_before = held_free_cycles;
    inject_slot = slot;
    inject_bit = 2;
    if (at_free) begin
      // Present the free in the flip's own cycle
      free_block = 1'b0;
      directed_free = 1'b1;
      step();
      ->inject_address;
      directed_free = 1'b0;
    end else begin
      ->inject_address;
      step();
      free_block = 1'b0;
    end

    guard = 0;
    while ((directed_queue.size() != 0 || port_queue[0].size() != 0 || !insert_idle[0]) &&
           guard < 200) begin
      step();
      guard++;
    end
    step();
    step();
    if (at_free) begin
      if (error_seen || held_free_cycles != held_before) begin
        fail($sformatf("%s: a freed entry was repaired", name));
      end
    end else begin
      expect_error(ERR_TAG_PARITY, 1'b1, head_word, name);
      if (held_free_cycles == held_before) begin
        fail($sformatf("%s: no free was held", name));
      end
    end
    if (tags[slot].word_addr != waiting_store.word_addr || !tags[slot].written ||
        tags[slot].validated) begin
      fail($sformatf(
           "%s: head slot holds %h, expected the new store %h",
           name,
           tags[slot].word_addr,
           waiting_store.word_addr
           ));
    end
    skip_ring_checks = 1'b0;
    check_ring(1'b0);
    $display("journal: %s, frees held %0d cycles", name, held_free_cycles - held_before);
    set_traffic(0, 0, 5, 100, 75, 1);
    quiesce();
  endtask

  // A data error beside the flipped tag makes the repair decode uncorrectable. The ring stays
  // frozen afterwards, so this case comes last.
  task automatic repair_uncorrectable();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    word_addr = srr_word_addr_t'(32'h660);
    slot = position_slot(1'b0, model_tail[0]);
    set_traffic(0, 0, 0, 100, 0, 1);
    send_store(word_addr, 4'b1111, 32'h2468_ace0);
    pulse_sequencer(1'b1, 1'b0);
    error_seen = 1'b0;
    skip_ring_checks = 1'b1;
    flip_ram_bit(slot, 13);
    inject_slot = slot;
    inject_bit  = 6;
    ->inject_address;
    expect_error(ERR_TAG_PARITY, 1'b1, word_addr, "uncorrectable repair decode", 1'b1, 1'b0);
    repeat (4) step();
    if (free_hold[0]) begin
      fail("uncorrectable repair decode: frees of the ring are still held after the escalation");
    end
  endtask

  // Tag check bits from the code's columns, independent of the design's encoder. The info bits
  // are the device flag (bit 0), the mask (bits 4:1) and the word address (bits 34:5).
  function automatic logic [TagCheckWidth-1:0] tag_check_bits(srr_word_addr_t word_addr,
                                                              srr_strb_t mask, logic device);
    logic [ TagInfoWidth-1:0] info;
    logic [TagCheckWidth-1:0] result;
    info   = {word_addr, mask, device};
    result = '0;
    for (int position = 0; position < int'(TagInfoWidth); position++) begin
      if (info[position]) begin
        result ^= srr_hsiao_pkg::HsiaoTagColumns[position];
      end
    end
    return result;
  endfunction

  function automatic logic [TagBits-1:0] tag_pair(int unsigned first, int unsigned second);
    return (TagBits'(1) << first) | (TagBits'(1) << second);
  endfunction

  task automatic flip_tag(srr_slot_t slot, logic [TagBits-1:0] mask);
    inject_slot = slot;
    inject_mask = mask;
    ->inject_tag;
  endtask

  // Compare a repaired tag with the stored fields and their code
  task automatic check_tag(srr_slot_t slot, srr_word_addr_t word_addr, srr_strb_t mask,
                           string name);
    if (tags[slot].word_addr != word_addr || tags[slot].mask != mask || tags[slot].device ||
        tags[slot].check != tag_check_bits(
            word_addr, mask, 1'b0
        )) begin
      fail($sformatf(
           "%s: tag holds %h %b %b check %b, expected %h %b 0 check %b",
           name,
           tags[slot].word_addr,
           tags[slot].mask,
           tags[slot].device,
           tags[slot].check,
           word_addr,
           mask,
           tag_check_bits(
               word_addr, mask, 1'b0
           )
           ));
    end
  endtask

  // Flip every pair of tag bits, check bits included, in an open entry
  task automatic tag_double_open();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    int unsigned    pairs;
    string          name;
    $display("journal: double tag flips in an open entry");
    pairs = 0;
    for (int first = 0; first < int'(TagBits); first++) begin
      for (int second = first + 1; second < int'(TagBits); second++) begin
        name = $sformatf("tag bits %0d and %0d in an open entry", first, second);
        word_addr = srr_word_addr_t'(30'h15a5_c3c0 ^ 30'(pairs));
        slot = position_slot(1'b0, model_tail[0]);
        send_store(word_addr, 4'b0101, 32'h0a0b_0c0d);
        error_seen = 1'b0;
        skip_ring_checks = 1'b1;
        flip_tag(slot, tag_pair(first, second));

        // The logged address is the flopped one, so compare it only when no address bit flipped
        expect_error(ERR_TAG_PARITY, 1'b0, word_addr, name, 1'b0, first >= int'(WordAddrWidth),
                     1'b0);
        step();
        if (!errors[0].valid || errors[0].cause != ERR_TAG_PARITY) begin
          fail($sformatf("%s: report did not persist", name));
        end
        pulse_sequencer(1'b0, 1'b1);
        expect_quiet(name);
        skip_ring_checks = 1'b0;
        pairs++;
      end
    end
    check_ring(1'b0);
    $display("journal: %0d double tag flips in open entries reported", pairs);
  endtask

  // Store and validate one entry with the drain stopped, so that only the repair reads it
  task automatic store_validated(srr_word_addr_t word_addr, srr_strb_t mask, srr_word_t data,
                                 output srr_slot_t slot);
    set_traffic(0, 0, 0, 100, 0, 1);
    slot = position_slot(core_ring(directed_core), model_tail[core_ring(directed_core)]);
    send_store(word_addr, mask, data);
    pulse_sequencer(1'b1, 1'b0);
    error_seen = 1'b0;
  endtask

  // Drain the repaired entry, whose code word must now decode clean
  task automatic drain_repaired(string name);
    set_traffic(0, 0, 0, 100, 100, 1);
    quiesce();
    if (error_seen) begin
      fail($sformatf("%s: error cause %0d while draining", name, error_first.cause));
    end
    error_seen = 1'b0;
  endtask

  // Repair a single flip of every tag bit, check bits included, of a validated entry
  task automatic tag_single_validated();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    string          name;
    $display("journal: single tag flips in a validated entry");
    for (int position = 0; position < int'(TagBits); position++) begin
      name = $sformatf("tag bit %0d in a validated entry", position);
      word_addr = srr_word_addr_t'(30'h0a5a_3c30 + 30'(position));
      store_validated(word_addr, 4'b1011, 32'h5151_0000 + position, slot);
      skip_ring_checks = 1'b1;
      flip_tag(slot, TagBits'(1) << position);
      expect_error(ERR_TAG_PARITY, 1'b1, word_addr, name, 1'b0, 1'b1, 1'b0);
      expect_quiet(name);
      check_tag(slot, word_addr, 4'b1011, name);
      skip_ring_checks = 1'b0;
      check_ring(1'b0);
      drain_repaired(name);
    end
    $display("journal: %0d single tag flips in validated entries repaired", TagBits);
  endtask

  // Repair a double flip that holds a check bit: the fields carry at most one error, which the
  // repair decode corrects
  task automatic tag_double_validated_repaired();
    srr_slot_t      slot;
    srr_word_addr_t word_addr;
    int unsigned    pairs;
    string          name;
    $display("journal: double tag flips with a check bit in a validated entry");
    pairs = 0;
    for (int second = int'(TagInfoWidth); second < int'(TagBits); second++) begin
      for (int first = 0; first < second; first++) begin
        name = $sformatf("tag bits %0d and %0d in a validated entry", first, second);
        word_addr = srr_word_addr_t'(30'h2c3c_5a50 ^ 30'(pairs));
        store_validated(word_addr, 4'b0110, 32'h6262_0000 + pairs, slot);
        skip_ring_checks = 1'b1;
        flip_tag(slot, tag_pair(first, second));
        expect_error(ERR_TAG_PARITY, 1'b1, word_addr, name, 1'b0, 1'b1, 1'b0);
        expect_quiet(name);
        check_tag(slot, word_addr, 4'b0110, name);
        skip_ring_checks = 1'b0;
        drain_repaired(name);
        pairs++;
      end
    end
    $display("journal: %0d double tag flips with a check bit repaired", pairs);
  endtask

  // Reset the block and the model, since an uncorrectable repair leaves its ring frozen
  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    error_seen = 1'b0;
    watermark_checked = 1'b0;
    step();
  endtask

  // A double flip of the address, mask and device fields makes the repair decode uncorrectable
  task automatic tag_double_validated_escalated();
    srr_slot_t                    slot;
    srr_word_addr_t               word_addr;
    srr_word_addr_t               flopped;
    logic           [TagBits-1:0] mask;
    int unsigned                  pairs;
    string                        name;
    $display("journal: double tag flips of the fields in a validated entry");
    pairs = 0;
    for (int first = 0; first < int'(TagInfoWidth); first++) begin
      for (int second = first + 1; second < int'(TagInfoWidth); second++) begin
        name = $sformatf("tag bits %0d and %0d in a validated entry", first, second);
        restart();
        word_addr = srr_word_addr_t'(30'h3a53_0c5c ^ 30'(pairs));
        mask = tag_pair(first, second);
        flopped = word_addr ^ mask[WordAddrWidth-1:0];
        store_validated(word_addr, 4'b1101, 32'h7373_0000 + pairs, slot);
        skip_ring_checks = 1'b1;
        flip_tag(slot, mask);
        expect_error(ERR_TAG_PARITY, 1'b1, flopped, name, 1'b1, 1'b1, 1'b0);
        repeat (4) step();
        if (free_hold[0]) begin
          fail($sformatf("%s: frees of the ring are still held after the escalation", name));
        end
        skip_ring_checks = 1'b0;
        pairs++;
      end
    end
    $display("journal: %0d double field flips in validated entries escalated", pairs);
  endtask

  // Check in every cycle that a ring reads empty only with no store of its context accepted and
  // not yet freed, whether queued at the port, in the insert pipeline or in the ring. A store
  // pushed in this cycle is reserved at the next edge, so it does not count yet.
  int unsigned empty_rule_checks;
  initial empty_rule_checks = 0;

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      for (int ring = 0; ring < int'(NumContexts); ring++) begin
        int unsigned stores_held;
        stores_held = model_count[ring];
        for (int core = 0; core < int'(NumCores); core++) begin
          if (core_ring(core) == 1'(ring)) begin
            foreach (port_queue[core][index]) begin
              stores_held += int'(port_queue[core][index].write);
            end
            stores_held -= int'(store_reserve[core]);
          end
        end
        if (empty[ring] && stores_held != 0) begin
          fail($sformatf("ring %0d reads empty with %0d stores held", ring, stores_held));
        end
        empty_rule_checks++;
      end
    end
  end

  // A VP taken while the last store of an empty ring is past the match stage but has not landed
  // leaves the ring not empty until the drain has freed that store's entry
  task automatic empty_tests();
    int unsigned guard;
    $display("journal: empty ring across a VP with a store still landing");

    // Start from reset, since the error tests leave flipped tags behind
    restart();
    set_traffic(0, 0, 0, 100, 0, 1);
    if (cfg.mode != MODE_LOCKSTEP) begin
      run_phase(MODE_LOCKSTEP, 0);
    end
    quiesce();
    for (int variant = 0; variant < 2; variant++) begin
      request_t request;
      request.write = 1'b1;
      request.device = 1'b0;
      request.word_addr = srr_word_addr_t'(32'h700 + 32'(variant));
      request.strb = 4'b1111;
      request.data = 32'h1600_0000 + 32'(variant);
      directed_queue.push_back(request);

      // Validate in the first cycle the store has left the match stage
      guard = 0;
      while (!(dut.match_q.valid && dut.match_q.write) && guard < 100) begin
        step();
        guard++;
      end
      if (variant == 1) begin
        step();
      end
      directed_validate = 1'b1;
      guard = 0;
      do begin
        step();
        guard++;
      end while (!validate[0] && guard < 20);
      directed_validate = 1'b0;
      step();
      if (variant == 0 && !dut.validate_pending_q[0]) begin
        fail("the VP did not meet the store in the insert pipeline");
      end

      // Hold the drain, then let it free the entry
      repeat (30) step();
      if (empty[0]) begin
        fail("ring reads empty with a validated entry not drained");
      end
      drain_percent = 100;
      directed_free = 1'b1;
      guard = 0;
      while (!empty[0] && guard < 200) begin
        step();
        guard++;
      end
      if (!empty[0] || model_count[0] != 0) begin
        fail("ring did not read empty once its entry drained");
      end
      drain_percent = 0;
      directed_free = 1'b0;
    end
    $display("journal: %0d empty rule checks", empty_rule_checks);
  endtask

  // Watch the repair meet a store that lands in its entry after the read
  logic repair_landed_seen;

  always @(posedge clk) begin
    if (dut.u_repair.landed_q) begin
      repair_landed_seen <= 1'b1;
    end
  end

  // Flip tag bits of an entry in the VP cycle, or of an entry of the closing epoch in the cycle
  // after it while a store of the epoch still lands. The store goes to another word or into the
  // flipped entry itself. An upset in the VP cycle holds the VP off and is open data. An upset in
  // the close window is an error in validated data: repaired, or escalated when two field bits
  // flip, and never reported as open data.
  task automatic close_window_tests();
    int unsigned repaired;
    int unsigned escalated;
    int unsigned held_off;
    $display("journal: tag upsets in the VP cycle and in entries of the closing epoch");
    repaired = 0;
    escalated = 0;
    held_off = 0;
    expect_errors = 1'b1;
    for (int variant = 0; variant < 5; variant++) begin
      srr_slot_t                    slot;
      srr_word_addr_t               word_addr;
      srr_word_addr_t               expected_addr;
      request_t                     request;
      logic           [TagBits-1:0] mask;
      int unsigned                  offset;
      bit                           into_entry;
      bit                           double_flip;
      int unsigned                  guard;
      string                        name;
      string                        flips;
      string                        cycles_after;
      string                        landing;
      offset = (variant == 1 || variant == 2) ? 1 : 0;
      into_entry = (variant == 3 || variant == 4);
      double_flip = (variant == 2 || variant == 4);
      word_addr = srr_word_addr_t'(30'h0246_8ac0 + 30'(variant * 16));
      mask = double_flip ? tag_pair(4, 11) : (TagBits'(1) << 7);
      expected_addr = double_flip ? word_addr ^ mask[WordAddrWidth-1:0] : word_addr;
      flips = "single";
      if (double_flip) begin
        flips = "double";
      end
      cycles_after = "0 cycles";
      if (offset == 1) begin
        cycles_after = "1 cycle";
      end
      landing = "in another entry";
      if (into_entry) begin
        landing = "in the entry";
      end
      name =
          $sformatf("%s tag flip %s after the VP, store landing %s", flips, cycles_after, landing);

      // Start from reset, since an escalation leaves the ring frozen
      restart();
      set_traffic(0, 0, 0, 100, 0, 1);
      if (cfg.mode != MODE_LOCKSTEP) begin
        run_phase(MODE_LOCKSTEP, 0);
      end
      quiesce();
      slot = position_slot(1'b0, model_tail[0]);
      send_store(word_addr, 4'b1111, 32'h3c3c_0000 + 32'(variant));

      // Take the VP in the first cycle the next store has left the match stage
      request.write = 1'b1;
      request.device = 1'b0;
      request.word_addr = into_entry ? word_addr : word_addr + 30'd1;
      request.strb = 4'b1111;
      request.data = 32'h5a5a_0000 + 32'(variant);
      directed_queue.push_back(request);
      guard = 0;
      while (!(dut.match_q.valid && dut.match_q.write) && guard < 100) begin
        step();
        guard++;
      end
      directed_validate = 1'b1;
      guard = 0;
      do begin
        step();
        guard++;
      end while (!validate[0] && guard < 20);
      directed_validate = 1'b0;
      repeat (offset) step();
      if (!dut.inflight_ring_busy[0]) begin
        fail($sformatf("%s: the store had landed before the upset", name));
      end
      if (offset == 1 && !dut.validate_pending_q[0]) begin
        fail($sformatf("%s: the validate was not pending", name));
      end

      error_seen = 1'b0;
      repair_landed_seen = 1'b0;
      skip_ring_checks = 1'b1;
      flip_tag(slot, mask);

      // Drop the VP of the upset cycle as the sequencer does on the busy decode, and expect the
      // open error that rolls the epoch back. The next variant starts from reset.
      if (offset == 0) begin
        #1;
        if (!decode_busy[0]) begin
          fail($sformatf("%s: the open tag error does not hold the VP off", name));
        end
        validate[0] = 1'b0;
        expect_error(ERR_TAG_PARITY, 1'b0, word_addr ^ mask[WordAddrWidth-1:0], name);
        held_off++;
        continue;
      end
      expect_error(ERR_TAG_PARITY, 1'b1, expected_addr, name, double_flip, 1'b1);
      if (double_flip) begin
        escalated++;
        skip_ring_checks = 1'b0;
        continue;
      end
      expect_quiet(name);
      if (into_entry && !repair_landed_seen) begin
        fail($sformatf("%s: the store did not land after the repair read", name));
      end
      check_tag(slot, word_addr, 4'b1111, name);
      skip_ring_checks = 1'b0;
      check_ring(1'b0);
      drain_repaired(name);
      repaired++;
    end
    expect_errors = 1'b0;
    restart();
    $display("journal: %0d tag upsets in the VP cycle held the VP off, %0d in the close window %s",
             held_off, repaired + escalated, $sformatf("repaired %0d and escalated %0d", repaired,
                                                       escalated));
  endtask

  // Collect the validated tag reports of one ring once per cycle
  srr_error_t tag_reports[$];
  logic collect_tag_reports;
  logic tag_report_ring;

  always @(negedge clk) begin
    if (collect_tag_reports && errors[tag_report_ring].valid &&
        errors[tag_report_ring].cause == ERR_TAG_PARITY && errors[tag_report_ring].validated) begin
      tag_reports.push_back(errors[tag_report_ring]);
    end
  end

  // Flip a tag of a validated entry and of a closing entry together, while a store of the closing
  // epoch still has to land in the second one. The repair takes the lower, validated entry first,
  // so the store rewrites the closing entry before the repair reaches it. Both upsets must be
  // reported as corrected tag errors, each with its own address and in a cycle of its own.
  task automatic rewrite_before_repair();
    srr_slot_t      validated_slot;
    srr_slot_t      closing_slot;
    srr_word_addr_t validated_word;
    srr_word_addr_t closing_word;
    request_t       request;
    int unsigned    guard;
    logic           landed;
    logic           repair_elsewhere;
    string          name;
    $display("journal: closing entry rewritten by its store while the repair works on another");
    name = "rewrite before the repair";
    validated_word = srr_word_addr_t'(30'h0135_7900);
    closing_word = srr_word_addr_t'(30'h0135_7a40);
    expect_errors = 1'b1;
    restart();
    if (cfg.mode != MODE_LOCKSTEP) begin
      run_phase(MODE_LOCKSTEP, 0);
    end
    quiesce();

    // Store the validated entry and the open entry of the closing word
    store_validated(validated_word, 4'b1111, 32'h2468_0001, validated_slot);
    closing_slot = position_slot(1'b0, model_tail[0]);
    send_store(closing_word, 4'b1111, 32'h2468_0002);

    // Take the VP as the second store to the closing word leaves the match stage
    request.write = 1'b1;
    request.device = 1'b0;
    request.word_addr = closing_word;
    request.strb = 4'b1111;
    request.data = 32'h2468_0003;
    directed_queue.push_back(request);
    guard = 0;
    while (!(dut.match_q.valid && dut.match_q.write) && guard < 100) begin
      step();
      guard++;
    end
    directed_validate = 1'b1;
    guard = 0;
    do begin
      step();
      guard++;
    end while (!validate[0] && guard < 20);
    directed_validate = 1'b0;
    step();
    if (!dut.inflight_ring_busy[0] || !dut.validate_pending_q[0]) begin
      fail($sformatf("%s: the store had landed before the upsets", name));
    end

    // Flip an address bit of both tags in the same cycle
    tag_reports.delete();
    collect_tag_reports = 1'b1;
    skip_ring_checks = 1'b1;
    flip_tag(validated_slot, TagBits'(1) << 3);
    #1;
    flip_tag(closing_slot, TagBits'(1) << 9);

    // Watch the landing and what the repair works on in that cycle
    landed = 1'b0;
    repair_elsewhere = 1'b0;
    for (int cycle = 0; cycle < 40; cycle++) begin
      step();
      if (!landed && !dut.inflight_ring_busy[0]) begin
        landed = 1'b1;
      end
    end
    if (dut.u_repair.slot_q == validated_slot) begin
      repair_elsewhere = 1'b1;
    end
    collect_tag_reports = 1'b0;
    if (!landed || !repair_elsewhere) begin
      fail($sformatf(
           "%s: landed %0d, repair took the validated entry %0d", name, landed, repair_elsewhere));
    end

    // Expect one corrected report of each entry
    if (tag_reports.size() != 2) begin
      fail($sformatf("%s: %0d corrected tag reports, expected 2", name, tag_reports.size()));
    end
    foreach (tag_reports[index]) begin
      if (tag_reports[index].uncorrectable ||
          (tag_reports[index].addr != {validated_word, 2'b00} &&
           tag_reports[index].addr != {closing_word, 2'b00})) begin
        fail($sformatf(
             "%s: report uncorrectable %0d at %h",
             name,
             tag_reports[index].uncorrectable,
             tag_reports[index].addr
             ));
      end
    end
    if (tag_reports.size() == 2 && tag_reports[0].addr == tag_reports[1].addr) begin
      fail($sformatf("%s: both reports name %h", name, tag_reports[0].addr));
    end
    $display("journal: %s gave %0d corrected tag reports", name, tag_reports.size());

    // Both tags hold their fields again and both words drain clean
    check_tag(validated_slot, validated_word, 4'b1111, name);
    check_tag(closing_slot, closing_word, 4'b1111, name);
    skip_ring_checks = 1'b0;
    check_ring(1'b0);
    error_seen = 1'b0;
    drain_repaired(name);
    expect_errors = 1'b0;
    restart();
  endtask

  // Record the slots that stores land in, and the cycles a landing waits behind a noted rewrite
  logic        [JournalDepth-1:0] landed_slots;
  logic                           watch_landings;
  int unsigned                    land_hold_cycles;
  int unsigned                    rewrite_notes;

  always @(posedge clk) begin
    if (watch_landings && dut.write_land) begin
      landed_slots[int'(dut.write_q.slot)] <= 1'b1;
    end
    if (collect_tag_reports && dut.write_q.valid && dut.repair_land_hold) begin
      land_hold_cycles <= land_hold_cycles + 1;
    end
    if (collect_tag_reports && dut.u_repair.rewrite_seen) begin
      rewrite_notes <= rewrite_notes + 1;
    end
  end

  // Rewrite closing entries while the repair works on a validated entry. Two stores are still in
  // flight after the VP only when a bank delays the first landing, so forwarding reads load the
  // banks and the setup is repeated until that happens.
  task automatic rewrite_case(logic split, logic discard_held, logic second_entry,
                              logic repair_fails, logic full_ring = 1'b0,
                              logic reset_in_note = 1'b0);
    srr_slot_t                    validated_slot;
    srr_slot_t                    closing_slot;
    srr_slot_t                    second_slot;
    srr_word_addr_t               validated_word;
    srr_word_addr_t               closing_word;
    srr_word_addr_t               second_word;
    srr_word_addr_t               last_word;
    logic           [TagBits-1:0] validated_flip;
    logic                         ring;
    request_t                     request;
    int unsigned                  guard;
    int unsigned                  expected_reports;
    int unsigned                  attempt;
    logic                         in_flight;
    string                        name;
    name = $sformatf(
        "rewrite case split %0d discard %0d second entry %0d repair fails %0d full %0d reset %0d",
        split,
        discard_held,
        second_entry,
        repair_fails,
        full_ring,
        reset_in_note
    );
    $display("journal: %s", name);
    validated_word = srr_word_addr_t'(30'h0246_1300);
    closing_word = srr_word_addr_t'(30'h0246_1440);
    second_word = srr_word_addr_t'(30'h0246_1580);
    validated_flip = repair_fails ? tag_pair(3, 8) : (TagBits'(1) << 3);
    in_flight = 1'b0;
    attempt = 0;
    while (!in_flight && attempt < 40) begin
      attempt++;
      expect_errors = 1'b1;
      restart();
      run_phase(split ? MODE_SPLIT : MODE_LOCKSTEP, 0);
      directed_core = split ? 1 : 0;
      ring = core_ring(directed_core);
      tag_report_ring = ring;
      quiesce();

      // Store the validated entry and the open entries of the closing words
      store_validated(validated_word, 4'b1111, 32'h1357_0001, validated_slot);
      if (full_ring) begin
        srr_slot_t filler_slot;
        for (int filler = 0; filler < ring_size() - 3; filler++) begin
          store_validated(validated_word + 30'h1000 + 30'(filler), 4'b1111, 32'(filler),
                          filler_slot);
        end
      end
      closing_slot = position_slot(ring, model_tail[ring]);
      send_store(closing_word, 4'b1111, 32'h1357_0002);
      second_slot = position_slot(ring, model_tail[ring]);
      if (second_entry) begin
        send_store(second_word, 4'b1111, 32'h1357_0003);
        noise_percent = 100;
      end

      // Take the VP once the last store has left the match stage
      request.write = 1'b1;
      request.device = 1'b0;
      request.word_addr = closing_word;
      request.strb = 4'b1111;
      request.data = 32'h2468_00a1;
      directed_queue.push_back(request);
      last_word = closing_word;
      if (second_entry) begin
        request.word_addr = second_word;
        request.data = 32'h2468_00a2;
        directed_queue.push_back(request);
        last_word = second_word;
      end
      landed_slots = '0;
      watch_landings = 1'b1;
      guard = 0;
      while (!(directed_queue.size() == 0 && dut.match_q.valid && dut.match_q.write &&
               dut.match_q.word_addr == last_word) && guard < 100) begin
        step();
        guard++;
      end
      directed_validate = 1'b1;
      guard = 0;
      do begin
        step();
        guard++;
      end while (!validate[ring] && guard < 20);
      directed_validate = 1'b0;
      step();
      noise_percent = 0;
      in_flight = dut.validate_pending_q[ring] && !landed_slots[int'(closing_slot)] &&
          !(second_entry && landed_slots[int'(second_slot)]);

      // Let the forwarding reads return before the next setup resets the block
      if (!in_flight) begin
        repeat (4) step();
      end
    end
    if (!in_flight) begin
      fail($sformatf("%s: the stores had landed before the upsets in %0d attempts", name, attempt));
    end

    if (full_ring && int'(rings[ring].count) != int'(ring_size()) - 1) begin
      fail($sformatf("%s: %0d entries, expected %0d", name, rings[ring].count, ring_size() - 1));
    end

    // Flip an address bit of every tag in the same cycle, two in the validated one to fail it
    tag_reports.delete();
    land_hold_cycles = 0;
    rewrite_notes = 0;
    collect_tag_reports = 1'b1;
    skip_ring_checks = 1'b1;
    flip_tag(validated_slot, validated_flip);
    #1;
    flip_tag(closing_slot, TagBits'(1) << 9);
    if (second_entry) begin
      #1;
      flip_tag(second_slot, TagBits'(1) << 12);
    end

    // Reset while the note waits, then expect a store in the first cycles after reset to land
    if (reset_in_note) begin
      guard = 0;
      while (!dut.u_repair.rewrite_q && guard < 20) begin
        step();
        guard++;
      end
      if (!dut.u_repair.rewrite_q) begin
        fail($sformatf("%s: no note to reset", name));
      end
      collect_tag_reports = 1'b0;
      watch_landings = 1'b0;
      skip_ring_checks = 1'b0;
      expect_errors = 1'b0;
      restart();
      directed_core   = 0;
      tag_report_ring = 1'b0;
      store_validated(closing_word, 4'b1111, 32'h1357_0004, closing_slot);
      check_tag(closing_slot, closing_word, 4'b1111, name);
      check_ring(1'b0);
      drain_repaired(name);
      $display("journal: %s landed and drained a store after the reset", name);
      return;
    end

    // Ask for a discard from the cycle of the upsets until well after the close
    directed_discard = discard_held;
    for (int cycle = 0; cycle < 40; cycle++) begin
      step();
      if (cycle == 8) begin
        directed_discard = 1'b0;
      end
    end
    collect_tag_reports = 1'b0;
    watch_landings = 1'b0;
    $display("journal: %s gave %0d tag reports, %0d notes, %0d held landing cycles, setup %0d",
             name, tag_reports.size(), rewrite_notes, land_hold_cycles, attempt);

    // Every store must have landed, the failed repair included
    if (dut.inflight_ring_busy[ring] || dut.validate_pending_q[ring]) begin
      fail($sformatf("%s: stores still in flight", name));
    end
    if (!landed_slots[int'(closing_slot)] || (second_entry && !landed_slots[int'(second_slot)])) begin
      fail($sformatf("%s: a closing store did not land in its entry", name));
    end

    // An uncorrectable repair escalates with the flopped address and reports nothing more
    if (repair_fails) begin
      if (tag_reports.size() == 0 || !tag_reports[0].uncorrectable ||
          tag_reports[0].addr != {validated_word ^ validated_flip[WordAddrWidth-1:0], 2'b00}) begin
        fail($sformatf("%s: no uncorrectable report of the validated entry first", name));
      end
      skip_ring_checks = 1'b0;
      directed_core = 0;
      tag_report_ring = 1'b0;
      expect_errors = 1'b0;
      restart();
      return;
    end

    // Expect one corrected report of each entry, each with its own address
    expected_reports = second_entry ? 3 : 2;
    if (second_entry && land_hold_cycles == 0) begin
      fail($sformatf("%s: the second store never waited behind the note", name));
    end
    if (tag_reports.size() != expected_reports) begin
      fail($sformatf(
           "%s: %0d corrected tag reports, expected %0d", name, tag_reports.size(), expected_reports
           ));
    end
    foreach (tag_reports[index]) begin
      if (tag_reports[index].uncorrectable ||
          (tag_reports[index].addr != {validated_word, 2'b00} &&
           tag_reports[index].addr != {closing_word, 2'b00} &&
           !(second_entry && tag_reports[index].addr == {second_word, 2'b00}))) begin
        fail($sformatf(
             "%s: report uncorrectable %0d at %h",
             name,
             tag_reports[index].uncorrectable,
             tag_reports[index].addr
             ));
      end
      for (int other = 0; other < index; other++) begin
        if (tag_reports[other].addr == tag_reports[index].addr) begin
          fail($sformatf("%s: two reports name %h", name, tag_reports[index].addr));
        end
      end
    end

    // Every tag holds its fields again and every word drains clean
    check_tag(validated_slot, validated_word, 4'b1111, name);
    check_tag(closing_slot, closing_word, 4'b1111, name);
    if (second_entry) begin
      check_tag(second_slot, second_word, 4'b1111, name);
    end
    skip_ring_checks = 1'b0;
    check_ring(ring);
    error_seen = 1'b0;
    drain_repaired(name);
    directed_core   = 0;
    tag_report_ring = 1'b0;
    expect_errors   = 1'b0;
    restart();
  endtask

  task automatic rewrite_cases();
    rewrite_case(1'b1, 1'b0, 1'b0, 1'b0);
    rewrite_case(1'b1, 1'b0, 1'b1, 1'b0);
    rewrite_case(1'b0, 1'b1, 1'b0, 1'b0);
    rewrite_case(1'b0, 1'b0, 1'b1, 1'b0);
    rewrite_case(1'b0, 1'b0, 1'b0, 1'b1);
    rewrite_case(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    rewrite_case(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  // Watermark cases that reached a waiting store
  int unsigned watermark_cases_reached;

  // Fill a ring with open entries to distinct words and hold the VP back until one more store
  // waits for space. Whatever the threshold, the watermark must be raised by the time the ring is
  // full, and the VP it asks for must let the drain make room for the waiting store.
  task automatic watermark_case(logic split, int unsigned watermark_value);
    logic           ring;
    int unsigned    size;
    int unsigned    requested;
    int unsigned    threshold;
    int unsigned    raised_at;
    int unsigned    vp_cycles;
    int unsigned    free_cycles;
    int unsigned    accept_cycles;
    int unsigned    drained_before;
    int unsigned    stores_before;
    int unsigned    position;
    int unsigned    guard;
    int unsigned    failures_before;
    logic           raised;
    logic           vp_taken;
    logic           accepted;
    srr_slot_t      slot;
    srr_word_addr_t base_word;
    request_t       request;
    string          name;
    string          placement;
    string          mode_name;

    // Start from an empty ring in the mode of the case
    failures_before = failures;
    restart();
    set_traffic(0, 0, 0, 100, 0, 1);
    run_phase(split ? MODE_SPLIT : MODE_LOCKSTEP, 0);
    directed_core = split ? 1 : 0;
    ring = core_ring(directed_core);
    size = ring_size();
    cfg.watermark = OccupancyWidth'(watermark_value);
    threshold = watermark_threshold();
    mode_name = "lockstep";
    if (split) begin
      mode_name = "split";
    end
    name = $sformatf("WATERMARK %0d in %s mode", watermark_value, mode_name);
    requested = split ? watermark_value / 2 : watermark_value;
    placement = " within the ring";
    if (requested > threshold) begin
      placement = $sformatf(" above the ring size, acts as %0d", threshold);
    end
    $display("journal: %s, ring of %0d entries, threshold %0d%s", name, size, requested, placement);

    // Fill the ring and note the count at which the watermark rises
    raised = 1'b0;
    raised_at = 0;
    base_word = srr_word_addr_t'(32'h0003_0000 + 32'h1000 * ring);
    for (int index = 0; index < int'(size); index++) begin
      send_store(base_word + 30'(index), 4'b1111, 32'h3300_0000 + 32'(index));
      step();
      if (!raised && watermark[ring]) begin
        raised = 1'b1;
        raised_at = model_count[ring];
      end
    end
    if (model_count[ring] != size || int'(rings[ring].count) != int'(size) ||
        rings[ring].validated_count != '0) begin
      fail($sformatf(
           "%s: ring holds %0d entries, %0d validated, not the %0d open entries",
           name,
           rings[ring].count,
           rings[ring].validated_count,
           size
           ));
    end
    if (!raised) begin
      fail($sformatf(
           "%s: watermark not raised with %0d open entries in a full ring", name, model_count[ring]
           ));
    end else if (raised_at != threshold) begin
      fail($sformatf("%s: watermark raised at %0d entries, not %0d", name, raised_at, threshold));
    end

    // Present one more store, which must wait for space
    request.write = 1'b1;
    request.device = 1'b0;
    request.word_addr = base_word + 30'(size);
    request.strb = 4'b1111;
    request.data = 32'h33ff_0000 + 32'(size);
    directed_queue.push_back(request);
    stores_before = stat_stores;
    repeat (8) step();
    if (directed_queue.size() != 1 || store_space[directed_core] || stat_stores != stores_before) begin
      fail($sformatf("%s: the extra store did not wait on the full ring", name));
    end else begin
      watermark_cases_reached++;
    end
    if (raised && !watermark[ring]) begin
      fail($sformatf("%s: watermark dropped while the store waits", name));
    end

    // Let the bench sequencer take the watermark VP with the drain running
    drained_before = stat_drained;
    drain_percent = 100;
    watermark_vp = 1'b1;
    vp_taken = 1'b0;
    vp_cycles = 0;
    while (!vp_taken && vp_cycles < 20) begin
      step();
      vp_cycles++;
      vp_taken = validate[ring];
    end
    watermark_vp = 1'b0;
    if (!vp_taken) begin
      fail($sformatf("%s: no VP in %0d cycles with the store waiting", name, vp_cycles));

      // Validate by hand so that the remaining checks and cases still run
      pulse_sequencer(1'b1, 1'b0);
    end else if (directed_queue.size() != 1) begin
      fail($sformatf("%s: the store was taken before the VP", name));
    end

    // Expect a free, then the waiting store
    accepted = 1'b0;
    free_cycles = 0;
    accept_cycles = 0;
    guard = 0;
    while (!accepted && guard < 400) begin
      step();
      guard++;
      if (stat_drained == drained_before) begin
        free_cycles++;
      end else begin
        accept_cycles++;
      end
      accepted = stat_stores != stores_before;
    end
    if (!accepted) begin
      fail($sformatf("%s: the waiting store was not accepted in %0d cycles", name, guard));
    end else if (stat_drained == drained_before) begin
      fail($sformatf("%s: the store was accepted before any entry was freed", name));
    end

    // The store lands in an open entry at the tail
    position = (model_tail[ring] + size - 1) % size;
    slot = position_slot(ring, position);
    guard = 0;
    while (!settled[ring] && guard < 50) begin
      step();
      guard++;
    end
    step();
    if (!tags[slot].written || tags[slot].validated || tags[slot].word_addr != request.word_addr ||
        tags[slot].mask != request.strb) begin
      fail($sformatf(
           "%s: slot %0d holds %h w%0d v%0d, expected the open store to %h",
           name,
           slot,
           tags[slot].word_addr,
           tags[slot].written,
           tags[slot].validated,
           request.word_addr
           ));
    end
    check_ring(ring);

    // Validate and drain everything, then compare memory
    set_traffic(0, 0, 100, 100, 100, 1);
    quiesce();
    for (int index = 0; index <= int'(size); index++) begin
      srr_word_addr_t word_addr;
      srr_word_t      expected;
      srr_word_t      drained;
      word_addr = base_word + 30'(index);
      expected  = (index == int'(size)) ? request.data : 32'h3300_0000 + 32'(index);
      drained   = memory_word(word_addr);
      if (drained != expected) begin
        fail($sformatf("%s: word %h drained as %h, not %h", name, word_addr, drained, expected));
      end
    end

    // Report the case, also when the error limit hides its messages
    if (failures == failures_before) begin
      $display("journal: %s raised the watermark at %0d entries, VP %0d cycles after the %s", name,
               raised_at, vp_cycles, "store waited");
      $display("journal: %s freed an entry %0d cycles after the VP, store accepted %0d %s", name,
               free_cycles, accept_cycles, "cycles later, landed and drained");
    end else begin
      $display("journal: %s failed with %0d errors", name, failures - failures_before);
    end
    cfg.watermark = OccupancyWidth'(JournalDepth * 3 / 4);
    directed_core = 0;
  endtask

  // Thresholds above the ring size, and one just below it as a control
  task automatic watermark_cases();
    int unsigned size;
    $display("journal: watermark with a full ring of open entries and a store waiting");
    if (JournalDepth / NumBanks >= MaxWatermark / 2) begin
      $display("journal: at JournalDepth %0d no legal WATERMARK exceeds the ring size, %s",
               JournalDepth, "so every case has its threshold within the ring");
    end
    for (int split = 0; split < 2; split++) begin
      size = (split != 0) ? JournalDepth / NumBanks : JournalDepth;
      watermark_case(1'(split), WatermarkReset);
      watermark_case(1'(split), MaxWatermark);
      watermark_case(1'(split), (split != 0) ? 2 * (size - 1) : size - 1);
    end
    if (watermark_cases_reached != 6) begin
      fail($sformatf(
           "only %0d of 6 watermark cases reached a waiting store", watermark_cases_reached));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("journal: JournalDepth %0d, seed %0d", JournalDepth, seed);

    rst_n = 1'b0;
    failures = 0;
    cfg = '0;
    cfg.mode = MODE_LOCKSTEP;
    cfg.watermark = OccupancyWidth'(JournalDepth * 3 / 4);
    port_valid = '0;
    port_req = '0;
    store_reserve = '0;
    lookup_ready = 1'b0;
    forward_read_valid = '0;
    forward_read_slot = '0;
    drain_read_valid = '0;
    drain_read_slot = '0;
    slot_hold = '0;
    free_valid = '0;
    free_count = '0;
    validate = '0;
    discard = '0;
    seen_intake = '0;
    seen_lookup = 1'b0;
    seen_forward_grant = '0;
    seen_drain_grant = '0;
    load_busy = 1'b0;
    load_squashed = 1'b0;
    load_reads_left = 0;
    load_open_pending = 1'b0;
    load_newest_pending = 1'b0;
    load_reading = '{default: 1'b0};
    load_read_open = '{default: 1'b0};
    noise_request = '{default: 1'b0};
    noise_reading = '{default: 1'b0};
    drain_noise_request = '{default: 1'b0};
    drain_noise_reading = '{default: 1'b0};
    load_delay = 0;
    port_load_out = '{default: 0};
    drain_reading = 1'b0;
    drain_ring = 1'b0;
    drain_bank = 1'b0;
    generating = 1'b0;
    expect_errors = 1'b0;
    watermark_checked = 1'b0;
    error_seen = 1'b0;
    skip_ring_checks = 1'b0;
    directed_validate = 1'b0;
    directed_discard = 1'b0;
    watermark_vp = 1'b0;
    watermark_cases_reached = 0;
    directed_core = 0;
    tag_report_ring = 1'b0;
    watch_landings = 1'b0;
    allow_discard = 1'b1;
    free_block = 1'b0;
    directed_free = 1'b0;
    held_free_cycles = 0;
    inject_bit = 0;
    repair_landed_seen = 1'b0;
    collect_tag_reports = 1'b0;
    reset_model();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Few words, so most stores coalesce, with frequent validation points
    set_traffic(40, 45, 5, 70, 75, 12);
    run_phase(MODE_LOCKSTEP, cycles / 6);
    run_phase(MODE_SPLIT, cycles / 6);

    // Many words and a slow drain fill the journal
    set_traffic(75, 10, 3, 40, 8, 200);
    run_phase(MODE_SPLIT, cycles / 6);

    // Contended banks and slow forwarding
    set_traffic(60, 25, 3, 40, 30, 40);
    noise_percent = 60;
    delay_percent = 30;
    delay_length  = 40;
    run_phase(MODE_LOCKSTEP, cycles / 6);

    // Back-to-back partial stores that read and merge
    set_traffic(90, 5, 2, 80, 40, 16);
    noise_percent = 90;
    partial_only  = 1'b1;
    run_phase(MODE_SPLIT, cycles / 6);

    // Stores pass loads that hold their slots for long, so allocation meets held slots
    set_traffic(70, 10, 4, 80, 60, 64);
    noise_percent = 20;
    delay_percent = 80;
    delay_length = 150;
    relaxed = 1'b1;
    run_phase(MODE_LOCKSTEP, cycles / 6);

    error_tests();
    empty_tests();
    close_window_tests();
    rewrite_before_repair();
    rewrite_cases();
    watermark_cases();

    $display("journal: %0d stores (%0d coalesced, %0d merged after a read), %0d loads, %0d checked",
             stat_stores, stat_coalesced, stat_merge_reads, stat_loads, stat_loads_checked);
    $display(
        "journal: %0d drained, %0d validation points, %0d discards, %0d quiet checks, %0d full cycles",
        stat_drained, stat_validates, stat_discards, stat_quiet_checks, stat_full_cycles);
    $display(
        "journal: covered %0d waits for a merge, %0d in-flight bases, %0d held reads, %0d held slots",
        cover_wait_final, cover_base_used, cover_read_captured, cover_hold_block);
    $display("journal: covered %0d bypasses, %0d full in-flight tables, %0d cycles with both ports",
             cover_bypass, cover_table_full, cover_both_ports);
    if (cover_wait_final == 0 || cover_base_used == 0 || cover_read_captured == 0 ||
        cover_bypass == 0 || cover_both_ports == 0) begin
      fail("a pipeline situation was never reached");
    end
    if (failures == 0) begin
      $display("journal: PASS");
    end else begin
      $display("journal: FAIL, %0d errors", failures);
    end
    $finish;
  end

endmodule
