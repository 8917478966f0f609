// Load byte source selection

module srr_forward_select
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                         device_i,
    input  srr_strb_t                    lanes_i,
    input  srr_strb_t                    inflight_lanes_i,
    input  logic      [JournalDepth-1:0] match_i,
    input  srr_slot_t                    open_slot_i,
    input  srr_strb_t                    open_mask_i,
    input  srr_tag_t  [JournalDepth-1:0] tags_i,
    output srr_strb_t                    open_lanes_o,
    output srr_strb_t                    newest_lanes_o,
    output srr_strb_t                    memory_lanes_o,
    output srr_slot_t                    open_slot_o,
    output srr_slot_t                    newest_slot_o,
    output logic                         older_validated_o,
    output logic                         older_wait_o,
    output logic                         newest_conflict_o
);

  logic      [JournalDepth-1:0] newest_hit;
  logic      [JournalDepth-1:0] older_hit;
  srr_strb_t                    needed_lanes;
  srr_strb_t                    inflight_lanes;
  srr_strb_t                    newest_mask;
  srr_strb_t                    older_mask;
  logic                         newest_any;
  logic                         newest_several;

  // Classify matched validated slots with the live tags. The journal's match stage already
  // selects the open entry for its stores, and hands the same slot and mask over with the load.
  for (genvar slot = 0; slot < JournalDepth; slot++) begin : g_hit
    logic live;
    assign live = match_i[slot] & tags_i[slot].written & ~device_i;
    assign newest_hit[slot] = live & tags_i[slot].validated & ~tags_i[slot].newer_validated;
    assign older_hit[slot] = live & tags_i[slot].validated & tags_i[slot].newer_validated;
  end

  // Reduce masks and encode slots
  always_comb begin
    newest_mask   = '0;
    newest_slot_o = '0;
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      newest_mask |= newest_hit[slot] ? tags_i[slot].mask : '0;
      newest_slot_o |= newest_hit[slot] ? SlotWidth'(slot) : '0;
    end
  end

  // Flag a word with more than one newest validated match. The newer flags carry no code, so an
  // upset that clears one would otherwise select an older entry with no error. No newest match
  // is left alone: the load then waits for every validated entry to drain and reads memory, and
  // it occurs without an upset when a load waits in the match stage across a VP.
  always_comb begin
    newest_any = 1'b0;
    newest_several = 1'b0;
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      newest_several |= newest_any & newest_hit[slot];
      newest_any |= newest_hit[slot];
    end
  end

  assign newest_conflict_o = newest_several;

  assign open_slot_o = open_slot_i;

  // Pick a source per lane
  assign needed_lanes = device_i ? '0 : lanes_i;
  assign inflight_lanes = needed_lanes & inflight_lanes_i;
  assign open_lanes_o = needed_lanes & ~inflight_lanes & open_mask_i;
  assign newest_lanes_o = needed_lanes & ~inflight_lanes & ~open_mask_i & newest_mask;
  assign memory_lanes_o = device_i ? lanes_i :
      needed_lanes & ~(inflight_lanes_i | open_mask_i | newest_mask);

  // Find older validated entries that still hold a memory lane
  assign older_validated_o = |older_hit;
  always_comb begin
    older_mask = '0;
    for (int slot = 0; slot < int'(JournalDepth); slot++) begin
      older_mask |= older_hit[slot] ? tags_i[slot].mask : '0;
    end
  end
  assign older_wait_o = |(older_mask & memory_lanes_o);

endmodule
