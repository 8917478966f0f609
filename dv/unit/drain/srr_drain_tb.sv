// Drain engine and memory port unit testbench

module srr_drain_tb;
  import srr_pkg::*;

  parameter int unsigned JournalDepth = srr_pkg::JournalEntries;

  // Testbench address map: bit 28 names the ring, bit 29 a device word
  localparam int unsigned RingBit = 28;
  localparam int unsigned DeviceBit = 29;
  localparam int unsigned CodeDataLow = JournalCheckWidth;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned WatchdogCycles = 1_000_000;

  logic                                      clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic                                      rst_n = 1'b1;
  longint                                    cycle;
  int unsigned                               seed;
  int unsigned                               failures;
  int unsigned                               test_failures;
  int unsigned                               tests_run;

  srr_config_t                               cfg;
  int unsigned                               grant_percent;
  int unsigned                               ready_percent;
  int unsigned                               write_latency;
  int unsigned                               outstanding_limit;
  logic                                      stop;
  logic                                      reads_enabled;

  srr_tag_t          [JournalDepth-1:0]      tags;
  srr_ring_t         [ NumContexts-1:0]      rings;
  logic              [    NumBanks-1:0]      read_valid;
  srr_slot_t         [    NumBanks-1:0]      read_slot;
  logic              [    NumBanks-1:0]      read_grant;
  logic              [    NumBanks-1:0]      read_data_valid;
  srr_journal_code_t [    NumBanks-1:0]      read_code;
  logic              [ NumContexts-1:0]      free_valid;
  logic              [ NumContexts-1:0][2:0] free_count;
  logic              [ NumContexts-1:0]      free_hold;
  int unsigned                               hold_percent;
  int unsigned                               hold_cycles;
  int unsigned                               held_frees;
  logic              [ NumContexts-1:0]      idle;
  srr_error_t        [ NumContexts-1:0]      drain_error;
  int unsigned                               completed             [NumContexts];

  logic                                      aw_valid;
  srr_axi_ax_t                               aw;
  logic                                      aw_ready;
  logic                                      w_valid;
  srr_axi_w_t                                w;
  logic                                      w_ready;
  logic                                      b_valid;
  srr_axi_b_t                                b;
  logic                                      b_ready;
  logic                                      ar_valid;
  srr_axi_ax_t                               ar;
  logic                                      ar_ready;
  logic                                      r_valid;
  srr_axi_r_t                                r;
  logic                                      r_ready;
  srr_axi_req_t                              mem_req;
  srr_axi_rsp_t                              mem_rsp;

  // Expected error reports
  int unsigned                               single_expected       [ srr_addr_t];
  int unsigned                               singles_reported;
  logic                                      double_expected;
  srr_addr_t                                 double_addr;
  longint                                    double_report_cycle;
  longint                                    double_decode_cycle;
  logic                                      double_delivered;
  int unsigned                               responses_reported;

  // AW and read monitors
  logic                                      aw_valid_prev;
  logic                                      aw_handshake_prev;
  logic                                      stop_prev;
  logic                                      mem_aw_valid_prev;
  logic                                      mem_aw_handshake_prev;
  logic                                      mem_aw_new;
  int unsigned                               mem_aw_count;
  int unsigned                               mem_aw_new_count;
  int unsigned                               mem_w_count;
  int unsigned                               mem_w_last_count;
  srr_addr_t                                 read_expected_q       [          $];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Block under test
  srr_drain #(
      .JournalDepth(JournalDepth)
  ) u_drain (
      .clk_i                          (clk),
      .rst_ni                         (rst_n),
      .cfg_i                          (cfg),
      .journal_tags_i                 (tags),
      .journal_rings_i                (rings),
      .drain_journal_read_valid_o     (read_valid),
      .drain_journal_read_slot_o      (read_slot),
      .journal_drain_read_grant_i     (read_grant),
      .journal_drain_read_data_valid_i(read_data_valid),
      .journal_drain_read_code_i      (read_code),
      .drain_journal_free_valid_o     (free_valid),
      .drain_journal_free_count_o     (free_count),
      .journal_drain_free_hold_i      (free_hold),
      .drain_mem_aw_valid_o           (aw_valid),
      .drain_mem_aw_o                 (aw),
      .mem_drain_aw_ready_i           (aw_ready),
      .drain_mem_w_valid_o            (w_valid),
      .drain_mem_w_o                  (w),
      .mem_drain_w_ready_i            (w_ready),
      .mem_drain_b_valid_i            (b_valid),
      .mem_drain_b_i                  (b),
      .drain_mem_b_ready_o            (b_ready),
      .seq_drain_stop_i               (stop),
      .drain_seq_idle_o               (idle),
      .drain_seq_error_o              (drain_error),
      .apb_drain_selftest_enable_i    (1'b0),
      .apb_drain_selftest_pattern_i   ('0),
      .drain_apb_selftest_o           ()
  );

  srr_mem_port u_mem_port (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .forward_mem_ar_valid_i(ar_valid),
      .forward_mem_ar_i      (ar),
      .mem_forward_ar_ready_o(ar_ready),
      .mem_forward_r_valid_o (r_valid),
      .mem_forward_r_o       (r),
      .forward_mem_r_ready_i (r_ready),
      .drain_mem_aw_valid_i  (aw_valid),
      .drain_mem_aw_i        (aw),
      .mem_drain_aw_ready_o  (aw_ready),
      .drain_mem_w_valid_i   (w_valid),
      .drain_mem_w_i         (w),
      .mem_drain_w_ready_o   (w_ready),
      .mem_drain_b_valid_o   (b_valid),
      .mem_drain_b_o         (b),
      .drain_mem_b_ready_i   (b_ready),
      .seq_mem_stop_i        (stop),
      .mem_axi_req_o         (mem_req),
      .mem_axi_rsp_i         (mem_rsp)
  );

  // Models
  srr_drain_tb_journal #(
      .JournalDepth(JournalDepth)
  ) u_journal (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .mode_i            (cfg.mode),
      .grant_percent_i   (grant_percent),
      .read_valid_i      (read_valid),
      .read_slot_i       (read_slot),
      .read_grant_o      (read_grant),
      .read_data_valid_o (read_data_valid),
      .read_code_o       (read_code),
      .free_valid_i      (free_valid),
      .free_count_i      (free_count),
      .completed_i       (completed),
      .tags_o            (tags),
      .rings_o           (rings),
      .double_delivered_o(double_delivered)
  );

  srr_drain_tb_memory u_memory (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_i              (mem_req),
      .rsp_o              (mem_rsp),
      .ready_percent_i    (ready_percent),
      .write_latency_i    (write_latency),
      .outstanding_limit_i(outstanding_limit),
      .completed_o        (completed)
  );

  function automatic void fail(string message);
    $display("[%0d] drain_tb: ERROR %s", cycle, message);
    test_failures++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Hold the frees of a ring now and then, as a tag repair in the journal does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_hold <= '0;
    end else begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        if (free_hold[ring] && free_valid[ring]) begin
          fail($sformatf("free of ring %0d while held", ring));
        end
        if (free_hold[ring] && u_drain.free_valid_q[ring]) begin
          held_frees++;
        end
      end
      if (free_hold != '0 && hold_cycles != 0) begin
        hold_cycles--;
      end else if (free_hold != '0) begin
        free_hold <= '0;
      end else if ($urandom_range(99) < hold_percent) begin
        free_hold[$urandom_range(NumContexts-1)] <= 1'b1;
        hold_cycles = $urandom_range(8, 1);
      end
    end
  end

  // Read traffic through the memory port, checked in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar       <= '0;
      r_ready  <= 1'b0;
      read_expected_q.delete();
    end else begin
      if (ar_valid && ar_ready) begin
        read_expected_q.push_back(ar.addr);
      end
      if (r_valid && r_ready) begin
        if (read_expected_q.size() == 0) begin
          fail("R with no read outstanding");
        end else begin
          srr_addr_t addr;
          addr = read_expected_q.pop_front();
          if (r.data != (addr ^ 32'h5a5a_0000) || r.resp != AxiRespOkay || !r.last) begin
            fail($sformatf("R for %h: data %h resp %0d last %0d", addr, r.data, r.resp, r.last));
          end
        end
      end
      if (!ar_valid || ar_ready) begin
        ar_valid <= reads_enabled && ($urandom_range(99) < 30);
        ar.id    <= MemReadIdBase + AxiIdWidth'($urandom_range(1));
        ar.addr  <= {4'b0000, 26'($urandom()), 2'b00};
        ar.len   <= '0;
        ar.size  <= 3'd2;
        ar.burst <= AxiBurstIncr;
      end
      r_ready <= $urandom_range(99) < 80;
    end
  end

  // Check error reports and AW rises
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NumContexts; ring++) begin
        if (drain_error[ring].valid) begin
          case (drain_error[ring].cause)
            ERR_JOURNAL_SINGLE: begin
              if (!single_expected.exists(
                      drain_error[ring].addr
                  ) || drain_error[ring].uncorrectable || !drain_error[ring].validated ||
                      drain_error[ring].addr[RingBit] != 1'(ring)) begin
                fail($sformatf(
                     "unexpected corrected-error report at %h for ring %0d",
                     drain_error[ring].addr,
                     ring
                     ));
              end else begin
                single_expected[drain_error[ring].addr]--;
                if (single_expected[drain_error[ring].addr] == 0) begin
                  single_expected.delete(drain_error[ring].addr);
                end
                singles_reported++;
              end
            end
            ERR_JOURNAL_DOUBLE: begin
              if (!double_expected || drain_error[ring].addr != double_addr ||
                  !drain_error[ring].uncorrectable || !drain_error[ring].validated) begin
                fail($sformatf("unexpected double-error report at %h", drain_error[ring].addr));
              end
              if (double_report_cycle < 0) begin
                double_report_cycle = cycle;
              end
            end
            ERR_DRAIN_RESPONSE: begin
              if (u_memory.error_addr_q.size() == 0) begin
                fail($sformatf("write error report at %h, none expected", drain_error[ring].addr));
              end else begin
                srr_addr_t addr;
                addr = u_memory.error_addr_q.pop_front();
                if (addr != drain_error[ring].addr || addr[RingBit] != 1'(ring) ||
                    drain_error[ring].uncorrectable) begin
                  fail($sformatf(
                       "write error report at %h for ring %0d, expected %h",
                       drain_error[ring].addr,
                       ring,
                       addr
                       ));
                end
              end
              responses_reported++;
            end
            default: fail($sformatf("error cause %0d", drain_error[ring].cause));
          endcase
        end
      end

      // No new AW is presented to memory after a stop cycle, whether AWVALID rises or stays high
      // behind an accepted one
      mem_aw_new = mem_req.aw_valid && (!mem_aw_valid_prev || mem_aw_handshake_prev);
      if (mem_aw_new && stop_prev) begin
        fail($sformatf("new AW to %h presented on the memory port after the stop", mem_req.aw.addr
             ));
      end
      if (mem_aw_new) mem_aw_new_count++;
      if (mem_req.aw_valid && mem_rsp.aw_ready) mem_aw_count++;
      if (mem_req.w_valid && mem_rsp.w_ready) mem_w_count++;
      if (mem_req.w_valid && mem_rsp.w_ready && mem_req.w.last) mem_w_last_count++;

      // A new AW must not rise after a stop or an uncorrectable beat
      if (aw_valid && (!aw_valid_prev || aw_handshake_prev)) begin
        if (stop_prev) begin
          fail($sformatf("new AW at %h after the stop", aw.addr));
        end
        if (double_report_cycle >= 0 && cycle >= double_report_cycle - 1) begin
          fail($sformatf("new AW at %h after the double error report", aw.addr));
        end
        if (double_decode_cycle >= 0 && cycle > double_decode_cycle) begin
          fail($sformatf("new AW at %h after the double error was decoded", aw.addr));
        end
      end

      // Every read is taken at a full grant rate, so the first delivery is the decode
      if (double_delivered && grant_percent == 100 && double_decode_cycle < 0) begin
        double_decode_cycle = cycle;
      end
    end
    aw_valid_prev         <= rst_n && aw_valid;
    aw_handshake_prev     <= rst_n && aw_valid && aw_ready;
    stop_prev             <= stop;
    mem_aw_valid_prev     <= rst_n && mem_req.aw_valid;
    mem_aw_handshake_prev <= rst_n && mem_req.aw_valid && mem_rsp.aw_ready;
  end

  // Reset every model together with the block
  task automatic reset_all(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_test(string name, srr_mode_e mode, int unsigned grant, int unsigned ready,
                            int unsigned latency, int unsigned limit);
    $display("[%0d] drain_tb: test %s (%s, grant %0d%%, ready %0d%%, latency %0d)", cycle, name,
             mode.name(), grant, ready, latency);
    cfg               = '0;
    cfg.mode          = mode;
    grant_percent     = grant;
    ready_percent     = ready;
    write_latency     = latency;
    outstanding_limit = limit;
    stop              = 1'b0;
    reads_enabled     = 1'b0;
    hold_percent      = 0;
    test_failures     = 0;
    single_expected.delete();
    singles_reported     = 0;
    double_expected      = 1'b0;
    double_report_cycle  = -1;
    double_decode_cycle  = -1;
    responses_reported   = 0;
    u_memory.slverr_base = '0;
    u_memory.slverr_end  = '0;
    u_memory.decerr_base = '0;
    u_memory.decerr_end  = '0;
    u_memory.aw_block    = 1'b0;
    u_memory.w_block     = 1'b0;
    reset_all(4);
    u_memory.clear_statistics();
    tests_run++;
  endtask

  task automatic validate(int unsigned ring);
    u_journal.validate(ring);
    u_memory.validate(ring);
  endtask

  // Push one entry and expect its write; a single flipped bit must come back as a correction
  task automatic push_entry(int unsigned ring, srr_addr_t addr, srr_strb_t mask, logic device,
                            srr_word_t data, logic [JournalCodeWidth-1:0] flip);
    if ($countones(flip) == 1) begin
      if (single_expected.exists(addr)) begin
        single_expected[addr]++;
      end else begin
        single_expected[addr] = 1;
      end
    end
    u_journal.push(ring, addr[AddrWidth-1:2], mask, device, data, flip);
    u_memory.expect_write(ring, addr[AddrWidth-1:2], data, mask, device);
  endtask

  // Push entries into one ring: sequential runs, device words, error injection, VPs
  task automatic produce(int unsigned ring, int unsigned count, int unsigned run_max,
                         int unsigned device_percent, int unsigned validate_max,
                         int unsigned single_percent, int signed double_at,
                         int unsigned per_cycle = 1, int unsigned gap_max = 0);
    srr_addr_t                          next_addr;
    srr_addr_t                          addr;
    int unsigned                        run_left;
    int unsigned                        since_validate;
    int unsigned                        validate_after;
    int unsigned                        since_injection;
    int unsigned                        pushed;
    int unsigned                        this_cycle;
    logic                               device;
    srr_strb_t                          mask;
    srr_word_t                          data;
    logic        [JournalCodeWidth-1:0] flip;
    run_left        = 0;
    since_validate  = 0;
    since_injection = 4;
    pushed          = 0;
    next_addr       = '0;
    validate_after  = $urandom_range(validate_max, 1);
    this_cycle      = per_cycle;
    while (pushed < count) begin
      if (this_cycle == per_cycle) begin
        repeat ($urandom_range(gap_max) + 1) @(negedge clk);
        this_cycle = 0;
      end
      this_cycle++;
      if (u_journal.space(ring) == 0) begin
        this_cycle = per_cycle;
        if (u_journal.open_count(ring) != 0) begin
          validate(ring);
          since_validate = 0;
        end
        continue;
      end

      // Pick the address
      device = $urandom_range(99) < device_percent;
      if (device) begin
        addr = {2'b00, 1'b1, 1'(ring), 24'($urandom()), 4'b0000};
      end else begin
        if (run_left == 0) begin
          run_left  = $urandom_range(run_max, 1);
          next_addr = {2'b00, 1'b0, 1'(ring), 26'($urandom()), 2'b00};
          if ($urandom_range(3) == 0) begin
            next_addr[11:2] = 10'h3ff - 10'($urandom_range(3));
          end
        end
        addr      = {3'b000, 1'(ring), next_addr[27:0]};
        next_addr = next_addr + 32'd4;
        run_left--;
      end
      mask = srr_strb_t'($urandom_range(15, 1));
      data = $urandom();

      // Inject errors into the code word
      flip = '0;
      if (int'(pushed) == double_at) begin
        flip[CodeDataLow+3] = 1'b1;
        flip[CodeDataLow+17] = 1'b1;
        double_expected = 1'b1;
        double_addr = addr;
      end else if (since_injection >= 4 && $urandom_range(99) < single_percent) begin
        flip[$urandom_range(JournalCodeWidth-1)] = 1'b1;
        since_injection = 0;
      end
      since_injection++;

      push_entry(ring, addr, mask, device, data, flip);
      pushed++;
      since_validate++;
      if (since_validate >= validate_after) begin
        validate(ring);
        since_validate = 0;
        validate_after = $urandom_range(validate_max, 1);
      end
    end
    @(negedge clk);
    validate(ring);
  endtask

  task automatic wait_drained();
    longint deadline;
    deadline = cycle + longint'(TimeoutCycles);
    while (cycle < deadline) begin
      @(negedge clk);
      if (u_memory.expected_left(
              0
          ) == 0 && u_memory.expected_left(
              1
          ) == 0 && u_journal.occupied(
              0
          ) == 0 && u_journal.occupied(
              1
          ) == 0 && (&idle) && read_expected_q.size() == 0 && !ar_valid) begin
        return;
      end
    end
    fail($sformatf(
         "timeout: %0d and %0d writes left, %0d and %0d entries in the journal",
         u_memory.expected_left(
             0
         ),
         u_memory.expected_left(
             1
         ),
         u_journal.occupied(
             0
         ),
         u_journal.occupied(
             1
         )
         ));
  endtask

  task automatic report_rate(string name);
    longint span;
    real    rate;
    string  bursts;
    span = u_memory.last_w_cycle - u_memory.first_w_cycle + 1;
    rate = (span > 0) ? real'(u_memory.beats_written) / real'(span) : 0.0;
    bursts = $sformatf(
        "bursts of 1 to 4 beats: %0d %0d %0d %0d",
        u_memory.burst_histogram[1],
        u_memory.burst_histogram[2],
        u_memory.burst_histogram[3],
        u_memory.burst_histogram[4]
    );
    $display("[%0d] drain_tb: %s: %0d beats, %0d transactions, %0d cycles, %.3f beats per cycle",
             cycle, name, u_memory.beats_written, u_memory.transactions, span, rate);
    $display("[%0d] drain_tb: %s: %s", cycle, name, bursts);
  endtask

  function automatic real beat_rate();
    longint span;
    span = u_memory.last_w_cycle - u_memory.first_w_cycle + 1;
    return (span > 0) ? real'(u_memory.beats_written) / real'(span) : 0.0;
  endfunction

  // The rate target holds for the full journal only; a smaller ring cannot hold eight bursts
  task automatic check_rate(string name);
    if (JournalDepth < srr_pkg::JournalEntries) begin
      $display("[%0d] drain_tb: %s rate not checked at JournalDepth %0d", cycle, name,
               JournalDepth);
    end else if (beat_rate() < 0.9) begin
      fail($sformatf("%s drain rate %.3f is below 0.9 beats per cycle", name, beat_rate()));
    end
  endtask

  task automatic end_test(string name);
    reads_enabled = 1'b0;
    if (single_expected.size() != 0) begin
      fail($sformatf("%0d corrected errors never reported", single_expected.size()));
    end
    if (u_memory.error_addr_q.size() != 0) begin
      fail($sformatf("%0d write errors never reported", u_memory.error_addr_q.size()));
    end
    test_failures += u_memory.errors + u_journal.errors;
    u_memory.errors  = 0;
    u_journal.errors = 0;
    if (test_failures == 0) begin
      $display("[%0d] drain_tb: test %s passed", cycle, name);
    end else begin
      $display("[%0d] drain_tb: test %s FAILED with %0d errors", cycle, name, test_failures);
      failures++;
    end
  endtask

  // Tests
  task automatic test_lockstep_burst();
    begin_test("lockstep_burst", MODE_LOCKSTEP, 100, 100, 20, 8);
    produce(0, 2048, 1024, 0, 64, 0, -1, 2);
    wait_drained();
    report_rate("lockstep sequential");
    check_rate("lockstep sequential");
    end_test("lockstep_burst");
  endtask


  task automatic test_split_burst();
    begin_test("split_burst", MODE_SPLIT, 100, 100, 20, 8);
    fork
      produce(0, 1024, 1024, 0, 32, 0, -1);
      produce(1, 1024, 1024, 0, 32, 0, -1);
    join
    wait_drained();
    report_rate("split sequential");
    check_rate("split sequential");
    end_test("split_burst");
  endtask


  task automatic test_short_runs();
    begin_test("short_runs", MODE_LOCKSTEP, 100, 100, 20, 8);
    produce(0, 2048, 16, 0, 64, 0, -1, 2);
    wait_drained();
    report_rate("lockstep runs of 1 to 16 words");
    end_test("short_runs");
  endtask

  task automatic test_single_beats();
    begin_test("single_beats", MODE_LOCKSTEP, 100, 100, 20, 8);
    produce(0, 512, 1, 0, 64, 0, -1);
    wait_drained();
    report_rate("lockstep single beats");
    end_test("single_beats");
  endtask

  task automatic test_random(srr_mode_e mode, int unsigned count);
    string name;
    name = (mode == MODE_LOCKSTEP) ? "lockstep_random" : "split_random";
    begin_test(name, mode, 60, 70, 20, 8);
    reads_enabled = 1'b1;
    if (mode == MODE_LOCKSTEP) begin
      produce(0, count, 6, 5, 40, 0, -1);
    end else begin
      fork
        produce(0, count, 6, 5, 40, 0, -1);
        produce(1, count, 6, 5, 40, 0, -1);
      join
    end
    reads_enabled = 1'b0;
    wait_drained();
    report_rate(name);
    end_test(name);
  endtask

  task automatic test_stop();
    begin_test("stop", MODE_SPLIT, 80, 80, 20, 8);
    fork
      produce(0, 600, 6, 3, 30, 0, -1);
      produce(1, 600, 6, 3, 30, 0, -1);
      begin
        repeat (20) begin
          repeat ($urandom_range(120, 20)) @(negedge clk);
          stop = 1'b1;
          repeat ($urandom_range(60, 1)) @(negedge clk);
          stop = 1'b0;
        end
      end
    join
    stop = 1'b0;
    wait_drained();
    end_test("stop");
  endtask

  // A stop raised as the drain's AW register fills keeps that AW and its beats off memory
  task automatic test_stop_flag();
    for (int delay = 0; delay < 3; delay++) begin
      begin_test($sformatf("stop_flag_%0d", delay), MODE_SPLIT, 100, 100, 60, 8);
      fork
        produce(0, 96, 4, 0, 8, 0, -1);
        produce(1, 96, 4, 0, 8, 0, -1);
        begin
          repeat (40) @(negedge clk);
          while (!(aw_valid && (!aw_valid_prev || aw_handshake_prev))) @(negedge clk);
          repeat (delay) @(negedge clk);
          stop = 1'b1;
          repeat (200) @(negedge clk);
          if (mem_aw_count != mem_w_last_count || mem_req.w_valid) begin
            fail($sformatf(
                 "%0d AWs and %0d last W beats taken by memory while stopped",
                 mem_aw_count,
                 mem_w_last_count
                 ));
          end
          stop = 1'b0;
        end
      join
      wait_drained();
      end_test($sformatf("stop_flag_%0d", delay));
    end
  endtask

  // An escalation stop while memory holds AWREADY low and the port's register slice holds a second
  // AW behind the presented one: only the presented AW and its beats reach memory. From a delay
  // of 2 on, WREADY is held low as well, so that the presented AW's beats follow the stop.
  task automatic test_stop_skid(srr_mode_e mode);
    for (int release_delay = 0; release_delay < 4; release_delay++) begin
      string       name;
      int unsigned waited;
      int unsigned aw_before;
      int unsigned new_before;
      int unsigned w_before;
      int unsigned beats_presented;
      name = $sformatf("stop_skid_%s_%0d", mode.name(), release_delay);
      begin_test(name, mode, 100, 100, 20, 8);
      fork
        produce(0, 48, 4, 0, 8, 0, -1);
        begin
          // Fill the slice behind an AW that memory does not take
          repeat (30) @(negedge clk);
          u_memory.aw_block = 1'b1;
          u_memory.w_block = release_delay >= 2;
          waited = 0;
          while (!(u_mem_port.u_aw_skid.skid_valid_q && mem_req.aw_valid) && waited < 2000) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 2000) begin
            fail("the memory port's AW slice never filled");
          end
          repeat (2) @(negedge clk);

          // Raise the escalation stop and keep it, then let memory take AWs again
          beats_presented = int'(mem_req.aw.len) + 1;
          aw_before = mem_aw_count;
          new_before = mem_aw_new_count;
          w_before = mem_w_count;
          stop = 1'b1;
          repeat (release_delay) @(negedge clk);
          u_memory.aw_block = 1'b0;
          u_memory.w_block  = 1'b0;
          repeat (300) @(negedge clk);
          if (mem_aw_new_count != new_before) begin
            fail($sformatf("%0d AWs presented after the stop", mem_aw_new_count - new_before));
          end
          if (mem_aw_count != aw_before + 1) begin
            fail($sformatf(
                 "%0d AWs taken by memory after the stop, expected the presented one",
                 mem_aw_count - aw_before
                 ));
          end
          if (!u_memory.write_side_idle() || mem_req.w_valid || mem_req.aw_valid) begin
            fail("the write channels are not idle after the stop");
          end
          if (mem_aw_count != mem_w_last_count) begin
            fail($sformatf("%0d AWs and %0d last W beats", mem_aw_count, mem_w_last_count));
          end
          $display("[%0d] drain_tb: %0d beats after the stop, %0d presented with the AW", cycle,
                   mem_w_count - w_before, beats_presented);
        end
      join
      end_test(name);
    end

    // A one-cycle stop with the slice full: the held AW follows and everything drains
    begin_test($sformatf("stop_skid_resume_%s", mode.name()), mode, 100, 100, 20, 8);
    fork
      produce(0, 48, 4, 0, 8, 0, -1);
      begin
        repeat (30) @(negedge clk);
        u_memory.aw_block = 1'b1;
        while (!(u_mem_port.u_aw_skid.skid_valid_q && mem_req.aw_valid)) @(negedge clk);
        repeat (2) @(negedge clk);
        stop = 1'b1;
        u_memory.aw_block = 1'b0;
        @(negedge clk);
        stop = 1'b0;
      end
    join
    wait_drained();
    end_test($sformatf("stop_skid_resume_%s", mode.name()));
  endtask

  task automatic test_write_errors(srr_mode_e mode);
    string name;
    name = (mode == MODE_LOCKSTEP) ? "write_errors_lockstep" : "write_errors_split";
    begin_test(name, mode, 80, 80, 20, 8);
    // Error windows inside both rings' address ranges
    u_memory.slverr_base = 32'h0000_0000;
    u_memory.slverr_end  = 32'h0100_0000;
    u_memory.decerr_base = 32'h1f00_0000;
    u_memory.decerr_end  = 32'h1fff_ffff;
    fork
      produce(0, 800, 6, 5, 40, 0, -1);
      if (mode == MODE_SPLIT) produce(1, 800, 6, 5, 40, 0, -1);
    join
    wait_drained();
    repeat (8) @(negedge clk);
    $display("[%0d] drain_tb: %0d write errors reported", cycle, responses_reported);
    if (responses_reported == 0) begin
      fail("no write error was reported");
    end
    end_test(name);
  endtask

  task automatic test_corrected(srr_mode_e mode);
    string name;
    name = (mode == MODE_LOCKSTEP) ? "corrected_lockstep" : "corrected_split";
    begin_test(name, mode, 80, 80, 20, 8);
    fork
      produce(0, 1000, 6, 5, 40, 15, -1);
      if (mode == MODE_SPLIT) produce(1, 1000, 6, 5, 40, 15, -1);
    join
    wait_drained();
    repeat (8) @(negedge clk);
    $display("[%0d] drain_tb: %0d corrected errors reported", cycle, singles_reported);
    if (singles_reported == 0) begin
      fail("no corrected error was reported");
    end
    end_test(name);
  endtask

  // A tag upset that makes an entry look like the next word of a run must not join the burst
  task automatic test_tag_upset(srr_mode_e mode);
    string                              name;
    int unsigned                        ring;
    srr_addr_t                          base;
    srr_addr_t                          upset;
    int unsigned                        flip_bit;
    logic        [JournalCodeWidth-1:0] flip;
    name = (mode == MODE_LOCKSTEP) ? "tag_upset_lockstep" : "tag_upset_split";
    ring = (mode == MODE_LOCKSTEP) ? 0 : 1;
    begin_test(name, mode, 80, 80, 20, 8);
    repeat (40) begin
      @(negedge clk);
      while (u_journal.space(ring) < 5) @(negedge clk);
      base = {3'b000, 1'(ring), 16'($urandom()), 10'($urandom_range(1019)), 2'b00};

      // The stored tag of the second entry reads base + 4, its true address differs in one bit
      flip_bit = $urandom_range(25);
      upset = base + 32'd4;
      upset[flip_bit+2] = !upset[flip_bit+2];
      flip = '0;
      flip[JournalCheckWidth+DataWidth+1+StrbWidth+flip_bit] = 1'b1;
      push_entry(ring, base, 4'hf, 1'b0, $urandom(), '0);
      push_entry(ring, upset, 4'hf, 1'b0, $urandom(), flip);
      push_entry(ring, base + 32'd8, 4'hf, 1'b0, $urandom(), '0);

      // A tag whose device bit flipped ends a run as well
      flip = '0;
      flip[JournalCheckWidth+DataWidth] = 1'b1;
      push_entry(ring, base + 32'd12, 4'h3, 1'b0, $urandom(), flip);
      push_entry(ring, base + 32'd16, 4'hc, 1'b0, $urandom(), '0);
      validate(ring);
    end
    wait_drained();
    repeat (8) @(negedge clk);
    report_rate(name);
    end_test(name);
  endtask

  // An uncorrectable entry stops new writes; the writes after it never reach memory
  task automatic check_containment(int unsigned bad, int unsigned count);
    repeat (400) @(negedge clk);
    if (double_report_cycle < 0) begin
      fail("the double error was not reported");
    end
    if (u_memory.next_order(0) > bad) begin
      fail($sformatf("entry %0d or later was written", bad));
    end
    if (idle[0]) begin
      fail("the ring reports idle with entries left");
    end
    $display("[%0d] drain_tb: containment after %0d of %0d entries", cycle, u_memory.next_order(0),
             count);
  endtask

  task automatic test_containment();
    int unsigned bad;
    int unsigned count;
    count = JournalDepth - 8;
    bad   = JournalDepth / 2;
    begin_test("containment", MODE_LOCKSTEP, 80, 80, 20, 8);
    produce(0, count, 4, 5, 16, 0, int'(bad));
    check_containment(bad, count);
    end_test("containment");

    // Move the bad entry across burst and bank alignments at full rate
    for (int offset = 0; offset < 8; offset++) begin
      begin_test($sformatf("containment_aligned_%0d", offset), MODE_LOCKSTEP, 100, 100, 20, 8);
      produce(0, count, 1024, 0, 64, 0, int'(bad) - 4 + offset, 2);
      check_containment(bad - 4 + offset, count);
      end_test($sformatf("containment_aligned_%0d", offset));
    end
  endtask

  // Small validations with idle gaps close bursts on every path
  task automatic test_sparse(srr_mode_e mode);
    string name;
    name = (mode == MODE_LOCKSTEP) ? "sparse_lockstep" : "sparse_split";
    begin_test(name, mode, 100, 100, 20, 8);
    fork
      produce(0, 600, 3, 5, 3, 0, -1, 2, 12);
      if (mode == MODE_SPLIT) produce(1, 600, 3, 5, 3, 0, -1, 2, 12);
    join
    wait_drained();
    report_rate(name);
    end_test(name);
  endtask

  // Push one sequential run that starts a page and validate it at once
  task automatic push_run(int unsigned ring, int unsigned count);
    srr_addr_t base;
    base = {3'b000, 1'(ring), 16'($urandom()), 10'h000, 2'b00};
    for (int unsigned index = 0; index < count; index++) begin
      push_entry(ring, base + 32'(4 * index), srr_strb_t'($urandom_range(15, 1)), 1'b0, $urandom(),
                 '0);
    end
    validate(ring);
  endtask

  // A run validated as a whole goes out in bursts of four, whatever mix of paired and single
  // reads the grants and the write channel cause
  task automatic test_full_bursts(srr_mode_e mode);
    string       name;
    int unsigned count;
    int unsigned expected;
    name  = (mode == MODE_LOCKSTEP) ? "full_bursts_lockstep" : "full_bursts_split";
    count = (mode == MODE_LOCKSTEP) ? JournalDepth / 4 : JournalDepth / 8;
    begin_test(name, mode, 100, 100, 20, 8);
    expected = 0;
    for (int round = 0; round < 12; round++) begin
      @(negedge clk);
      grant_percent = (round % 3 == 0) ? 100 : 70;
      ready_percent = (round % 2 == 0) ? 100 : 60;
      push_run(0, count);
      expected += count / DrainBurstMax;
      if (mode == MODE_SPLIT) begin
        push_run(1, count);
        expected += count / DrainBurstMax;
      end
      wait_drained();
    end
    report_rate(name);
    if (u_memory.burst_histogram[1] + u_memory.burst_histogram[2] + u_memory.burst_histogram[3]
        != 0 || u_memory.burst_histogram[DrainBurstMax] != expected) begin
      fail($sformatf("%0d bursts of four expected", expected));
    end
    end_test(name);
  endtask

  // Change the mode between drained phases, as the drain handshake allows
  task automatic test_mode_switch();
    begin_test("mode_switch", MODE_LOCKSTEP, 80, 80, 20, 8);
    for (int phase = 0; phase < 4; phase++) begin
      @(negedge clk);
      cfg.mode = (phase % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      $display("[%0d] drain_tb: phase %0d in %s", cycle, phase, cfg.mode.name());
      fork
        produce(0, 300, 6, 5, 30, 0, -1);
        if (cfg.mode == MODE_SPLIT) produce(1, 300, 6, 5, 30, 0, -1);
      join
      wait_drained();
    end
    end_test("mode_switch");
  endtask

  // Switch lockstep to split and back with the rings restarted at position zero, after runs
  // that leave the lane pointers part way round the ring and the beat buffer
  task automatic test_mode_restart();
    begin_test("mode_restart", MODE_LOCKSTEP, 80, 80, 20, 8);
    for (int phase = 0; phase < 4; phase++) begin
      @(negedge clk);
      cfg.mode = (phase % 2 == 0) ? MODE_LOCKSTEP : MODE_SPLIT;
      if (phase != 0) begin
        u_journal.restart();
      end
      $display("[%0d] drain_tb: phase %0d in %s from position zero", cycle, phase, cfg.mode.name());
      fork
        produce(0, 37 + 2 * phase, 6, 5, 11, 0, -1);
        if (cfg.mode == MODE_SPLIT) produce(1, 29 + phase, 6, 5, 9, 0, -1);
      join
      wait_drained();
    end
    end_test("mode_restart");
  endtask

  // Hold frees at random while both rings drain; nothing may be freed early or lost
  task automatic test_free_hold(srr_mode_e mode);
    string name;
    name = (mode == MODE_SPLIT) ? "free_hold_split" : "free_hold_lockstep";
    begin_test(name, mode, 70, 70, 20, 8);
    held_frees   = 0;
    hold_percent = 15;
    fork
      produce(0, 400, 6, 5, 20, 0, -1);
      if (mode == MODE_SPLIT) produce(1, 400, 6, 5, 20, 0, -1);
    join
    wait_drained();
    hold_percent = 0;
    $display("[%0d] drain_tb: %0d cycles with a free held", cycle, held_frees);
    if (held_frees == 0) begin
      fail("no free was ever held");
    end
    end_test(name);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after reset
  task automatic test_reset_traffic();
    begin_test("reset_traffic", MODE_SPLIT, 70, 70, 20, 8);
    reads_enabled = 1'b1;
    fork
      begin
        fork
          produce(0, 400, 6, 5, 20, 0, -1);
          produce(1, 400, 6, 5, 20, 0, -1);
        join
      end
      repeat ($urandom_range(700, 300)) @(negedge clk);
    join_any
    disable fork;
    $display("[%0d] drain_tb: reset in mid-traffic", cycle);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    u_memory.clear_statistics();
    single_expected.delete();
    fork
      produce(0, 200, 6, 5, 1, 0, -1);
      produce(1, 200, 6, 5, 1, 0, -1);
    join
    reads_enabled = 1'b0;
    wait_drained();
    end_test("reset_traffic");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("drain_tb: seed %0d, JournalDepth %0d", seed, JournalDepth);
    cycle             = 0;
    failures          = 0;
    tests_run         = 0;
    rst_n             = 1'b0;
    stop              = 1'b0;
    reads_enabled     = 1'b0;
    cfg               = '0;
    grant_percent     = 100;
    ready_percent     = 100;
    write_latency     = 20;
    outstanding_limit = 8;
    hold_percent      = 0;
    hold_cycles       = 0;
    held_frees        = 0;

    test_lockstep_burst();
    test_split_burst();
    test_short_runs();
    test_single_beats();
    test_random(MODE_LOCKSTEP, 1500);
    test_random(MODE_SPLIT, 1000);
    test_stop();
    test_stop_flag();
    test_stop_skid(MODE_LOCKSTEP);
    test_stop_skid(MODE_SPLIT);
    test_write_errors(MODE_LOCKSTEP);
    test_write_errors(MODE_SPLIT);
    test_corrected(MODE_LOCKSTEP);
    test_corrected(MODE_SPLIT);
    test_tag_upset(MODE_LOCKSTEP);
    test_tag_upset(MODE_SPLIT);
    test_sparse(MODE_LOCKSTEP);
    test_sparse(MODE_SPLIT);
    test_full_bursts(MODE_LOCKSTEP);
    test_full_bursts(MODE_SPLIT);
    test_containment();
    test_mode_switch();
    test_mode_restart();
    test_free_hold(MODE_LOCKSTEP);
    test_free_hold(MODE_SPLIT);
    test_reset_traffic();

    $display("drain_tb: %0d tests, %0d failed", tests_run, failures);
    if (failures == 0) begin
      $display("drain: PASS");
    end else begin
      $display("drain: FAIL");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "drain: FAIL, watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
