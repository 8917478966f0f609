// Journal ring pointers

module srr_journal_ring
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = srr_pkg::JournalEntries
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  srr_mode_e                      mode_i,
    input  logic                           clear_i,
    input  logic      [               1:0] reserve_count_i,
    input  logic                           allocate_i,
    input  logic                           coalesce_i,
    input  logic                           land_i,
    input  logic                           free_valid_i,
    input  logic      [               2:0] free_count_i,
    input  logic                           validate_i,
    input  logic                           discard_i,
    input  logic      [OccupancyWidth-1:0] watermark_i,
    output srr_ring_t                      ring_o,
    output srr_slot_t                      allocate_position_o,
    output logic      [OccupancyWidth-1:0] claimed_o,
    output logic                           space_o,
    output logic                           watermark_o,
    output logic                           pointer_error_o
);

  localparam int unsigned CountWidth = OccupancyWidth + 1;

  srr_slot_t                      head_q;
  srr_slot_t                      start_q;
  srr_slot_t                      tail_q;
  srr_slot_t                      allocate_tail_q;
  srr_slot_t                      allocate_next_q;
  logic      [OccupancyWidth-1:0] count_q;
  logic      [OccupancyWidth-1:0] validated_count_q;
  logic      [OccupancyWidth-1:0] claimed_q;
  logic                           space_q;
  logic                           watermark_q;

  srr_slot_t                      head_d;
  srr_slot_t                      start_d;
  srr_slot_t                      tail_d;
  srr_slot_t                      allocate_tail_d;
  srr_slot_t                      allocate_next_d;
  logic      [OccupancyWidth-1:0] count_d;
  logic      [OccupancyWidth-1:0] validated_count_d;
  logic      [OccupancyWidth-1:0] claimed_d;
  // verilator lint_off UNUSEDSIGNAL
  logic      [    CountWidth-1:0] claimed_sum;
  // verilator lint_on UNUSEDSIGNAL

  srr_slot_t                      position_mask;
  logic      [OccupancyWidth-1:0] ring_size;
  logic      [OccupancyWidth-1:0] watermark_bound;
  logic      [OccupancyWidth-1:0] free_amount;

  // Size the ring for the mode
  assign ring_size = (mode_i == MODE_SPLIT) ? OccupancyWidth'(JournalDepth / NumBanks) :
      OccupancyWidth'(JournalDepth);
  assign position_mask = SlotWidth'(ring_size - 1'b1);

  // Clip the watermark to the ring size. At a reduced depth a larger threshold is never reached,
  // and a ring full of open entries would then hold its core with no VP to free it.
  assign watermark_bound = (watermark_i > ring_size) ? ring_size : watermark_i;

  assign free_amount = free_valid_i ? OccupancyWidth'(free_count_i) : '0;

  // Advance the pointers. A discard wins over every event of the open epoch.
  always_comb begin
    head_d = (head_q + SlotWidth'(free_amount)) & position_mask;
    // Add the landing last, since it arrives late from the bank arbiter
    tail_d = land_i ? ((tail_q + 1'b1) & position_mask) : tail_q;
    // Keep the position after the allocation tail ready, so no adder follows the select decision
    allocate_tail_d = allocate_i ? allocate_next_q : allocate_tail_q;
    allocate_next_d = allocate_i ? ((allocate_next_q + 1'b1) & position_mask) : allocate_next_q;
    count_d = land_i ? (count_q - free_amount + 1'b1) : (count_q - free_amount);
    validated_count_d = validated_count_q - free_amount;
    claimed_sum = CountWidth'(claimed_q) + CountWidth'(reserve_count_i) -
        CountWidth'(coalesce_i) - CountWidth'(free_amount);
    claimed_d = claimed_sum[OccupancyWidth-1:0];
    start_d = start_q;

    if (discard_i) begin
      tail_d = start_q;
      allocate_tail_d = start_q;
      allocate_next_d = (start_q + 1'b1) & position_mask;
      count_d = validated_count_q - free_amount;
      claimed_d = validated_count_q - free_amount;
    end

    if (validate_i) begin
      start_d = tail_d;
      validated_count_d = count_d;
    end

    if (clear_i) begin
      head_d = '0;
      start_d = '0;
      tail_d = '0;
      allocate_tail_d = '0;
      allocate_next_d = SlotWidth'(1);
      count_d = '0;
      validated_count_d = '0;
      claimed_d = '0;
    end
  end

  // Register the watermark from the current counts, a cycle behind them, to keep the insert
  // landing out of the comparison
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      start_q <= '0;
      tail_q <= '0;
      allocate_tail_q <= '0;
      allocate_next_q <= SlotWidth'(1);
      count_q <= '0;
      validated_count_q <= '0;
      claimed_q <= '0;
      space_q <= 1'b0;
      watermark_q <= 1'b0;
    end else begin
      head_q <= head_d;
      start_q <= start_d;
      tail_q <= tail_d;
      allocate_tail_q <= allocate_tail_d;
      allocate_next_q <= allocate_next_d;
      count_q <= count_d;
      validated_count_q <= validated_count_d;
      claimed_q <= claimed_d;
      space_q <= claimed_d < ring_size;
      watermark_q <= (count_q >= watermark_bound) && (count_q != validated_count_q);
    end
  end

  // Cross-check the pointers against the counts
  always_comb begin
    pointer_error_o = 1'b0;
    if (count_q > ring_size || validated_count_q > count_q) begin
      pointer_error_o = 1'b1;
    end
    if (((head_q + SlotWidth'(count_q)) & position_mask) != tail_q) begin
      pointer_error_o = 1'b1;
    end
    if (((head_q + SlotWidth'(validated_count_q)) & position_mask) != start_q) begin
      pointer_error_o = 1'b1;
    end
    if (|({head_q, start_q, tail_q} & ~{3{position_mask}})) begin
      pointer_error_o = 1'b1;
    end
  end

  assign ring_o = '{
          head: head_q,
          start: start_q,
          tail: tail_q,
          count: count_q,
          validated_count: validated_count_q
      };
  assign allocate_position_o = allocate_tail_q;
  assign claimed_o = claimed_q;
  assign space_o = space_q;
  assign watermark_o = watermark_q;

endmodule
