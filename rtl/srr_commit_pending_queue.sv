// Pending-store queue of one core

module srr_commit_pending_queue
  import srr_pkg::*;
#(
    parameter int unsigned Depth = 8,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  srr_store_record_t push_record_i,
    input  logic              commit_store_i,
    input  srr_word_addr_t    commit_word_addr_i,
    input  srr_word_t         commit_data_i,
    input  srr_strb_t         commit_strb_i,
    output logic              check_error_o,
    output logic              overflow_o,
    output logic              empty_o
);

  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(Depth - 1);

  srr_store_record_t                    storage_q       [Depth];
  logic              [PointerWidth-1:0] read_pointer_q;
  logic              [PointerWidth-1:0] write_pointer_q;
  logic              [  CountWidth-1:0] count_q;
  logic              [  CountWidth-1:0] count_next;
  logic                                 stored;
  logic                                 head_available;
  srr_store_record_t                    head;
  srr_word_t                            lane_mask;
  logic                                 head_match;
  logic                                 pop;
  logic                                 pop_stored;
  logic                                 write;

  // Take the head, or the record pushed in this cycle when the queue is empty
  assign stored         = (count_q != '0);
  assign head_available = stored || push_i;
  assign head           = stored ? storage_q[read_pointer_q] : push_record_i;

  // Compare word address, strobes and the enabled bytes
  for (genvar lane = 0; lane < StrbWidth; lane++) begin : g_lane
    assign lane_mask[lane*8+:8] = {8{commit_strb_i[lane]}};
  end

  assign head_match = (head.addr[AddrWidth-1:2] == commit_word_addr_i) &&
      (head.strb == commit_strb_i) && (((head.data ^ commit_data_i) & lane_mask) == '0);

  assign pop = commit_store_i && head_available && !flush_i;
  assign pop_stored = pop && stored;
  assign write = push_i && !flush_i && !(pop && !stored);
  assign check_error_o = commit_store_i && !flush_i && !(head_available && head_match);
  assign overflow_o = write && !pop_stored && (count_q == CountWidth'(Depth));

  always_comb begin
    count_next = count_q;
    if (write && !pop_stored && !overflow_o) begin
      count_next = count_q + 1'b1;
    end else if (pop_stored && !write) begin
      count_next = count_q - 1'b1;
    end
  end

  assign empty_o = flush_i || (count_next == '0);

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if ((write && !overflow_o) || pop_stored) begin
      if (pop_stored) begin
        read_pointer_q <= (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;
      end
      if (write && !overflow_o) begin
        write_pointer_q <= (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
      end
      count_q <= count_next;
    end
  end

  // Store records
  always_ff @(posedge clk_i) begin
    if (write && !overflow_o) begin
      storage_q[write_pointer_q] <= push_record_i;
    end
  end

endmodule
