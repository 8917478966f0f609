// Journal ring accounting

`include "srr_formal_defs.svh"

module srr_ring_formal
  import srr_pkg::*;
#(
    parameter int unsigned JournalDepth = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input srr_mode_e       mode_i,
    input logic            clear_i,
    input logic      [1:0] reserve_count_i,
    input logic            allocate_i,
    input logic            coalesce_i,
    input logic            land_i,
    input logic            free_valid_i,
    input logic      [2:0] free_count_i,
    input logic            validate_i,
    input logic            discard_i
);

  localparam int unsigned Width = OccupancyWidth + 2;

  srr_ring_t                      ring_o;
  srr_slot_t                      allocate_position_o;
  logic      [OccupancyWidth-1:0] claimed_o;
  logic                           space_o;
  logic                           watermark_o;
  logic                           pointer_error_o;
  srr_mode_e                      mode_q;
  logic      [         Width-1:0] size;
  logic      [         Width-1:0] unused_q;
  logic      [         Width-1:0] flight_q;
  logic      [         Width-1:0] open_q;
  logic      [         Width-1:0] validated_q;
  logic      [         Width-1:0] claimed;
  logic      [         Width-1:0] freed;
  logic      [         Width-1:0] landed;
  logic                           settled_q;

  srr_journal_ring #(
      .JournalDepth(JournalDepth)
  ) u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mode_i             (mode_q),
      .clear_i            (clear_i),
      .reserve_count_i    (reserve_count_i),
      .allocate_i         (allocate_i),
      .coalesce_i         (coalesce_i),
      .land_i             (land_i),
      .free_valid_i       (free_valid_i),
      .free_count_i       (free_count_i),
      .validate_i         (validate_i),
      .discard_i          (discard_i),
      .watermark_i        (OccupancyWidth'(JournalDepth / 2)),
      .ring_o             (ring_o),
      .allocate_position_o(allocate_position_o),
      .claimed_o          (claimed_o),
      .space_o            (space_o),
      .watermark_o        (watermark_o),
      .pointer_error_o    (pointer_error_o)
  );

  // Change the mode only with the ring cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_LOCKSTEP;
    end else if (clear_i) begin
      mode_q <= mode_i;
    end
  end

  assign size = (mode_q == MODE_SPLIT) ? Width'(JournalDepth / NumBanks) : Width'(JournalDepth);
  assign claimed = unused_q + flight_q + open_q + validated_q;
  assign freed = free_valid_i ? Width'(free_count_i) : '0;
  assign landed = Width'(land_i);

  // Keep to the journal's use of the ring: claims within the ring, every event on a claim it
  // holds, a VP only with no store in flight, a clear only with the ring empty
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (claimed + Width'(reserve_count_i) <= size);
      assume (!(allocate_i && coalesce_i));
      assume (!(allocate_i || coalesce_i) || unused_q != '0);
      assume (!land_i || flight_q != '0);
      assume (freed <= validated_q && freed <= Width'(DrainBurstMax));
      assume (!validate_i || discard_i || flight_q - landed == '0);
      assume (!clear_i || claimed == '0);
    end
  end
`endif

  // Space is a flop that stays low in the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // Count the claims by stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_q <= '0;
      flight_q <= '0;
      open_q <= '0;
      validated_q <= '0;
    end else if (clear_i) begin
      unused_q <= '0;
      flight_q <= '0;
      open_q <= '0;
      validated_q <= '0;
    end else if (discard_i) begin
      unused_q <= '0;
      flight_q <= '0;
      open_q <= '0;
      validated_q <= validated_q - freed;
    end else begin
      unused_q <= unused_q + Width'(reserve_count_i) - Width'(allocate_i) - Width'(coalesce_i);
      flight_q <= flight_q + Width'(allocate_i) - landed;
      open_q <= validate_i ? '0 : open_q + landed;
      validated_q <= validated_q - freed + (validate_i ? open_q + landed : '0);
    end
  end

  `SRR_RESET_FIRST(clk_i, rst_ni)

  `SRR_PROVE(ring_pointers_agree, clk_i, rst_ni, !pointer_error_o)
  `SRR_PROVE(ring_count, clk_i, rst_ni, Width'(ring_o.count) == open_q + validated_q)
  `SRR_PROVE(ring_validated, clk_i, rst_ni, Width'(ring_o.validated_count) == validated_q)
  `SRR_PROVE(ring_claimed, clk_i, rst_ni, Width'(claimed_o) == claimed)
  `SRR_PROVE(ring_space, clk_i, settled_q, space_o == (claimed < size))
  `SRR_PROVE(ring_allocate_position, clk_i, rst_ni,
             allocate_position_o == ((ring_o.tail + SlotWidth'(flight_q)) & SlotWidth'(size - 1)))
  `SRR_REACH(ring_full, clk_i, rst_ni, Width'(ring_o.count) == size && validated_q != '0)

endmodule
