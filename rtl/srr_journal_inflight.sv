// Journal in-flight store table

module srr_journal_inflight
  import srr_pkg::*;
#(
    parameter int unsigned Depth = srr_pkg::InflightDepth,
    localparam int unsigned IndexWidth = $clog2(Depth)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  srr_word_addr_t                   compare_word_addr_i,
    input  logic                             compare_ring_i,
    input  logic                             compare_device_i,
    output logic                             store_hit_o,
    output logic           [ IndexWidth-1:0] store_index_o,
    output logic                             store_final_o,
    output srr_slot_t                        store_slot_o,
    output srr_word_t                        store_data_o,
    output srr_strb_t                        store_mask_o,
    output srr_strb_t                        load_lanes_o,
    output srr_word_t                        load_data_o,
    input  logic                             allocate_i,
    input  logic                             allocate_ring_i,
    input  logic                             allocate_device_i,
    input  srr_word_addr_t                   allocate_word_addr_i,
    input  srr_strb_t                        allocate_strb_i,
    input  srr_word_t                        allocate_data_i,
    output logic           [ IndexWidth-1:0] allocate_index_o,
    output logic                             full_o,
    input  logic                             decide_i,
    input  logic           [ IndexWidth-1:0] decide_index_i,
    input  srr_slot_t                        decide_slot_i,
    input  logic                             decide_final_i,
    input  srr_word_t                        decide_data_i,
    input  srr_strb_t                        decide_mask_i,
    input  logic                             finalize_i,
    input  logic           [ IndexWidth-1:0] finalize_index_i,
    input  srr_word_t                        finalize_data_i,
    input  srr_strb_t                        finalize_mask_i,
    input  logic                             release_i,
    input  logic           [ IndexWidth-1:0] release_index_i,
    input  logic           [NumContexts-1:0] discard_i,
    input  logic           [ IndexWidth-1:0] read_index_i,
    output logic                             read_final_o,
    output srr_slot_t                        read_slot_o,
    output srr_word_t                        read_data_o,
    output srr_strb_t                        read_mask_o,
    output logic           [NumContexts-1:0] ring_busy_o
);

  logic           [Depth-1:0]            valid_q;
  logic           [Depth-1:0]            ring_q;
  logic           [Depth-1:0]            device_q;
  logic           [Depth-1:0]            final_q;
  srr_word_addr_t [Depth-1:0]            word_addr_q;
  srr_strb_t      [Depth-1:0]            strb_q;
  srr_strb_t      [Depth-1:0]            mask_q;
  srr_word_t      [Depth-1:0]            data_q;
  srr_slot_t      [Depth-1:0]            slot_q;
  // older_q[i][j]: entry i was allocated before entry j
  logic           [Depth-1:0][Depth-1:0] older_q;

  logic           [Depth-1:0]            hit;
  logic           [Depth-1:0]            newest;
  logic           [Depth-1:0]            candidate_entry;
  logic           [Depth-1:0]            free_entry;

  // Match the request against normal stores of its ring
  for (genvar entry = 0; entry < Depth; entry++) begin : g_hit
    assign hit[entry] = valid_q[entry] && !device_q[entry] && !compare_device_i &&
        (ring_q[entry] == compare_ring_i) && (word_addr_q[entry] == compare_word_addr_i);
    assign newest[entry] = hit[entry] && !(|(hit & older_q[entry]));
  end

  // Select the newest matching store
  always_comb begin
    store_hit_o   = |hit;
    store_index_o = '0;
    store_final_o = 1'b0;
    store_slot_o  = '0;
    store_data_o  = '0;
    store_mask_o  = '0;
    for (int entry = 0; entry < int'(Depth); entry++) begin
      if (newest[entry]) begin
        store_index_o |= IndexWidth'(entry);
        store_final_o |= final_q[entry];
        store_slot_o |= slot_q[entry];
        store_data_o |= data_q[entry];
        store_mask_o |= mask_q[entry];
      end
    end
  end

  // Select the newest byte per lane for a load, own strobes only
  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_lane
    logic [Depth-1:0] lane_hit;
    logic [Depth-1:0] lane_newest;

    for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
      assign lane_hit[entry] = hit[entry] && strb_q[entry][lane];
      assign lane_newest[entry] = lane_hit[entry] && !(|(lane_hit & older_q[entry]));
    end

    always_comb begin
      load_lanes_o[lane] = |lane_hit;
      load_data_o[lane*8+:8] = '0;
      for (int entry = 0; entry < int'(Depth); entry++) begin
        if (lane_newest[entry]) begin
          load_data_o[lane*8+:8] |= data_q[entry][lane*8+:8];
        end
      end
    end
  end

  // Pick the lowest free entry
  always_comb begin
    allocate_index_o = '0;
    candidate_entry = '0;
    free_entry = '0;
    for (int entry = int'(Depth) - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        allocate_index_o = IndexWidth'(entry);
      end
    end
    candidate_entry[allocate_index_o] = !valid_q[allocate_index_o];
    free_entry[allocate_index_o] = allocate_i;
  end

  assign full_o = &valid_q;

  // Track allocation, decision, merge and landing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ring_q <= '0;
      device_q <= '0;
      final_q <= '0;
      word_addr_q <= '0;
      strb_q <= '0;
      mask_q <= '0;
      data_q <= '0;
      slot_q <= '0;
      older_q <= '0;
    end else begin
      if (release_i) begin
        valid_q[release_index_i] <= 1'b0;
      end
      if (decide_i) begin
        slot_q[decide_index_i] <= decide_slot_i;
        if (decide_final_i) begin
          final_q[decide_index_i] <= 1'b1;
          data_q[decide_index_i]  <= decide_data_i;
          mask_q[decide_index_i]  <= decide_mask_i;
        end
      end
      if (finalize_i) begin
        final_q[finalize_index_i] <= 1'b1;
        data_q[finalize_index_i]  <= finalize_data_i;
        mask_q[finalize_index_i]  <= finalize_mask_i;
      end
      for (int entry = 0; entry < int'(Depth); entry++) begin
        // Load the request into the free entry whether or not it is allocated, and set only the
        // valid bit on the accept. The accept comes late from the tag checks, and the fields and
        // age of an entry are read only while it is valid.
        if (candidate_entry[entry]) begin
          ring_q[entry] <= allocate_ring_i;
          device_q[entry] <= allocate_device_i;
          final_q[entry] <= 1'b0;
          word_addr_q[entry] <= allocate_word_addr_i;
          strb_q[entry] <= allocate_strb_i;
          mask_q[entry] <= '0;
          data_q[entry] <= allocate_data_i;
          for (int other = 0; other < int'(Depth); other++) begin
            older_q[other][entry] <= valid_q[other] && (other != entry);
            older_q[entry][other] <= 1'b0;
          end
        end
        if (free_entry[entry]) begin
          valid_q[entry] <= 1'b1;
        end
        if (discard_i[ring_q[entry]] && !free_entry[entry]) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Read one entry by index for a store waiting on its merge
  assign read_final_o = final_q[read_index_i];
  assign read_slot_o  = slot_q[read_index_i];
  assign read_data_o  = data_q[read_index_i];
  assign read_mask_o  = mask_q[read_index_i];

  always_comb begin
    ring_busy_o = '0;
    for (int entry = 0; entry < int'(Depth); entry++) begin
      if (valid_q[entry]) begin
        ring_busy_o[ring_q[entry]] = 1'b1;
      end
    end
  end

endmodule
