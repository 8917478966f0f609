// Load forwarding unit testbench

module srr_forward_tb
  import srr_pkg::*;
#(
    parameter int unsigned Depth = JournalDepth
);

  localparam int unsigned PoolWords = 6;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned TimeoutCycles = 4000;
  localparam srr_word_addr_t PoolBase = 30'h0000_0400;
  localparam srr_word_addr_t PoolStride = 30'h0000_0040;
  localparam srr_word_addr_t DeviceBase = 30'h0010_0000;

  // Load kinds for the latency figures
  localparam int KindInflight = 0;
  localparam int KindOneRead = 1;
  localparam int KindTwoReads = 2;
  localparam int KindTwoReadsOneBank = 3;
  localparam int KindMemory = 4;
  localparam int KindDevice = 5;
  localparam int KindCount = 6;

  // Journal entry as the model keeps it
  typedef struct {
    bit             written;
    bit             validated;
    bit             newer_open;
    bit             newer_validated;
    bit             was_validated;
    srr_word_addr_t word_addr;
    srr_strb_t      mask;
    srr_word_t      data;
    srr_word_t      sram_data;
    logic [7:0]     sram_check;
    int             error_bits;
  } entry_t;

  // Journal state error expected from a lookup
  typedef struct {
    longint         due;
    bit             ctx;
    srr_word_addr_t word_addr;
  } state_error_t;

  typedef struct {
    bit             core;
    srr_word_addr_t word_addr;
    srr_strb_t      strb;
    srr_word_t      data;
    longint         land_cycle;
  } store_t;

  typedef struct {
    bit             core;
    bit             device;
    srr_word_addr_t word_addr;
    srr_strb_t      lanes;
    srr_word_t      data;
    logic [1:0]     resp;
    bit             memory;
    bit             issued;
    bit             check;
    int             kind;
    longint         accept_cycle;
  } expect_t;

  typedef struct {
    longint         due;
    bit             ctx;
    bit             validated;
    srr_ecc_class_e ecc_class;
    srr_word_addr_t word_addr;
  } verdict_t;

  typedef struct {
    longint due;
    int     slot;
  } open_read_t;

  typedef struct {
    srr_word_addr_t word_addr;
    longint         due;
  } memory_read_t;

  // Clock, reset, configuration
  logic                                clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic                                rst_n = 1'b1;
  srr_config_t                         cfg;

  // Forwarding ports
  logic                                lookup_valid;
  srr_load_lookup_t                    lookup;
  srr_load_lookup_t                    lookup_presented;
  logic              [      Depth-1:0] lookup_match;
  logic                                lookup_ready;
  srr_tag_t          [      Depth-1:0] tags;
  srr_ring_t         [NumContexts-1:0] rings;
  logic              [   NumBanks-1:0] read_valid;
  srr_slot_t         [   NumBanks-1:0] read_slot;
  logic              [   NumBanks-1:0] read_grant;
  logic              [   NumBanks-1:0] grant_enable;
  logic              [   NumBanks-1:0] read_data_valid;
  srr_journal_code_t [   NumBanks-1:0] read_code;
  logic              [      Depth-1:0] slot_hold;
  logic                                ar_valid;
  srr_axi_ax_t                         ar;
  logic                                ar_ready;
  logic                                r_valid;
  srr_axi_r_t                          r;
  logic                                r_ready;
  logic              [   NumCores-1:0] answer_valid;
  srr_load_rsp_t     [   NumCores-1:0] answer;
  logic              [NumContexts-1:0] squash;
  logic              [NumContexts-1:0] closing;
  logic              [   NumBanks-1:0] bank_closing;
  logic              [NumContexts-1:0] busy;
  srr_error_t        [NumContexts-1:0] error;

  // Give each bank the closing bit of the ring that owns it
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_closing
    assign bank_closing[bank] = (cfg.mode == MODE_SPLIT) ? closing[bank] : closing[0];
  end

  // Model state
  entry_t                   entry                    [          Depth];
  longint                   head                     [    NumContexts];
  longint                   start                    [    NumContexts];
  longint                   tail                     [    NumContexts];
  store_t                   inflight                 [    NumContexts] [$];
  expect_t                  expected                 [       NumCores] [$];
  verdict_t                 verdicts                 [              $];
  open_read_t               open_reads               [              $];
  memory_read_t             memory_reads             [       NumCores] [$];
  srr_word_t                memory                   [srr_word_addr_t];
  expect_t                  presented;
  bit                       presenting;
  bit                       r_presented;
  srr_journal_code_t        code_stage               [       NumBanks];
  bit                       code_stage_valid         [       NumBanks];
  longint                   squash_until             [    NumContexts];
  bit                       ring_closing             [    NumContexts];
  bit                       closing_hold;
  longint                   drain_pause_until;
  bit                       drain_hold;
  state_error_t             state_errors             [              $];
  int                       state_errors_reported;
  longint                   last_squash              [    NumContexts];
  longint                   ar_shown;
  longint                   cycle;
  bit                       traffic;
  bit                       inject_double;
  bit                       last_core;
  srr_word_addr_t           recent_word              [       NumCores];
  int                       errors;

  // Coverage counters
  int                       loads;
  int                       loads_inflight;
  int                       loads_open;
  int                       loads_newest;
  int                       loads_two_reads_one_bank;
  int                       loads_waiting;
  int                       loads_memory;
  int                       loads_device;
  int                       loads_dropped;
  int                       answers;
  int                       squashes;
  int                       singles_reported;
  int                       doubles_reported;
  int                       validated_reported;
  int                       validations;
  int                       closes;
  int                       closing_reads;
  int                       closing_upsets;
  int                       drains;

  int                       latency_min              [      KindCount];
  logic              [63:0] random_state;

  assign read_grant = read_valid & grant_enable;

  // Device reads toward the replay entries
  logic           [NumCores-1:0] device_issue;
  srr_word_addr_t                device_addr;
  logic           [NumCores-1:0] device_fill;
  srr_load_rsp_t                 device_fill_rsp;
  logic                          device_fill_live;
  int                            device_ars            [NumCores];
  int                            device_issues         [NumCores];
  int                            device_fills          [NumCores];
  int                            device_fills_squashed;

  srr_forward #(
      .JournalDepth(Depth)
  ) dut (
      .clk_i                            (clk),
      .rst_ni                           (rst_n),
      .cfg_i                            (cfg),
      .journal_forward_lookup_valid_i   (lookup_valid),
      .journal_forward_lookup_i         (lookup_presented),
      .journal_forward_lookup_match_i   (lookup_match),
      .forward_journal_lookup_ready_o   (lookup_ready),
      .journal_tags_i                   (tags),
      .journal_rings_i                  (rings),
      .journal_forward_closing_i        (bank_closing),
      .forward_journal_read_valid_o     (read_valid),
      .forward_journal_read_slot_o      (read_slot),
      .journal_forward_read_grant_i     (read_grant),
      .journal_forward_read_data_valid_i(read_data_valid),
      .journal_forward_read_code_i      (read_code),
      .forward_journal_slot_hold_o      (slot_hold),
      .forward_mem_ar_valid_o           (ar_valid),
      .forward_mem_ar_o                 (ar),
      .mem_forward_ar_ready_i           (ar_ready),
      .mem_forward_r_valid_i            (r_valid),
      .mem_forward_r_i                  (r),
      .forward_mem_r_ready_o            (r_ready),
      .forward_port_load_valid_o        (answer_valid),
      .forward_port_load_rsp_o          (answer),
      .forward_port_device_issue_o      (device_issue),
      .forward_port_device_addr_o       (device_addr),
      .forward_port_device_fill_o       (device_fill),
      .forward_port_device_fill_rsp_o   (device_fill_rsp),
      .forward_port_device_fill_live_o  (device_fill_live),
      .seq_forward_squash_i             (squash),
      .forward_seq_decode_busy_o        (busy),
      .forward_seq_error_o              (error),
      .apb_forward_selftest_enable_i    (1'b0),
      .apb_forward_selftest_pattern_i   ('0),
      .forward_apb_selftest_o           ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Every device read is reported once at issue and its response once, squashed or not
  initial begin
    for (int core = 0; core < NumCores; core++) begin
      device_ars[core] = 0;
      device_issues[core] = 0;
      device_fills[core] = 0;
    end
    device_fills_squashed = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        if (ar_valid && ar_ready && ar.cache == 4'b0000 && ar.id == MemReadIdBase + 4'(core)) begin
          device_ars[core]++;
        end
        if (device_issue[core]) begin
          device_issues[core]++;
          if (device_addr != DeviceBase + srr_word_addr_t'(core)) begin
            fail($sformatf("device read of core %0d reported at word 0x%08h", core, device_addr));
          end
        end
        if (device_fill[core]) begin
          device_fills[core]++;
          device_fills_squashed += int'(!device_fill_live);
          if (!(r_valid && r_ready) || device_fill_rsp.data != r.data) begin
            fail($sformatf("device fill of core %0d does not carry the read response", core));
          end
        end
      end
    end
  end

  // Draw a pseudo-random number below a bound
  function automatic int unsigned draw(int unsigned bound);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return bound == 0 ? 0 : int'(random_state[47:16] % 32'(bound));
  endfunction

  function automatic bit chance(int unsigned percent);
    return draw(100) < percent;
  endfunction

  // Encode a journal word with the code's parity-check rows
  function automatic logic [7:0] encode(srr_word_addr_t word_addr, srr_strb_t mask,
                                        srr_word_t data);
    srr_journal_info_t info;
    logic [7:0] check;
    info = '{word_addr: word_addr, mask: mask, device: 1'b0, data: data};
    for (int row = 0; row < 8; row++) begin
      check[row] = ^(info & srr_hsiao_pkg::HsiaoJournalRows[row]);
    end
    return check;
  endfunction

  // Tag check bits, so that the checker sees every tag intact
  function automatic srr_tag_check_t encode_tag(srr_word_addr_t word_addr, srr_strb_t mask);
    logic [TagInfoWidth-1:0] info;
    srr_tag_check_t check;
    info = {word_addr, mask, 1'b0};
    for (int row = 0; row < int'(TagCheckWidth); row++) begin
      check[row] = ^(info & srr_hsiao_pkg::HsiaoTagRows[row]);
    end
    return check;
  endfunction

  function automatic int ring_size();
    return cfg.mode == MODE_SPLIT ? int'(Depth / 2) : int'(Depth);
  endfunction

  function automatic int slot_of(int ctx, longint position);
    int index;
    index = int'(position % longint'(ring_size()));
    return cfg.mode == MODE_SPLIT ? index * 2 + ctx : index;
  endfunction

  function automatic int context_of_core(int core);
    return cfg.mode == MODE_SPLIT ? core : 0;
  endfunction

  function automatic srr_word_addr_t pool_word(int core, int index);
    return PoolBase + PoolStride * srr_word_addr_t'(core) + srr_word_addr_t'(index);
  endfunction

  // The last pool word of each core is never stored to and answers SLVERR
  function automatic srr_word_addr_t error_word(int core);
    return pool_word(core, PoolWords);
  endfunction

  function automatic srr_word_t memory_word(srr_word_addr_t word_addr);
    return memory.exists(word_addr) ? memory[word_addr] : 32'h0;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("forward: ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Drive the tag flops from the model
  always_comb begin
    for (int slot = 0; slot < int'(Depth); slot++) begin
      tags[slot].written = entry[slot].written;
      tags[slot].validated = entry[slot].validated;
      tags[slot].device = 1'b0;
      tags[slot].newer_open = entry[slot].newer_open;
      tags[slot].newer_validated = entry[slot].newer_validated;
      tags[slot].word_addr = entry[slot].word_addr;
      tags[slot].mask = entry[slot].mask;
      tags[slot].check = encode_tag(entry[slot].word_addr, entry[slot].mask);
    end
  end

  // Select the open entry of the lookup from its match and the live tags, as the journal's match
  // stage does
  always_comb begin
    lookup_presented = lookup;
    lookup_presented.open_slot = '0;
    lookup_presented.open_mask = '0;
    for (int slot = 0; slot < int'(Depth); slot++) begin
      if (lookup_match[slot] && tags[slot].written && !tags[slot].validated) begin
        lookup_presented.open_slot |= SlotWidth'(slot);
        lookup_presented.open_mask |= tags[slot].mask;
      end
    end
  end

  // Drive the ring pointers from the model
  always_comb begin
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      rings[ctx].head = SlotWidth'(head[ctx] % longint'(ring_size()));
      rings[ctx].start = SlotWidth'(start[ctx] % longint'(ring_size()));
      rings[ctx].tail = SlotWidth'(tail[ctx] % longint'(ring_size()));
      rings[ctx].count = OccupancyWidth'(tail[ctx] - head[ctx]);
      rings[ctx].validated_count = OccupancyWidth'(start[ctx] - head[ctx]);
    end
  end

  // Clear the model
  task automatic clear_model();
    for (int slot = 0; slot < int'(Depth); slot++) begin
      entry[slot] = '{default: '0};
    end
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      head[ctx]  = 0;
      start[ctx] = 0;
      tail[ctx]  = 0;
      inflight[ctx].delete();
      squash_until[ctx] = 0;
      last_squash[ctx]  = -1;
      ring_closing[ctx] = 1'b0;
    end
    for (int core = 0; core < int'(NumCores); core++) begin
      expected[core].delete();
      memory_reads[core].delete();
    end
    verdicts.delete();
    open_reads.delete();
    presenting = 1'b0;
    r_presented = 1'b0;
    ar_shown = 0;
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      code_stage_valid[bank] = 1'b0;
    end
  endtask

  // Hold the forwarding inputs idle during reset
  task automatic drive_idle();
    lookup_valid <= 1'b0;
    lookup <= '0;
    lookup_match <= '0;
    read_data_valid <= '0;
    read_code <= '0;
    r_valid <= 1'b0;
    r <= '0;
    ar_ready <= 1'b0;
    grant_enable <= '0;
    squash <= '0;
    closing <= '0;
  endtask

  // Build the expected answer of a load from the model, newest byte first
  function automatic expect_t build_load(int core, bit device, srr_word_addr_t word_addr,
                                         srr_strb_t lanes, output srr_strb_t inflight_lanes,
                                         output srr_word_t inflight_data,
                                         output logic [Depth-1:0] match);
    expect_t load;
    int ctx;
    int open_slot;
    int newest_slot;
    srr_strb_t open_mask;
    srr_strb_t newest_mask;
    bit waits;
    ctx = context_of_core(core);
    load = '{default: '0};
    load.core = 1'(core);
    load.device = device;
    load.word_addr = word_addr;
    load.lanes = lanes;
    load.check = 1'b1;
    inflight_lanes = '0;
    inflight_data = '0;
    match = '0;
    open_slot = -1;
    newest_slot = -1;
    open_mask = '0;
    newest_mask = '0;
    waits = 1'b0;

    // Match the word against the ring
    for (longint position = head[ctx]; position < tail[ctx]; position++) begin
      int slot;
      slot = slot_of(ctx, position);
      if (entry[slot].written && entry[slot].word_addr == word_addr) begin
        match[slot] = 1'b1;
        if (entry[slot].error_bits > 1) begin
          load.check = 1'b0;
        end
        if (!entry[slot].validated) begin
          open_slot = slot;
          open_mask = entry[slot].mask;
        end else if (!entry[slot].newer_validated) begin
          newest_slot = slot;
          newest_mask = entry[slot].mask;
        end
      end
    end

    // Collect the newest in-flight byte per lane
    foreach (inflight[ctx][index]) begin
      if (inflight[ctx][index].core == 1'(core) &&
          inflight[ctx][index].word_addr == word_addr) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (inflight[ctx][index].strb[lane]) begin
            inflight_lanes[lane] = 1'b1;
            inflight_data[8*lane+:8] = inflight[ctx][index].data[8*lane+:8];
          end
        end
      end
    end

    // Pick each needed byte
    for (int lane = 0; lane < 4; lane++) begin
      bit found;
      found = 1'b0;
      if (!lanes[lane]) begin
        continue;
      end
      if (!device && inflight_lanes[lane]) begin
        load.data[8*lane+:8] = inflight_data[8*lane+:8];
        found = 1'b1;
      end
      for (
          longint position = tail[ctx] - 1; !device && !found && position >= head[ctx]; position--
      ) begin
        int slot;
        slot = slot_of(ctx, position);
        if (entry[slot].written && entry[slot].word_addr == word_addr &&
            entry[slot].mask[lane]) begin
          load.data[8*lane+:8] = entry[slot].data[8*lane+:8];
          found = 1'b1;
          if (entry[slot].validated && entry[slot].newer_validated && !newest_mask[lane] &&
              !open_mask[lane]) begin
            waits = 1'b1;
          end
        end
      end
      if (!found) begin
        srr_word_t stored;
        stored = memory_word(word_addr);
        load.data[8*lane+:8] = stored[8*lane+:8];
      end
      if (device || !(inflight_lanes[lane] || open_mask[lane] || newest_mask[lane])) begin
        load.memory = 1'b1;
      end
    end
    if (device) begin
      inflight_lanes = '0;
      match = '0;
    end
    load.resp = (load.memory && word_addr == error_word(core)) ? AxiRespSlverr : AxiRespOkay;

    // Count what the load exercises
    loads++;
    loads_inflight += int'(|(inflight_lanes & lanes));
    loads_open += int'(|(open_mask & lanes & ~inflight_lanes));
    loads_newest += int'(|(newest_mask & lanes & ~inflight_lanes & ~open_mask));
    loads_two_reads_one_bank += int'(|(open_mask & lanes & ~inflight_lanes) &&
                                     |(newest_mask & lanes & ~inflight_lanes & ~open_mask) &&
                                     open_slot % 2 == newest_slot % 2);
    loads_waiting += int'(waits);

    // Sort the load by its sources for the latency figures
    if (device) begin
      load.kind = KindDevice;
    end else if (load.memory) begin
      load.kind = KindMemory;
    end else if (|(open_mask & lanes & ~inflight_lanes) &&
                 |(newest_mask & lanes & ~inflight_lanes & ~open_mask)) begin
      load.kind = open_slot % 2 == newest_slot % 2 ? KindTwoReadsOneBank : KindTwoReads;
    end else if (|((open_mask | newest_mask) & lanes & ~inflight_lanes)) begin
      load.kind = KindOneRead;
    end else begin
      load.kind = KindInflight;
    end
    loads_memory += int'(load.memory);
    loads_device += int'(device);
    return load;
  endfunction

  // Draw the lanes of a load or store
  function automatic srr_strb_t draw_lanes();
    case (draw(
        3
    ))
      0: return srr_strb_t'(1 << draw(4));
      1: return chance(50) ? 4'b0011 : 4'b1100;
      default: return 4'b1111;
    endcase
  endfunction

  // Land the oldest in-flight store of a context if its time has come
  task automatic land_store(int ctx, logic [Depth-1:0] hold, logic [Depth-1:0] presented_match);
    store_t store;
    int target;
    if (inflight[ctx].size() == 0 || inflight[ctx][0].land_cycle > cycle) begin
      return;
    end
    store  = inflight[ctx][0];
    target = -1;
    for (longint position = start[ctx]; position < tail[ctx]; position++) begin
      int slot;
      slot = slot_of(ctx, position);
      if (entry[slot].written && entry[slot].word_addr == store.word_addr) begin
        target = slot;
      end
    end

    // Coalesce into the open entry
    if (target >= 0) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (store.strb[lane]) begin
          entry[target].data[8*lane+:8] = store.data[8*lane+:8];
        end
      end
      entry[target].mask |= store.strb;
      entry[target].sram_data  = entry[target].data;
      entry[target].sram_check = encode(store.word_addr, entry[target].mask, entry[target].data);
      entry[target].error_bits = 0;
      void'(inflight[ctx].pop_front());
      return;
    end

    // Allocate at the tail unless the ring is full or the slot is held
    if (tail[ctx] - head[ctx] >= longint'(ring_size())) begin
      return;
    end
    target = slot_of(ctx, tail[ctx]);
    if (hold[target] || presented_match[target] || entry[target].written) begin
      return;
    end
    for (longint position = head[ctx]; position < tail[ctx]; position++) begin
      int slot;
      slot = slot_of(ctx, position);
      if (entry[slot].written && entry[slot].validated && entry[slot].word_addr == store.word_addr)
      begin
        entry[slot].newer_open = 1'b1;
      end
    end
    entry[target] = '{default: '0};
    entry[target].written = 1'b1;
    entry[target].word_addr = store.word_addr;
    entry[target].mask = store.strb;
    entry[target].data = store.data;
    entry[target].sram_data = store.data;
    entry[target].sram_check = encode(store.word_addr, store.strb, store.data);
    tail[ctx]++;
    void'(inflight[ctx].pop_front());
  endtask

  task automatic validate(int ctx);
    for (longint position = head[ctx]; position < tail[ctx]; position++) begin
      int slot;
      slot = slot_of(ctx, position);
      if (position >= start[ctx]) begin
        entry[slot].validated = 1'b1;
        entry[slot].was_validated = 1'b1;
      end
      if (entry[slot].newer_open) begin
        entry[slot].newer_open = 1'b0;
        entry[slot].newer_validated = 1'b1;
      end
    end
    start[ctx] = tail[ctx];
    validations++;
  endtask

  task automatic discard(int ctx);
    for (longint position = head[ctx]; position < tail[ctx]; position++) begin
      int slot;
      slot = slot_of(ctx, position);
      entry[slot].newer_open = 1'b0;
      if (position >= start[ctx]) begin
        entry[slot].written   = 1'b0;
        entry[slot].validated = 1'b0;
      end
    end
    tail[ctx] = start[ctx];
    inflight[ctx].delete();
    squash_until[ctx] = cycle + 2 + longint'(draw(12));
    squashes++;
  endtask

  task automatic drain(int ctx);
    int slot;
    if (head[ctx] >= start[ctx]) begin
      return;
    end
    slot = slot_of(ctx, head[ctx]);
    if (!memory.exists(entry[slot].word_addr)) begin
      memory[entry[slot].word_addr] = '0;
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (entry[slot].mask[lane]) begin
        memory[entry[slot].word_addr][8*lane+:8] = entry[slot].data[8*lane+:8];
      end
    end
    entry[slot].written = 1'b0;
    entry[slot].validated = 1'b0;
    entry[slot].newer_open = 1'b0;
    entry[slot].newer_validated = 1'b0;
    head[ctx]++;
    drains++;
  endtask

  // Flip bits of a stored word; double flips only where no load is waiting on the word
  task automatic inject_error();
    int slot;
    int first;
    int second;
    int written[$];
    for (int index = 0; index < int'(Depth); index++) begin
      if (entry[index].written && entry[index].error_bits == 0) begin
        written.push_back(index);
      end
    end
    if (written.size() == 0) begin
      return;
    end
    slot   = written[draw(written.size())];
    first  = int'(draw(40));
    second = (first + 1 + int'(draw(39))) % 40;
    if (inject_double) begin
      for (int core = 0; core < int'(NumCores); core++) begin
        foreach (expected[core][index]) begin
          if (expected[core][index].word_addr == entry[slot].word_addr) begin
            return;
          end
        end
      end
      if (presenting && presented.word_addr == entry[slot].word_addr) begin
        return;
      end
    end
    for (int flip = 0; flip < (inject_double ? 2 : 1); flip++) begin
      int position;
      position = flip == 0 ? first : second;
      if (position < 32) begin
        entry[slot].sram_data[position] ^= 1'b1;
      end else begin
        entry[slot].sram_check[position-32] ^= 1'b1;
      end
    end
    entry[slot].error_bits = inject_double ? 2 : 1;
  endtask

  // Check a load answer against the oldest expectation of its core
  task automatic check_answer(int core);
    expect_t load;
    int latency;
    if (expected[core].size() == 0) begin
      fail($sformatf("core %0d answered with no load outstanding", core));
      return;
    end
    load = expected[core].pop_front();
    answers++;
    latency = int'(cycle - load.accept_cycle);
    if (latency < latency_min[load.kind]) begin
      latency_min[load.kind] = latency;
    end
    if (load.memory && !load.issued) begin
      fail($sformatf("core %0d load of %h answered without its memory read", core, load.word_addr));
    end
    if (!load.check) begin
      return;
    end
    for (int lane = 0; lane < 4; lane++) begin
      if (load.lanes[lane] && answer[core].data[8*lane+:8] !== load.data[8*lane+:8]) begin
        fail($sformatf(
             "core %0d load of %h lanes %b: got %h, expected %h",
             core,
             load.word_addr,
             load.lanes,
             answer[core].data,
             load.data
             ));
        break;
      end
    end
    if (answer[core].resp !== load.resp) begin
      fail($sformatf(
           "core %0d load of %h: resp %0d, expected %0d",
           core,
           load.word_addr,
           answer[core].resp,
           load.resp
           ));
    end
  endtask

  // Compare the state error reports with the lookups that must raise one. The sequencer escalates
  // on such a report, which the bench stands in for with a squash of the context.
  task automatic check_state_errors();
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      bit expected_now;
      srr_word_addr_t word_addr;
      expected_now = 1'b0;
      word_addr = '0;
      foreach (state_errors[index]) begin
        if (state_errors[index].due == cycle && state_errors[index].ctx == 1'(ctx)) begin
          expected_now = 1'b1;
          word_addr = state_errors[index].word_addr;
        end
      end
      if (error[ctx].valid && error[ctx].cause == ERR_JOURNAL_STATE) begin
        if (!expected_now) begin
          fail($sformatf("context %0d reported a state error that no lookup caused", ctx));
        end else if (!error[ctx].validated || error[ctx].addr != {word_addr, 2'b00}) begin
          fail($sformatf(
               "context %0d state error validated %0b at %h, expected %h",
               ctx,
               error[ctx].validated,
               error[ctx].addr,
               {
                 word_addr, 2'b00
               }
               ));
        end else begin
          state_errors_reported++;
          squash_until[ctx] = cycle + 4;
        end
      end else if (expected_now) begin
        fail($sformatf("context %0d missed a state error for the lookup of %h", ctx, word_addr));
      end
    end
    state_errors = state_errors.find(item) with (item.due > cycle);
  endtask

  // Compare the error outputs with the decodes due in this cycle
  task automatic check_errors();
    check_state_errors();
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      int best;
      int matched;
      best = 0;
      matched = 0;
      if (error[ctx].valid && error[ctx].cause == ERR_JOURNAL_STATE) begin
        continue;
      end
      foreach (verdicts[index]) begin
        if (verdicts[index].due == cycle && verdicts[index].ctx == 1'(ctx)) begin
          int rank;
          rank = !verdicts[index].validated ? 2 : (verdicts[index].ecc_class == ECC_DOUBLE ? 3 : 1);
          best = rank > best ? rank : best;
        end
      end
      if (best == 0) begin
        if (error[ctx].valid) begin
          fail($sformatf("context %0d reported an error that no decode produced", ctx));
        end
        continue;
      end
      if (!error[ctx].valid) begin
        fail($sformatf("context %0d missed a decode error", ctx));
        continue;
      end
      foreach (verdicts[index]) begin
        if (verdicts[index].due == cycle && verdicts[index].ctx == 1'(ctx)) begin
          int rank;
          srr_error_cause_e cause;
          rank = !verdicts[index].validated ? 2 : (verdicts[index].ecc_class == ECC_DOUBLE ? 3 : 1);
          cause = verdicts[index].ecc_class == ECC_DOUBLE ? ERR_JOURNAL_DOUBLE : ERR_JOURNAL_SINGLE;
          if (rank == best && error[ctx].cause == cause &&
              error[ctx].validated == verdicts[index].validated &&
              error[ctx].uncorrectable == (rank == 3) &&
              error[ctx].addr == {verdicts[index].word_addr, 2'b00}) begin
            matched = 1;
          end
        end
      end
      if (matched == 0) begin
        fail($sformatf(
             "context %0d error report cause %0d validated %0b uncorrectable %0b at %h",
             ctx,
             error[ctx].cause,
             error[ctx].validated,
             error[ctx].uncorrectable,
             error[ctx].addr
             ));
        foreach (verdicts[index]) begin
          if (verdicts[index].due == cycle) begin
            $display("forward:   expected context %0d class %0d validated %0b at %h",
                     verdicts[index].ctx, verdicts[index].ecc_class, verdicts[index].validated, {
                     verdicts[index].word_addr, 2'b00});
          end
        end
      end else if (error[ctx].cause == ERR_JOURNAL_DOUBLE) begin
        doubles_reported++;
        validated_reported += int'(error[ctx].validated);
      end else begin
        singles_reported++;
        validated_reported += int'(error[ctx].validated);
      end
    end
    verdicts = verdicts.find(item) with (item.due > cycle);
  endtask

  // One clock edge of the journal, memory and sequencer models
  task automatic step();
    logic [Depth-1:0] hold;
    logic [Depth-1:0] presented_match;
    logic [NumContexts-1:0] squash_now;
    logic [NumContexts-1:0] busy_now;
    logic [NumContexts-1:0] closing_now;
    bit lookup_taken;
    expect_t next_load;
    bit next_present;
    srr_strb_t next_inflight_lanes;
    srr_word_t next_inflight_data;
    logic [Depth-1:0] next_match;

    // Sample the outputs of the cycle that ends now
    hold = slot_hold;
    presented_match = lookup_match;
    squash_now = squash;
    busy_now = busy;
    closing_now = closing;
    lookup_taken = presenting && lookup_valid && lookup_ready;

    // Accept the presented lookup
    if (lookup_taken) begin
      if (squash_now[context_of_core(int'(presented.core))]) begin
        loads_dropped++;
      end else begin
        presented.accept_cycle = cycle;
        expected[presented.core].push_back(presented);
      end
      presenting = 1'b0;
    end

    // Check answers, skipping cores whose port ignores them while squashed
    for (int core = 0; core < int'(NumCores); core++) begin
      if (answer_valid[core] && !squash_now[context_of_core(core)]) begin
        check_answer(core);
      end
    end

    check_errors();

    // Drop everything of a squashed context
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      if (squash_now[ctx]) begin
        for (int core = 0; core < int'(NumCores); core++) begin
          if (context_of_core(core) == ctx) begin
            loads_dropped += expected[core].size();
            expected[core].delete();
          end
        end
        verdicts = verdicts.find(item) with (!(item.ctx == 1'(ctx) && item.due <= cycle + 3));
        open_reads = open_reads.find(item) with (
            !(item.due <= cycle + 2 && (cfg.mode == MODE_LOCKSTEP ? 0 : item.slot % 2) == ctx));
      end
    end

    // Confirm that no validation hit an open entry between its read and decode
    foreach (open_reads[index]) begin
      if (open_reads[index].due == cycle && entry[open_reads[index].slot].validated) begin
        fail($sformatf(
             "slot %0d was validated while its open read was decoding", open_reads[index].slot));
      end
    end
    open_reads = open_reads.find(item) with (item.due > cycle);

    // Serve journal reads granted in this cycle
    for (int bank = 0; bank < int'(NumBanks); bank++) begin
      read_data_valid[bank] <= code_stage_valid[bank];
      read_code[bank] <= code_stage[bank];
      code_stage_valid[bank] = 1'b0;
      if (read_valid[bank] && read_grant[bank]) begin
        int slot;
        int ctx;
        slot = int'(read_slot[bank]);
        ctx  = cfg.mode == MODE_SPLIT ? slot % 2 : 0;
        if (slot % 2 != bank) begin
          fail($sformatf("bank %0d read of slot %0d", bank, slot));
        end
        if (!hold[slot]) begin
          fail($sformatf("read of slot %0d that is not held", slot));
        end
        code_stage_valid[bank] = 1'b1;
        code_stage[bank].info.word_addr = entry[slot].word_addr;
        code_stage[bank].info.mask = entry[slot].mask;
        code_stage[bank].info.device = 1'b0;
        code_stage[bank].info.data = entry[slot].sram_data;
        code_stage[bank].check = entry[slot].sram_check;
        // An unvalidated entry read while its ring closes belongs to the closing epoch
        if (entry[slot].error_bits != 0 && !squash_now[ctx]) begin
          verdicts.push_back('{due: cycle + 3, ctx: 1'(ctx),
                             validated: entry[slot].was_validated || closing_now[ctx],
                             ecc_class: entry[slot].error_bits == 1 ? ECC_CORRECTED : ECC_DOUBLE,
                             word_addr: entry[slot].word_addr});
        end
        if (!entry[slot].validated && closing_now[ctx] && !squash_now[ctx]) begin
          closing_reads++;
          closing_upsets += int'(entry[slot].error_bits != 0);
        end
        if (!entry[slot].validated && !closing_now[ctx] && !squash_now[ctx]) begin
          open_reads.push_back('{due: cycle + 2, slot: slot});
        end
      end
    end

    // Memory: address channel; a read shown during a squash of its context is an orphan
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      if (squash_now[ctx]) begin
        last_squash[ctx] = cycle;
      end
    end
    if (ar_valid && ar_ready) begin
      int core;
      bit found;
      bit orphan;
      core  = int'(ar.id) - int'(MemReadIdBase);
      found = 1'b0;
      if (core >= int'(NumCores)) begin
        fail($sformatf("read with id %0d", ar.id));
      end else begin
        orphan = last_squash[context_of_core(core)] >= ar_shown;

        // A load may also read memory for a lane whose newest entry drained after its match
        for (int pass = 0; pass < 2 && !orphan; pass++) begin
          foreach (expected[core][index]) begin
            if (!found && !expected[core][index].issued &&
                expected[core][index].accept_cycle < ar_shown &&
                (expected[core][index].memory || pass == 1) &&
                expected[core][index].word_addr == ar.addr[31:2]) begin
              expected[core][index].issued = 1'b1;
              found = 1'b1;
              if (!expected[core][index].device) begin
                expected[core][index].kind = KindMemory;
              end
              if (ar.cache != (expected[core][index].device ? 4'b0000 : 4'b0010)) begin
                fail("read with the wrong cache attribute");
              end
            end
          end
        end
        if (!found && !orphan) begin
          fail($sformatf("core %0d read of %h that no load needs", core, ar.addr));
        end
        memory_reads[core].push_back('{word_addr: ar.addr[31:2],
                                     due: cycle + 1 + longint'(draw(chance(20) ? 40 : 8))});
      end
    end
    if (!ar_valid || ar_ready) begin
      ar_shown = cycle + 1;
    end

    // Memory: read data channel, one beat per cycle in order per ID
    if (r_presented && r_ready) begin
      r_presented = 1'b0;
    end
    if (!r_presented) begin
      int core;
      core = int'(draw(NumCores));
      for (int attempt = 0; attempt < int'(NumCores); attempt++) begin
        int candidate;
        candidate = (core + attempt) % int'(NumCores);
        if (memory_reads[candidate].size() != 0 && memory_reads[candidate][0].due <= cycle) begin
          memory_read_t read;
          read = memory_reads[candidate].pop_front();
          r_presented = 1'b1;
          r.id   <= MemReadIdBase + AxiIdWidth'(candidate);
          r.data <= memory_word(read.word_addr);
          r.resp <= read.word_addr == error_word(candidate) ? AxiRespSlverr : AxiRespOkay;
          r.last <= 1'b1;
          break;
        end
      end
    end
    r_valid <= r_presented;
    ar_ready <= chance(75);
    grant_enable[0] <= chance(70);
    grant_enable[1] <= chance(70);

    // Time out loads that never finish
    for (int core = 0; core < int'(NumCores); core++) begin
      if (expected[core].size() != 0 &&
          cycle - expected[core][0].accept_cycle > longint'(TimeoutCycles)) begin
        fail($sformatf("core %0d load of %h never answered", core, expected[core][0].word_addr));
        expected[core].delete();
      end
    end

    // Decide the next request of the cycle: a store or a lookup
    next_present = 1'b0;
    if (presenting) begin
      next_present = 1'b1;
    end else if (traffic) begin
      int core;
      int ctx;
      core = cfg.mode == MODE_SPLIT ? int'(!last_core) : 0;
      ctx = context_of_core(core);
      last_core = 1'(core);
      if (squash_now[ctx] || squash_until[ctx] >= cycle) begin
        // The port sends nothing while its context recovers
      end else if (expected[core].size() == 0 && inflight[ctx].size() < 4 && !ring_closing[ctx] &&
                   chance(
              45
          )) begin
        store_t store;
        store.core = 1'(core);
        store.word_addr = pool_word(core, int'(draw(PoolWords)));
        store.strb = draw_lanes();
        store.data = {16'(draw(65536)), 16'(draw(65536))};
        store.land_cycle = cycle + 1 + longint'(draw(4));
        inflight[ctx].push_back(store);
        recent_word[core] = store.word_addr;
      end else if (expected[core].size() < int'(LoadsPerCore) && chance(70)) begin
        bit device;
        srr_word_addr_t word_addr;
        device = chance(3) && head[ctx] == tail[ctx] && inflight[ctx].size() == 0;
        word_addr = device ? DeviceBase + srr_word_addr_t'(core) :
            chance(50) ? recent_word[core] : pool_word(core, int'(draw(PoolWords + 1)));
        next_load = build_load(
            core,
            device,
            word_addr,
            draw_lanes(),
            next_inflight_lanes,
            next_inflight_data,
            next_match
        );
        presented = next_load;
        presenting = 1'b1;
        next_present = 1'b1;
        lookup_valid <= 1'b1;
        lookup.core <= 1'(core);
        lookup.device <= device;
        lookup.word_addr <= word_addr;
        lookup.lanes <= next_load.lanes;
        lookup.inflight_lanes <= next_inflight_lanes;
        lookup.inflight_data <= next_inflight_data;
        lookup_match <= next_match;
      end
    end
    if (!next_present) begin
      lookup_valid <= 1'b0;
      lookup_match <= '0;
    end

    // Sequencer and journal updates at this edge
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      land_store(ctx, hold, presented_match);
    end
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      if (cfg.mode == MODE_LOCKSTEP && ctx != 0) begin
        continue;
      end
      // A VP with stores in flight leaves the ring closing until they have landed, and the
      // journal takes no new store of the ring and holds any discard meanwhile
      if (ring_closing[ctx]) begin
        if (inflight[ctx].size() == 0 && !closing_hold) begin
          validate(ctx);
          ring_closing[ctx] = 1'b0;
        end
      end else if (traffic && !busy_now[ctx] && !squash_now[ctx] && squash_until[ctx] < cycle &&
                   chance(
              6
          )) begin
        if (inflight[ctx].size() == 0) begin
          validate(ctx);
        end else begin
          ring_closing[ctx] = 1'b1;
          closes++;
        end
      end else if (traffic && !squash_now[ctx] && squash_until[ctx] < cycle && chance(
              1
          ) && draw(
              4
          ) == 0) begin
        discard(ctx);
      end
      if (!drain_hold && (cycle > drain_pause_until || !traffic) && chance(12)) begin
        drain(ctx);
      end
    end
    if (traffic && chance(1) && draw(3) == 0) begin
      drain_pause_until = cycle + 50 + longint'(draw(300));
    end
    if (traffic && chance(3)) begin
      inject_error();
    end
    for (int ctx = 0; ctx < int'(NumContexts); ctx++) begin
      squash[ctx]  <= squash_until[ctx] > cycle;
      closing[ctx] <= ring_closing[ctx];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      drive_idle();
    end else begin
      step();
      cycle++;
    end
  end

  // Run one mode with random traffic, then let it settle
  task automatic run_mode(srr_mode_e mode, bit doubles);
    $display("forward: %s mode, %0d cycles of random traffic%s",
             mode == MODE_SPLIT ? "split" : "lockstep", RandomCycles,
             doubles ? " with double-bit upsets" : "");
    rst_n = 1'b0;
    cfg = '0;
    cfg.mode = mode;
    inject_double = doubles;
    clear_model();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    traffic = 1'b1;
    repeat (RandomCycles / 2) @(posedge clk);
    $display("forward: reset in mid-traffic");
    #1 rst_n = 1'b0;
    clear_model();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (RandomCycles / 2) @(posedge clk);
    traffic = 1'b0;
    $display("forward: settling");
    repeat (TimeoutCycles) @(posedge clk);
    for (int core = 0; core < int'(NumCores); core++) begin
      if (expected[core].size() != 0) begin
        fail($sformatf("core %0d ended with %0d loads unanswered", core, expected[core].size()));
      end
    end
  endtask

  // Write one validated entry of ring 0 into the model
  task automatic place_entry(longint position, srr_word_addr_t word_addr, srr_word_t data,
                             bit newer_validated);
    int slot;
    slot = slot_of(0, position);
    entry[slot] = '{default: '0};
    entry[slot].written = 1'b1;
    entry[slot].validated = 1'b1;
    entry[slot].was_validated = 1'b1;
    entry[slot].newer_validated = newer_validated;
    entry[slot].word_addr = word_addr;
    entry[slot].mask = 4'b0001;
    entry[slot].data = data;
    entry[slot].sram_data = data;
    entry[slot].sram_check = encode(word_addr, 4'b0001, data);
  endtask

  // Present one load of byte 0 of a word on core 0, expecting a state error or not
  task automatic present_load(srr_word_addr_t word_addr, bit state_error);
    expect_t load;
    srr_strb_t inflight_lanes;
    srr_word_t inflight_data;
    logic [Depth-1:0] match;
    @(posedge clk);
    #1;
    load = build_load(0, 1'b0, word_addr, 4'b0001, inflight_lanes, inflight_data, match);
    presented = load;
    presenting = 1'b1;
    lookup_valid = 1'b1;
    lookup = '0;
    lookup.core = 1'b0;
    lookup.word_addr = word_addr;
    lookup.lanes = 4'b0001;
    lookup.inflight_lanes = inflight_lanes;
    lookup.inflight_data = inflight_data;
    lookup_match = match;
    if (state_error) begin
      state_errors.push_back('{due: cycle + 1, ctx: 1'b0, word_addr: word_addr});
    end
    repeat (TimeoutCycles / 4) @(posedge clk);
  endtask

  // Upsets in the newer_validated flags of two validated entries of one word. The slots wrap the
  // ring so that the OR of the two slot numbers is the older entry's slot, which a select of two
  // newest matches would read.
  task automatic test_newer_flags();
    localparam srr_word_addr_t WordA = 30'h0001_2340;
    longint wrap;
    int reported;
    $display("forward: upsets in the newer flags of validated entries");
    rst_n = 1'b0;
    cfg = '0;
    cfg.mode = MODE_LOCKSTEP;
    inject_double = 1'b0;
    traffic = 1'b0;
    drain_hold = 1'b1;
    clear_model();
    memory[WordA] = 32'h0000_0033;
    for (int index = 0; index < 3; index++) memory[WordA+srr_word_addr_t'(1+index)] = 32'h0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    wrap = longint'(Depth);
    head[0] = wrap - 2;
    start[0] = wrap + 3;
    tail[0] = wrap + 3;
    place_entry(wrap - 2, WordA, 32'h11, 1'b1);
    for (int index = 0; index < 3; index++) begin
      place_entry(wrap - 1 + longint'(index), WordA + srr_word_addr_t'(1 + index), 32'h44, 1'b0);
    end
    place_entry(wrap + 2, WordA, 32'h22, 1'b0);

    reported = state_errors_reported;
    present_load(WordA, 1'b0);
    if (state_errors_reported != reported) fail("state error for consistent newer flags");

    $display("forward: older entry loses its newer_validated flag");
    entry[slot_of(0, wrap-2)].newer_validated = 1'b0;
    present_load(WordA, 1'b1);

    if (state_errors_reported != reported + 1) begin
      fail($sformatf("%0d state errors reported, expected 1", state_errors_reported - reported));
    end

    // With no newest match the load waits for the drain and reads the newest byte from memory
    $display("forward: newest entry gains a newer_validated flag");
    entry[slot_of(0, wrap-2)].newer_validated = 1'b1;
    entry[slot_of(0, wrap+2)].newer_validated = 1'b1;
    drain_hold = 1'b0;
    present_load(WordA, 1'b0);
    if (state_errors_reported != reported + 1) fail("state error with no newest match");
    drain_hold = 1'b0;
  endtask

  // Write one open entry of ring 0 with one or two flipped data bits into the model
  task automatic place_open(longint position, srr_word_addr_t word_addr, srr_word_t data,
                            int flips);
    int slot;
    slot = slot_of(0, position);
    entry[slot] = '{default: '0};
    entry[slot].written = 1'b1;
    entry[slot].word_addr = word_addr;
    entry[slot].mask = 4'b0001;
    entry[slot].data = data;
    entry[slot].sram_data = data ^ ((flips > 1) ? 32'h0000_0208 : 32'h0000_0008);
    entry[slot].sram_check = encode(word_addr, 4'b0001, data);
    entry[slot].error_bits = flips;
  endtask

  // Check the error counters after one directed load
  task automatic expect_reports(string name, int singles, int doubles, int validated);
    if (singles_reported != singles || doubles_reported != doubles ||
        validated_reported != validated) begin
      fail($sformatf(
           "%s: %0d single, %0d double, %0d validated reports, expected %0d, %0d, %0d",
           name,
           singles_reported,
           doubles_reported,
           validated_reported,
           singles,
           doubles,
           validated
           ));
    end else begin
      $display("forward: %s reported as expected", name);
    end
  endtask

  // Upsets in unvalidated entries that loads read while their ring closes, which count as
  // validated data, and the same upset once the ring no longer closes
  task automatic test_closing_reads();
    localparam srr_word_addr_t WordB = 30'h0002_3450;
    int singles;
    int doubles;
    int validated;
    $display("forward: upsets in entries of a closing epoch");
    rst_n = 1'b0;
    cfg = '0;
    cfg.mode = MODE_LOCKSTEP;
    inject_double = 1'b0;
    traffic = 1'b0;
    drain_hold = 1'b1;
    clear_model();
    for (int index = 0; index < 3; index++) memory[WordB+srr_word_addr_t'(index)] = 32'h0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    head[0]  = 0;
    start[0] = 0;
    tail[0]  = 3;
    place_open(0, WordB, 32'h0000_005A, 1);
    place_open(1, WordB + 30'd1, 32'h0000_005B, 2);
    place_open(2, WordB + 30'd2, 32'h0000_005C, 1);
    closing_hold = 1'b1;
    ring_closing[0] = 1'b1;
    singles = singles_reported;
    doubles = doubles_reported;
    validated = validated_reported;

    present_load(WordB, 1'b0);
    expect_reports("single upset in a closing entry", singles + 1, doubles, validated + 1);
    present_load(WordB + 30'd1, 1'b0);
    expect_reports("double upset in a closing entry", singles + 1, doubles + 1, validated + 2);

    // The ring no longer closes, so the entry is open data again
    ring_closing[0] = 1'b0;
    closing_hold = 1'b0;
    present_load(WordB + 30'd2, 1'b0);
    expect_reports("single upset in an open entry", singles + 2, doubles + 1, validated + 2);
    drain_hold = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    $display("forward: seed %0d", seed);
    cycle  = 0;
    errors = 0;
    for (int kind = 0; kind < KindCount; kind++) begin
      latency_min[kind] = 1 << 30;
    end
    traffic = 1'b0;
    last_core = 1'b0;
    drain_pause_until = 0;
    drain_hold = 1'b0;
    closing_hold = 1'b0;
    state_errors_reported = 0;
    rst_n = 1'b0;
    cfg = '0;
    clear_model();
    for (int core = 0; core < int'(NumCores); core++) begin
      for (int index = 0; index <= int'(PoolWords); index++) begin
        memory[pool_word(core, index)] = {16'(draw(65536)), 16'(draw(65536))};
      end
      memory[DeviceBase+srr_word_addr_t'(core)] = 32'hD0D0_0000 | 32'(core);
    end

    run_mode(MODE_LOCKSTEP, 1'b0);
    run_mode(MODE_SPLIT, 1'b0);
    run_mode(MODE_SPLIT, 1'b1);
    test_newer_flags();
    test_closing_reads();

    $display("forward: %0d loads, %0d answered, %0d dropped by %0d squashes", loads, answers,
             loads_dropped, squashes);
    $display("forward: %0d with in-flight bytes, %0d open reads, %0d validated reads",
             loads_inflight, loads_open, loads_newest);
    $display("forward: %0d with two reads in one bank, %0d waited on older entries",
             loads_two_reads_one_bank, loads_waiting);
    $display("forward: %0d memory reads, %0d device loads, %0d validations, %0d drains",
             loads_memory, loads_device, validations, drains);
    $display("forward: shortest cycles from lookup to answer (memory answering after 2 cycles):");
    $display("forward:   in-flight bytes only %0d, one journal read %0d, two reads %0d",
             latency_min[KindInflight], latency_min[KindOneRead], latency_min[KindTwoReads]);
    $display("forward:   two reads in one bank %0d, memory %0d, device %0d",
             latency_min[KindTwoReadsOneBank], latency_min[KindMemory], latency_min[KindDevice]);
    $display("forward: %0d corrected and %0d uncorrectable decode errors reported",
             singles_reported, doubles_reported);
    $display("forward: %0d closes with stores landing, %0d reads of closing entries, %0d upset",
             closes, closing_reads, closing_upsets);
    for (int core = 0; core < NumCores; core++) begin
      $display("forward: core %0d device reads %0d, reported issues %0d, fills %0d", core,
               device_ars[core], device_issues[core], device_fills[core]);
      if (device_issues[core] != device_ars[core] || device_fills[core] != device_ars[core]) begin
        fail($sformatf("core %0d device reads, issues and fills differ", core));
      end
    end
    $display("forward: %0d device fills of squashed loads", device_fills_squashed);
    if (loads_waiting == 0 || loads_two_reads_one_bank == 0 || singles_reported == 0 ||
        doubles_reported == 0 || loads_device == 0 || squashes == 0 || closes == 0 ||
        closing_reads == 0 || closing_upsets == 0) begin
      fail("a scenario of the test plan was never exercised");
    end

    // Check that every kind of load was answered, two reads in one bank one cycle later
    for (int kind = 0; kind < KindCount; kind++) begin
      if (latency_min[kind] == 1 << 30) begin
        fail($sformatf("no load of kind %0d was ever answered", kind));
      end
    end
    if (latency_min[KindTwoReadsOneBank] != latency_min[KindTwoReads] + 1) begin
      fail($sformatf(
           "two reads in one bank took %0d cycles at best, two banks %0d",
           latency_min[KindTwoReadsOneBank],
           latency_min[KindTwoReads]
           ));
    end
    if (errors == 0) begin
      $display("forward: PASS");
    end else begin
      $display("forward: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
