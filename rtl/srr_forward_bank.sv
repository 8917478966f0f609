// Forwarding read path of one journal bank

module srr_forward_bank
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned NumLoads = NumCores * LoadsPerCore,
    localparam int unsigned LoadWidth = $clog2(NumLoads),
    localparam int unsigned SlotIndexWidth = $clog2(JournalDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read candidates of the load table
    input logic      [NumLoads-1:0] open_candidate_i,
    input logic      [NumLoads-1:0] newest_candidate_i,
    input srr_slot_t [NumLoads-1:0] open_slot_i,
    input srr_slot_t [NumLoads-1:0] newest_slot_i,
    input logic      [NumLoads-1:0] load_squash_i,
    input logic      [NumLoads-1:0] load_context_i,

    // Read of the load being accepted
    input logic                      bypass_valid_i,
    input logic      [LoadWidth-1:0] bypass_load_i,
    input logic                      bypass_newest_i,
    input srr_slot_t                 bypass_slot_i,

    input logic [JournalDepth-1:0] slot_written_i,
    input logic [JournalDepth-1:0] slot_validated_i,
    input logic                    closing_i,

    // Journal read port
    output logic              read_valid_o,
    output srr_slot_t         read_slot_o,
    input  logic              read_grant_i,
    input  logic              read_data_valid_i,
    input  srr_journal_code_t read_code_i,

    // Granted read
    output logic                 grant_valid_o,
    output logic [LoadWidth-1:0] grant_load_o,
    output logic                 grant_newest_o,

    // Decode verdict in the decode cycle
    output logic                                   verdict_valid_o,
    output logic                                   verdict_context_o,
    output logic                                   verdict_validated_o,
    output srr_ecc_class_e                         verdict_class_o,
    output srr_word_addr_t                         verdict_word_addr_o,
    output logic           [JournalCheckWidth-1:0] verdict_syndrome_o,

    // Corrected word, registered after the decode
    output logic                      decoded_valid_o,
    output logic      [LoadWidth-1:0] decoded_load_o,
    output logic                      decoded_newest_o,
    output srr_word_t                 decoded_data_o,

    output logic [NumContexts-1:0] open_busy_o,

    // Self-test
    input  logic              selftest_enable_i,
    input  srr_journal_info_t selftest_pattern_i,
    output srr_st_verdict_t   selftest_result_o
);

  typedef struct packed {
    logic                 valid;
    logic [LoadWidth-1:0] load;
    logic                 newest;
    logic                 validated;
  } stage_t;

  logic                                      request_valid_q;
  srr_slot_t                                 request_slot_q;
  logic              [        LoadWidth-1:0] request_load_q;
  logic                                      request_newest_q;
  logic                                      request_valid_d;
  srr_slot_t                                 request_slot_d;
  logic              [        LoadWidth-1:0] request_load_d;
  logic                                      request_newest_d;
  logic                                      request_free;
  logic                                      grant_fire;
  logic              [        LoadWidth-1:0] pointer_q;
  logic                                      pointer_advance;

  logic              [         NumLoads-1:0] open_remaining;
  logic              [         NumLoads-1:0] newest_remaining;
  logic              [         NumLoads-1:0] candidate_any;
  logic              [        LoadWidth-1:0] picked_load;
  logic                                      picked_newest;

  stage_t                                    grant_stage_d;
  stage_t                                    grant_stage_q;
  stage_t                                    read_stage_d;
  stage_t                                    read_stage_q;
  logic                                      decode_live;

  srr_journal_info_t                         corrected_info;
  logic              [JournalCheckWidth-1:0] corrected_check;
  logic              [JournalCheckWidth-1:0] syndrome;
  srr_ecc_class_e                            ecc_class;

  // Round robin over the load table, starting at the pointer
  function automatic logic [LoadWidth-1:0] round_robin(logic [NumLoads-1:0] request,
                                                       logic [LoadWidth-1:0] pointer);
    logic [LoadWidth-1:0] pick;
    logic [LoadWidth-1:0] index;
    pick = pointer;
    for (int offset = int'(NumLoads) - 1; offset >= 0; offset--) begin
      index = pointer + LoadWidth'(offset);
      if (request[index]) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  // Drop the read granted in this cycle from the candidates
  assign grant_fire = request_valid_q & read_grant_i;

  always_comb begin
    open_remaining   = open_candidate_i;
    newest_remaining = newest_candidate_i;
    if (grant_fire && request_newest_q) begin
      newest_remaining[request_load_q] = 1'b0;
    end
    if (grant_fire && !request_newest_q) begin
      open_remaining[request_load_q] = 1'b0;
    end
  end

  assign candidate_any = open_remaining | newest_remaining;
  assign picked_load   = round_robin(candidate_any, pointer_q);
  assign picked_newest = ~open_remaining[picked_load];

  // Choose the next request: table loads first, then the load being accepted
  assign request_free  = ~request_valid_q | read_grant_i | load_squash_i[request_load_q];

  always_comb begin
    request_valid_d  = 1'b0;
    request_load_d   = picked_load;
    request_newest_d = picked_newest;
    request_slot_d   = picked_newest ? newest_slot_i[picked_load] : open_slot_i[picked_load];
    pointer_advance  = 1'b0;
    if (|candidate_any) begin
      request_valid_d = 1'b1;
      pointer_advance = 1'b1;
    end else if (bypass_valid_i) begin
      request_valid_d  = 1'b1;
      request_load_d   = bypass_load_i;
      request_newest_d = bypass_newest_i;
      request_slot_d   = bypass_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q  <= 1'b0;
      request_slot_q   <= '0;
      request_load_q   <= '0;
      request_newest_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q  <= request_valid_d;
      request_slot_q   <= request_slot_d;
      request_load_q   <= request_load_d;
      request_newest_q <= request_newest_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (request_free && pointer_advance) begin
      pointer_q <= picked_load + LoadWidth'(1);
    end
  end

  assign read_valid_o = request_valid_q;
  assign read_slot_o = request_slot_q;

  assign grant_valid_o = grant_fire;
  assign grant_load_o = request_load_q;
  assign grant_newest_o = request_newest_q;

  // Track the read until its code word returns two cycles after the grant.
  // The entry class is sampled at the grant because a validation can land
  // between the lookup and the first cycle in which the read counts as busy.
  // Such an entry may even have drained by the grant. A slot that is no longer
  // written was therefore validated, or it was discarded and its load is squashed.
  // While the bank's ring closes, every unvalidated entry belongs to the closing epoch.
  always_comb begin
    grant_stage_d.valid = grant_fire & ~load_squash_i[request_load_q];
    grant_stage_d.load = request_load_q;
    grant_stage_d.newest = request_newest_q;
    grant_stage_d.validated = request_newest_q |
        slot_validated_i[request_slot_q[SlotIndexWidth-1:0]] |
        ~slot_written_i[request_slot_q[SlotIndexWidth-1:0]] | closing_i;
    read_stage_d = grant_stage_q;
    read_stage_d.valid = grant_stage_q.valid & ~load_squash_i[grant_stage_q.load];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_stage_q <= '0;
    end else if (grant_stage_d.valid || grant_stage_q.valid) begin
      grant_stage_q <= grant_stage_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stage_q <= '0;
    end else if (read_stage_d.valid || read_stage_q.valid) begin
      read_stage_q <= read_stage_d;
    end
  end

  // Decode the registered code word
  srr_hsiao_dec #(
      .InfoWidth (JournalInfoWidth),
      .CheckWidth(JournalCheckWidth)
  ) u_decoder (
      .info_i     (read_code_i.info),
      .check_i    (read_code_i.check),
      .info_o     (corrected_info),
      .check_o    (corrected_check),
      .syndrome_o (syndrome),
      .ecc_class_o(ecc_class)
  );

  assign decode_live = read_stage_q.valid & ~load_squash_i[read_stage_q.load];

  assign verdict_valid_o = decode_live & ~selftest_enable_i;
  assign verdict_context_o = load_context_i[read_stage_q.load];
  assign verdict_validated_o = read_stage_q.validated;
  assign verdict_class_o = ecc_class;
  assign verdict_word_addr_o = corrected_info.word_addr;
  assign verdict_syndrome_o = syndrome;

  assign selftest_result_o = '{
          ecc_class: ecc_class,
          data_match: corrected_info == selftest_pattern_i,
          syndrome: syndrome
      };

  // Register the corrected word for the merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_valid_o  <= 1'b0;
      decoded_load_o   <= '0;
      decoded_newest_o <= 1'b0;
    end else if (decode_live || decoded_valid_o) begin
      decoded_valid_o  <= decode_live;
      decoded_load_o   <= read_stage_q.load;
      decoded_newest_o <= read_stage_q.newest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_live) begin
      decoded_data_o <= corrected_info.data;
    end
  end

  // Report open reads between grant and decode
  always_comb begin
    open_busy_o = '0;
    if (grant_stage_q.valid && !grant_stage_q.newest) begin
      open_busy_o[load_context_i[grant_stage_q.load]] = 1'b1;
    end
    if (read_stage_q.valid && !read_stage_q.newest) begin
      open_busy_o[load_context_i[read_stage_q.load]] = 1'b1;
    end
  end

  // Sink fields the read path does not use
  logic unused_decode;
  assign unused_decode = ^{corrected_check, corrected_info.mask, corrected_info.device,
                           read_data_valid_i};

endmodule
