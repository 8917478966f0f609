// Journal data bank and arbiter

module srr_journal_bank
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    localparam int unsigned Rows = JournalDepth / NumBanks,
    localparam int unsigned RowBits = $clog2(Rows)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    forward_read_valid_i,
    input  srr_slot_t                               forward_read_slot_i,
    output logic                                    forward_read_grant_o,
    input  logic                                    drain_read_valid_i,
    input  srr_slot_t                               drain_read_slot_i,
    output logic                                    drain_read_grant_o,
    input  logic                                    insert_read_valid_i,
    input  srr_slot_t                               insert_read_slot_i,
    output logic                                    insert_read_grant_o,
    input  logic                                    insert_write_valid_i,
    input  srr_slot_t                               insert_write_slot_i,
    input  logic              [JournalRamWidth-1:0] insert_write_data_i,
    output logic                                    insert_write_grant_o,
    input  srr_tag_t          [           Rows-1:0] tags_i,
    input  logic                                    selftest_enable_i,
    input  srr_journal_code_t                       selftest_code_i,
    output logic                                    forward_read_data_valid_o,
    output logic                                    drain_read_data_valid_o,
    output srr_journal_code_t                       read_code_o,
    output logic              [JournalRamWidth-1:0] ram_rdata_o
);

  typedef enum logic [1:0] {
    SOURCE_FORWARD = 2'd0,
    SOURCE_DRAIN = 2'd1,
    SOURCE_INSERT_READ = 2'd2,
    SOURCE_INSERT_WRITE = 2'd3
  } source_e;

  localparam int unsigned NumSources = 4;

  logic              [     NumSources-1:0] request;
  logic              [     NumSources-1:0] grant;
  source_e                                 priority_q;
  source_e                                 granted;
  // verilator lint_off UNUSEDSIGNAL
  srr_slot_t                               granted_slot;
  // verilator lint_on UNUSEDSIGNAL

  logic                                    ram_request;
  logic                                    ram_write;
  logic              [        RowBits-1:0] ram_row;
  logic              [JournalRamWidth-1:0] ram_rdata;

  logic                                    forward_read_q;
  logic                                    drain_read_q;
  logic              [        RowBits-1:0] read_row_q;
  logic                                    forward_valid_q;
  logic                                    drain_valid_q;
  srr_journal_code_t                       read_code_q;

  assign request[SOURCE_FORWARD] = forward_read_valid_i;
  assign request[SOURCE_DRAIN] = drain_read_valid_i;
  assign request[SOURCE_INSERT_READ] = insert_read_valid_i;
  assign request[SOURCE_INSERT_WRITE] = insert_write_valid_i;

  // Grant one source per cycle in rotating order
  always_comb begin
    grant   = '0;
    granted = priority_q;
    for (int offset = NumSources - 1; offset >= 0; offset--) begin
      source_e candidate;
      candidate = source_e'(priority_q + 2'(offset));
      if (request[candidate]) begin
        granted = candidate;
      end
    end
    grant[granted] = request[granted];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= SOURCE_FORWARD;
    end else if (|request) begin
      priority_q <= source_e'(granted + 2'd1);
    end
  end

  assign forward_read_grant_o = grant[SOURCE_FORWARD];
  assign drain_read_grant_o   = grant[SOURCE_DRAIN];
  assign insert_read_grant_o  = grant[SOURCE_INSERT_READ];
  assign insert_write_grant_o = grant[SOURCE_INSERT_WRITE];

  // Address the macro
  always_comb begin
    unique case (granted)
      SOURCE_FORWARD: granted_slot = forward_read_slot_i;
      SOURCE_DRAIN: granted_slot = drain_read_slot_i;
      SOURCE_INSERT_READ: granted_slot = insert_read_slot_i;
      default: granted_slot = insert_write_slot_i;
    endcase
  end

  assign ram_request = |request;
  assign ram_write = grant[SOURCE_INSERT_WRITE];
  assign ram_row = granted_slot[RowBits:1];

  srr_ram_1p #(
      .Depth(Rows),
      .Width(JournalRamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_request),
      .write_i(ram_write),
      .addr_i (ram_row),
      .wdata_i(insert_write_data_i),
      .rdata_o(ram_rdata)
  );

  assign ram_rdata_o = ram_rdata;

  // Track forwarding and drain reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_read_q <= 1'b0;
      drain_read_q <= 1'b0;
      read_row_q <= '0;
      forward_valid_q <= 1'b0;
      drain_valid_q <= 1'b0;
    end else begin
      forward_read_q <= grant[SOURCE_FORWARD];
      drain_read_q   <= grant[SOURCE_DRAIN];
      if (grant[SOURCE_FORWARD] || grant[SOURCE_DRAIN]) begin
        read_row_q <= ram_row;
      end
      forward_valid_q <= forward_read_q;
      drain_valid_q   <= drain_read_q;
    end
  end

  // Register the code word. The address fields are taken a cycle after the grant, which is safe
  // because only a write through this bank changes them. The self-test word enters here, ahead of
  // the register, to keep its mux off the decoder path.
  always_ff @(posedge clk_i) begin
    if (selftest_enable_i) begin
      read_code_q <= selftest_code_i;
    end else if (forward_read_q || drain_read_q) begin
      read_code_q.info.word_addr <= tags_i[read_row_q].word_addr;
      read_code_q.info.mask <= tags_i[read_row_q].mask;
      read_code_q.info.device <= tags_i[read_row_q].device;
      read_code_q.info.data <= ram_rdata[JournalRamWidth-1-:DataWidth];
      read_code_q.check <= ram_rdata[JournalCheckWidth-1:0];
    end
  end

  assign forward_read_data_valid_o = forward_valid_q;
  assign drain_read_data_valid_o = drain_valid_q;
  assign read_code_o = read_code_q;

endmodule
