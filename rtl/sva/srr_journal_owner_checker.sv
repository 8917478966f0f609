// Journal word ownership assertions

module srr_journal_owner_checker
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries,
    parameter int unsigned NumStages    = 4
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input srr_mode_e                         mode_i,
    input srr_tag_t       [JournalDepth-1:0] tags_i,
    input logic           [   NumStages-1:0] stage_valid_i,
    input logic           [   NumStages-1:0] stage_allocate_i,
    input logic           [   NumStages-1:0] stage_ring_i,
    input srr_word_addr_t [   NumStages-1:0] stage_word_addr_i
);

  logic [JournalDepth-1:0] open_intact;
  logic [JournalDepth-1:0] slot_ring;
  logic [   NumStages-1:0] stage_owner;
  logic [   NumStages-1:0] stage_meets_open;
  logic [   NumStages-1:0] stage_meets_stage;

  // Take an open entry into account while its tag code holds; an upset open tag rolls back
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_slot
    logic [TagCheckWidth-1:0] encoded;

    srr_hsiao_enc #(
        .InfoWidth (TagInfoWidth),
        .CheckWidth(TagCheckWidth)
    ) u_enc (
        .info_i ({tags_i[slot].word_addr, tags_i[slot].mask, tags_i[slot].device}),
        .check_o(encoded)
    );

    assign open_intact[slot] = tags_i[slot].written && !tags_i[slot].validated &&
        encoded == tags_i[slot].check;
    assign slot_ring[slot] = (mode_i == MODE_SPLIT) ? 1'(slot % NumBanks) : 1'b0;
  end

  // Compare every store that will allocate with the open entries and with each other
  always_comb begin
    stage_meets_open  = '0;
    stage_meets_stage = '0;
    for (int stage = 0; stage < int'(NumStages); stage++) begin
      stage_owner[stage] = stage_valid_i[stage] && stage_allocate_i[stage];
    end
    for (int stage = 0; stage < int'(NumStages); stage++) begin
      for (int slot = 0; slot < int'(JournalDepth); slot++) begin
        if (stage_owner[stage] && open_intact[slot] && slot_ring[slot] == stage_ring_i[stage] &&
            tags_i[slot].word_addr == stage_word_addr_i[stage]) begin
          stage_meets_open[stage] = 1'b1;
        end
      end
      for (int other = stage + 1; other < int'(NumStages); other++) begin
        if (stage_owner[stage] && stage_owner[other] &&
            stage_ring_i[stage] == stage_ring_i[other] &&
            stage_word_addr_i[stage] == stage_word_addr_i[other]) begin
          stage_meets_stage[stage] = 1'b1;
        end
      end
    end
  end

  // A word has at most one owner in a ring: one open entry or one store on its way to a new one
  a_owner_stage_no_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_meets_open == '0);

  a_owner_stage_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_meets_stage == '0);

endmodule
