// Tag checker self-test unit testbench

module srr_tag_selftest_tb;
  import srr_pkg::*;

  parameter int unsigned JournalDepth = srr_pkg::JournalEntries;

  localparam int unsigned NumPatterns = 48;
  localparam int unsigned StepsPerEntry = NumPatterns + 1;
  localparam int unsigned BusyCycles = StepsPerEntry * JournalDepth + 4;
  localparam int unsigned TagBits = TagInfoWidth + TagCheckWidth;
  localparam int unsigned StuckLow = 5;
  localparam int unsigned StuckHigh = 3;
  localparam int unsigned BrokenTree = 9;
  localparam int unsigned TimeoutCycles = BusyCycles + 100;

  typedef logic [TagInfoWidth-1:0] tag_info_t;

  // Clock, reset and the device under test
  logic clk = 1'b0;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  srr_config_t                                 cfg;
  srr_st_journal_t                             journal_selftest;
  logic                                        start;
  srr_tag_status_t                             status;
  srr_tag_t          [  JournalDepth-1:0]      tags;
  srr_ring_t         [   NumContexts-1:0]      rings;
  srr_error_t        [   NumContexts-1:0]      errors;
  logic              [OccupancyWidth-1:0]      occupancy;
  logic              [      NumCores-1:0]      port_ready;
  logic              [      NumCores-1:0]      store_space;
  logic                                        lookup_valid;
  srr_load_lookup_t                            lookup;
  logic              [  JournalDepth-1:0]      lookup_match;
  logic              [      NumBanks-1:0]      forward_read_grant;
  logic              [      NumBanks-1:0]      forward_read_data_valid;
  srr_journal_code_t [      NumBanks-1:0]      forward_read_code;
  logic              [      NumBanks-1:0]      drain_read_grant;
  logic              [      NumBanks-1:0]      drain_read_data_valid;
  srr_journal_code_t [      NumBanks-1:0]      drain_read_code;
  logic              [   NumContexts-1:0]      free_hold;
  logic              [   NumContexts-1:0]      insert_idle;
  logic              [   NumContexts-1:0]      decode_busy;
  logic              [   NumContexts-1:0]      watermark;
  logic              [   NumContexts-1:0]      empty;
  srr_mem_req_t      [      NumCores-1:0]      port_req;
  logic              [   NumContexts-1:0][2:0] free_count;
  srr_slot_t         [      NumBanks-1:0]      read_slot;

  assign port_req   = '0;
  assign free_count = '0;
  assign read_slot  = '0;

  srr_journal #(
      .JournalDepth(JournalDepth)
  ) dut (
      .clk_i                            (clk),
      .rst_ni                           (rst_n),
      .cfg_i                            (cfg),
      .port_journal_req_valid_i         ('0),
      .port_journal_req_i               (port_req),
      .journal_port_req_ready_o         (port_ready),
      .journal_port_store_space_o       (store_space),
      .port_journal_store_reserve_i     ('0),
      .journal_forward_lookup_valid_o   (lookup_valid),
      .journal_forward_lookup_o         (lookup),
      .journal_forward_lookup_match_o   (lookup_match),
      .journal_forward_closing_o        (),
      .forward_journal_lookup_ready_i   (1'b1),
      .forward_journal_read_valid_i     ('0),
      .forward_journal_read_slot_i      (read_slot),
      .journal_forward_read_grant_o     (forward_read_grant),
      .journal_forward_read_data_valid_o(forward_read_data_valid),
      .journal_forward_read_code_o      (forward_read_code),
      .forward_journal_slot_hold_i      ('0),
      .drain_journal_read_valid_i       ('0),
      .drain_journal_read_slot_i        (read_slot),
      .journal_drain_read_grant_o       (drain_read_grant),
      .journal_drain_read_data_valid_o  (drain_read_data_valid),
      .journal_drain_read_code_o        (drain_read_code),
      .drain_journal_free_valid_i       ('0),
      .drain_journal_free_count_i       (free_count),
      .journal_drain_free_hold_o        (free_hold),
      .journal_tags_o                   (tags),
      .journal_rings_o                  (rings),
      .seq_journal_validate_i           ('0),
      .seq_journal_discard_i            ('0),
      .journal_seq_insert_idle_o        (insert_idle),
      .journal_seq_decode_busy_o        (decode_busy),
      .journal_seq_watermark_o          (watermark),
      .journal_seq_empty_o              (empty),
      .journal_seq_error_o              (errors),
      .journal_apb_occupancy_o          (occupancy),
      .apb_journal_selftest_i           (journal_selftest),
      .journal_apb_selftest_merge_o     (),
      .journal_apb_selftest_repair_o    (),
      .apb_journal_tag_start_i          (start),
      .journal_apb_tag_status_o         (status)
  );

  // Tags of the step list: written fields and stored check bits
  tag_info_t pattern_info[NumPatterns];
  srr_tag_check_t pattern_check[NumPatterns];
  int unsigned failures;
  int unsigned tag_writes;
  int unsigned tag_clears;
  int unsigned step;
  int unsigned entry;
  logic landed;
  srr_slot_t landed_slot;
  int unsigned landed_step;

  function automatic void fail(string text);
    $display("tagselftest: FAIL %s", text);
    failures++;
  endfunction

  function automatic srr_tag_check_t encode(tag_info_t info);
    encode = '0;
    for (int bit_index = 0; bit_index < int'(TagInfoWidth); bit_index++) begin
      if (info[bit_index]) begin
        encode ^= srr_hsiao_pkg::HsiaoTagColumns[bit_index];
      end
    end
  endfunction

  // Read the tag lines of the step list
  task automatic read_patterns();
    string path;
    string line;
    string kind;
    string flips[2];
    logic [63:0] value;
    int handle;
    int count;
    int fields;
    tag_info_t info;
    srr_tag_check_t check;

    if (!$value$plusargs("steps=%s", path)) begin
      $fatal(1, "tagselftest: no +steps= list given");
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "tagselftest: cannot open %s", path);
    end
    count = 0;
    while ($fgets(
        line, handle
    ) != 0) begin
      fields = $sscanf(line, "%s %h %s %s", kind, value, flips[0], flips[1]);
      if (fields < 1 || kind != "tag") begin
        continue;
      end
      if (fields != 4 || count >= int'(NumPatterns)) begin
        $fatal(1, "tagselftest: cannot parse tag line '%s'", line);
      end
      info  = TagInfoWidth'(value);
      check = encode(info);
      for (int flip = 0; flip < 2; flip++) begin
        if (flips[flip] != "-") begin
          int position;
          position = flips[flip].atoi();
          if (position < 0 || position >= int'(TagBits)) begin
            $fatal(1, "tagselftest: flip position out of range in '%s'", line);
          end
          if (position < int'(TagCheckWidth)) begin
            check[position] ^= 1'b1;
          end else begin
            info[position-int'(TagCheckWidth)] ^= 1'b1;
          end
        end
      end
      pattern_info[count]  = info;
      pattern_check[count] = check;
      count++;
    end
    $fclose(handle);
    if (count != int'(NumPatterns)) begin
      $fatal(1, "tagselftest: %0d tag lines in %s, expected %0d", count, path, NumPatterns);
    end
    $display("tagselftest: %0d tag patterns read from %s", count, path);
  endtask

  // Follow the writes of the run: entries in order, the listed tags in order, then a clear
  always @(posedge clk) begin
    if (start) begin
      step <= 0;
      entry <= 0;
      tag_writes <= 0;
      tag_clears <= 0;
    end else if (rst_n) begin
      if (landed) begin
        if (tags[landed_slot].word_addr != pattern_info[landed_step][TagInfoWidth-1-:WordAddrWidth]
            || tags[landed_slot].mask != pattern_info[landed_step][StrbWidth:1]
            || tags[landed_slot].device != pattern_info[landed_step][0]
            || tags[landed_slot].check != pattern_check[landed_step]
            || !tags[landed_slot].written || tags[landed_slot].validated) begin
          fail($sformatf(
               "entry %0d step %0d holds a tag other than the listed one", landed_slot, landed_step
               ));
        end
      end
      landed <= 1'b0;
      if (dut.tag_selftest_write) begin
        if (dut.tag_selftest_slot != SlotWidth'(entry) || step >= NumPatterns) begin
          fail($sformatf("write of entry %0d step %0d out of order", dut.tag_selftest_slot, step));
        end else begin
          landed <= 1'b1;
          landed_slot <= dut.tag_selftest_slot;
          landed_step <= step;
        end
        step <= step + 1;
        tag_writes <= tag_writes + 1;
      end
      if (dut.tag_selftest_clear) begin
        if (step != NumPatterns) begin
          fail($sformatf("entry %0d cleared after %0d writes", entry, step));
        end
        step <= 0;
        entry <= entry + 1;
        tag_clears <= tag_clears + 1;
      end
      if (errors[0].valid || errors[1].valid) begin
        fail("a journal error reached the sequencer");
      end
    end
  end

  // Run the sequence once and check its result
  task automatic run(string name, logic expect_fail, int unsigned expect_first,
                     int unsigned expect_count);
    int unsigned busy_cycles;
    int unsigned waited;

    $display("tagselftest: run '%s'", name);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    busy_cycles = 0;
    waited = 0;
    while (!status.done || status.busy) begin
      if (status.busy) begin
        busy_cycles++;
      end
      if (busy_cycles == 1 && (status.fail || status.count != '0)) begin
        fail($sformatf("%s: result not cleared at the start", name));
      end
      waited++;
      if (waited > TimeoutCycles) begin
        $fatal(1, "tagselftest: %s: no end after %0d cycles", name, waited);
      end
      @(negedge clk);
    end

    if (busy_cycles != BusyCycles) begin
      fail($sformatf("%s: busy for %0d cycles, expected %0d", name, busy_cycles, BusyCycles));
    end
    if (tag_writes != NumPatterns * JournalDepth || tag_clears != JournalDepth) begin
      fail($sformatf("%s: %0d writes and %0d clears", name, tag_writes, tag_clears));
    end
    if (status.fail != expect_fail || int'(status.first) != expect_first ||
        int'(status.count) != expect_count) begin
      fail($sformatf(
           "%s: fail %0d first %0d count %0d, expected %0d %0d %0d",
           name,
           status.fail,
           status.first,
           status.count,
           expect_fail,
           expect_first,
           expect_count
           ));
    end
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      if (tags[slot].written || tags[slot].validated) begin
        fail($sformatf("%s: entry %0d left written", name, slot));
      end
    end
    if (rings[0].count != '0 || rings[1].count != '0 || occupancy != '0) begin
      fail($sformatf("%s: rings not empty after the run", name));
    end
    $display("tagselftest: '%s' done, %0d busy cycles, fail %0d first %0d count %0d", name,
             busy_cycles, status.fail, status.first, status.count);
  endtask

  initial begin
    rst_n = 1'b0;
    failures = 0;
    landed = 1'b0;
    start = 1'b0;
    cfg = '0;
    cfg.mode = MODE_LOCKSTEP;
    cfg.interval = IntervalWidth'(256);
    cfg.watermark = OccupancyWidth'(96);
    journal_selftest = '0;
    journal_selftest.enable = 1'b1;
    read_patterns();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    run("lockstep, no fault", 1'b0, 0, 0);

    cfg.mode = MODE_SPLIT;
    repeat (3) @(negedge clk);
    run("split, no fault", 1'b0, 0, 0);

    force dut.u_tags.g_check[StuckLow].entry_error = 1'b0;
    run("check output of one entry stuck at 0", 1'b1, StuckLow, 1);
    release dut.u_tags.g_check[StuckLow].entry_error;

    cfg.mode = MODE_LOCKSTEP;
    repeat (3) @(negedge clk);
    force dut.u_tags.g_check[JournalDepth-1].entry_error = 1'b0;
    run("check output of the last entry stuck at 0", 1'b1, JournalDepth - 1, 1);
    release dut.u_tags.g_check[JournalDepth-1].entry_error;

    force dut.u_tags.g_check[StuckHigh].entry_error = 1'b1;
    run("check output of one entry stuck at 1", 1'b1, 0, JournalDepth);
    release dut.u_tags.g_check[StuckHigh].entry_error;

    force dut.u_tags.g_check[BrokenTree].stored_encoded = '0;
    run("syndrome tree of one entry stuck at 0", 1'b1, BrokenTree, 1);
    release dut.u_tags.g_check[BrokenTree].stored_encoded;

    force dut.tag_check_open_error = '0;
    run("open tag error reduction stuck at 0", 1'b1, 0, JournalDepth);
    release dut.tag_check_open_error;

    run("lockstep, no fault after the faults", 1'b0, 0, 0);

    if (failures == 0) begin
      $display("tagselftest: PASS, 8 runs at JournalDepth=%0d", JournalDepth);
    end else begin
      $display("tagselftest: %0d failures", failures);
    end
    $finish;
  end

endmodule
