// Register header against the register block

module srr_regmap_tb;

  timeunit 1ns; timeprecision 1ps;

  import srr_pkg::*;

  localparam int unsigned NumOffsets = 1024;
  localparam int unsigned WatchdogCycles = 50_000;

  logic clk;
  // Start the reset high, so that asserting it at time 0 is a falling edge. A random initial low
  // would leave every asynchronously reset flop at its random value until the first clock edge.
  logic rst_n = 1'b1;
  srr_apb_req_t apb_req;
  srr_apb_rsp_t apb_rsp;
  srr_seq_events_t events;
  srr_error_t log_error;
  int unsigned passed;
  int unsigned failed;

  // Header list: listed offsets and the reset values the header gives
  logic [NumOffsets-1:0] listed;
  logic [NumOffsets-1:0] has_reset;
  logic [31:0] reset_value[NumOffsets];
  string register_name[NumOffsets];

  srr_apb_regs u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .apb_req_i              (apb_req),
      .apb_rsp_o              (apb_rsp),
      .cfg_o                  (),
      .apb_seq_command_o      (),
      .seq_apb_ctx_state_i    ('{CTX_HALTED, CTX_HALTED}),
      .seq_apb_drained_i      (1'b0),
      .seq_apb_escalated_i    (1'b0),
      .seq_apb_events_i       (events),
      .seq_apb_error_i        (log_error),
      .seq_apb_error_context_i(1'b0),
      .journal_apb_occupancy_i('0),
      .port_apb_full_stall_i  ('0),
      .apb_selftest_o         (),
      .journal_apb_st_i       ('0),
      .checkpoint_apb_st_i    ('0),
      .commit_apb_mismatch_i  (1'b0),
      .lockstep_apb_mismatch_i(1'b0),
      .apb_journal_tag_start_o(),
      .journal_apb_tag_st_i   ('0),
      .irq_o                  ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("regmap: FAIL %s", message);
    end
  endtask

  // One APB read with the setup and access phases
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.paddr = addr;
    @(negedge clk);
    apb_req.penable = 1'b1;
    while (!apb_rsp.pready) @(negedge clk);
    data   = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  // One APB write of a full word. The event argument is driven in the setup phase, in the access
  // phase and in the cycle after it.
  task automatic apb_write_with_events(
      input logic [11:0] addr, input logic [31:0] data, input srr_seq_events_t setup_events,
      input srr_seq_events_t access_events, input srr_seq_events_t after_events);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    events = setup_events;
    @(negedge clk);
    apb_req.penable = 1'b1;
    events = access_events;
    check(apb_rsp.pready, $sformatf("write to %03x completes without a wait state", addr));
    @(negedge clk);
    apb_req = '0;
    events  = after_events;
    @(negedge clk);
    events = '0;
  endtask

  // ERR_COUNT adds one in every cycle with an error event. A clear write drops the event of its
  // access phase and counts the one of the next cycle.
  task automatic test_error_events();
    srr_seq_events_t error_event;
    logic [31:0] value;
    logic slverr;
    $display("regmap: error events against ERR_COUNT");
    error_event = '0;
    error_event.error = 1'b1;
    @(negedge clk);
    events = error_event;
    repeat (5) @(negedge clk);
    events = '0;
    apb_read(12'h088, value, slverr);
    check(!slverr && value == 32'd5, $sformatf(
          "ERR_COUNT %0d after five cycles with an error event, expected 5", value));
    apb_write_with_events(12'h088, 32'h0, error_event, error_event, error_event);
    apb_read(12'h088, value, slverr);
    check(!slverr && value == 32'd1, $sformatf(
          "ERR_COUNT %0d after a clear between error events, expected 1", value));
    apb_write_with_events(12'h088, 32'h0, '0, error_event, '0);
    apb_read(12'h088, value, slverr);
    check(!slverr && value == 32'd0, $sformatf(
          "ERR_COUNT %0d after a clear that meets an error event, expected 0", value));
  endtask

  // ERR_COUNT counts the error events of the sequencer, not the reports it hands the log. A held
  // report reaches the log at the end of its abort, after its error was counted at its flag.
  task automatic test_log_not_counted();
    logic [31:0] value;
    logic slverr;
    $display("regmap: log reports without an error event");
    @(negedge clk);
    log_error = '{
        valid: 1'b1,
        cause: ERR_PARITY,
        validated: 1'b0,
        uncorrectable: 1'b0,
        addr: 32'h100,
        syndrome: 8'h0
    };
    repeat (3) @(negedge clk);
    log_error = '0;
    apb_read(12'h080, value, slverr);
    check(!slverr && value[31] && value[3:0] == 4'(ERR_PARITY), $sformatf(
          "ERR_INFO %08x, expected the logged parity error", value));
    apb_read(12'h088, value, slverr);
    check(!slverr && value == 32'h0, $sformatf(
          "ERR_COUNT %08x after three log reports and no error event, expected 0", value));
  endtask

  task automatic read_list(input string path);
    int fd;
    string line;
    string reset_text;
    string name;
    int unsigned offset;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("regmap: FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%h %s %s", offset, reset_text, name
          ) != 3 || offset % 4 != 0 || offset >= 4 * NumOffsets) begin
        $display("regmap: FAIL cannot use header line '%s'", line);
        failed++;
        continue;
      end
      listed[offset/4] = 1'b1;
      register_name[offset/4] = name;
      if (reset_text != "-") begin
        has_reset[offset/4]   = 1'b1;
        reset_value[offset/4] = reset_text.atohex();
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string path;
    logic [31:0] value;
    logic slverr;
    passed = 0;
    failed = 0;
    listed = '0;
    has_reset = '0;
    apb_req = '0;
    events = '0;
    log_error = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("list=%s", path)) path = "srr_regs_list.txt";
    read_list(path);
    $display("regmap: %0d offsets in the header list", $countones(listed));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Every offset answers exactly when the header names it
    for (int unsigned index = 0; index < NumOffsets; index++) begin
      apb_read(12'(4 * index), value, slverr);
      if (listed[index]) begin
        check(!slverr, $sformatf(
              "%s at %03x gets PSLVERR in the RTL", register_name[index], 4 * index));
        if (has_reset[index]) begin
          check(value == reset_value[index], $sformatf(
                "%s at %03x reads %08x after reset, the header says %08x",
                register_name[index],
                4 * index,
                value,
                reset_value[index]
                ));
        end
      end else begin
        check(slverr, $sformatf("offset %03x is mapped in the RTL but not in the header", 4 * index
              ));
      end
    end
    $display("regmap: %0d offsets read", NumOffsets);
    test_log_not_counted();
    test_error_events();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "regmap: FAIL, watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
