// APB event counters

module srr_apb_counters
  import srr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic            [              11:0] address_i,
    input  logic                                 write_i,
    input  srr_seq_events_t                      seq_apb_events_i,
    input  logic            [OccupancyWidth-1:0] journal_apb_occupancy_i,
    input  logic            [      NumCores-1:0] port_apb_full_stall_i,
    output logic                                 hit_o,
    output srr_word_t                            read_data_o
);

  // Counters: error count, commits, VPs by trigger, rollbacks by cause, error classes, stalls
  localparam int unsigned NumCounters = 23;
  localparam int unsigned CounterErrors = 0;
  localparam int unsigned CounterCommit = 1;
  localparam int unsigned CounterVp = 3;
  localparam int unsigned NumVpCauses = 6;
  localparam int unsigned CounterRollback = 9;
  localparam int unsigned NumRollbackCauses = 9;
  localparam int unsigned CounterCorrected = 18;
  localparam int unsigned CounterUncorrectable = 19;
  localparam int unsigned CounterSlverr = 20;
  localparam int unsigned CounterFullStall = 21;
  localparam int unsigned CounterIncrementWidth = 2;

  localparam logic [11:0] CounterOffset[NumCounters] = '{
      12'h088,
      12'h200,
      12'h204,
      12'h210,
      12'h214,
      12'h218,
      12'h21C,
      12'h220,
      12'h224,
      12'h244,
      12'h248,
      12'h24C,
      12'h250,
      12'h254,
      12'h258,
      12'h25C,
      12'h260,
      12'h274,
      12'h280,
      12'h284,
      12'h288,
      12'h28C,
      12'h290
  };
  localparam logic [11:0] OffsetPeakOccupancy = 12'h294;

  localparam srr_error_cause_e RollbackCause[NumRollbackCauses] = '{
      ERR_COMMIT_MISMATCH,
      ERR_AXI_MISMATCH,
      ERR_PARITY,
      ERR_STORE_CHECK,
      ERR_JOURNAL_SINGLE,
      ERR_JOURNAL_DOUBLE,
      ERR_TAG_PARITY,
      ERR_CHECKPOINT_ECC,
      ERR_DEVICE_REPLAY
  };

  logic [   NumCounters-1:0]                            counter_hit;
  logic [   NumCounters-1:0]                            counter_clear;
  logic [   NumCounters-1:0][CounterIncrementWidth-1:0] counter_increment;
  logic [   NumCounters-1:0][            DataWidth-1:0] counter_value;
  logic                                                 peak_hit;
  logic [OccupancyWidth-1:0]                            peak_occupancy_q;

  // Match counter offsets
  always_comb begin
    for (int unsigned index = 0; index < NumCounters; index++) begin
      counter_hit[index] = address_i == CounterOffset[index];
    end
  end

  assign peak_hit = address_i == OffsetPeakOccupancy;

  // Counter events
  always_comb begin
    counter_increment = '0;
    counter_increment[CounterErrors] = CounterIncrementWidth'(seq_apb_events_i.error);
    for (int unsigned ctx = 0; ctx < NumContexts; ctx++) begin
      counter_increment[CounterCommit+ctx] = CounterIncrementWidth'(seq_apb_events_i.commit[ctx]);
      for (int unsigned cause = 0; cause < NumVpCauses; cause++) begin
        if (seq_apb_events_i.vp[ctx]
            && seq_apb_events_i.vp_cause[ctx] == srr_vp_cause_e'(cause)) begin
          counter_increment[CounterVp+cause] += CounterIncrementWidth'(1);
        end
      end
      for (int unsigned cause = 0; cause < NumRollbackCauses; cause++) begin
        if (seq_apb_events_i.rollback[ctx]
            && seq_apb_events_i.rollback_cause[ctx] == RollbackCause[cause]) begin
          counter_increment[CounterRollback+cause] += CounterIncrementWidth'(1);
        end
      end
    end
    counter_increment[CounterCorrected] = CounterIncrementWidth'(seq_apb_events_i.corrected);
    counter_increment[CounterUncorrectable] =
        CounterIncrementWidth'(seq_apb_events_i.uncorrectable);
    counter_increment[CounterSlverr] = CounterIncrementWidth'(seq_apb_events_i.drain_error);
    for (int unsigned core = 0; core < NumCores; core++) begin
      counter_increment[CounterFullStall+core] =
          CounterIncrementWidth'(port_apb_full_stall_i[core]);
    end
  end

  // Clear a counter on any write to it
  always_comb begin
    for (int unsigned index = 0; index < NumCounters; index++) begin
      counter_clear[index] = write_i && counter_hit[index];
    end
  end

  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    srr_apb_counter #(
        .Width         (DataWidth),
        .IncrementWidth(CounterIncrementWidth)
    ) u_counter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (counter_clear[index]),
        .increment_i(counter_increment[index]),
        .count_o    (counter_value[index])
    );
  end

  // Peak journal occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_occupancy_q <= '0;
    end else if (write_i && peak_hit) begin
      peak_occupancy_q <= '0;
    end else if (journal_apb_occupancy_i > peak_occupancy_q) begin
      peak_occupancy_q <= journal_apb_occupancy_i;
    end
  end

  // Read the addressed counter
  always_comb begin
    read_data_o = '0;
    for (int unsigned index = 0; index < NumCounters; index++) begin
      if (counter_hit[index]) begin
        read_data_o = counter_value[index];
      end
    end
    if (peak_hit) begin
      read_data_o = DataWidth'(peak_occupancy_q);
    end
  end

  assign hit_o = |counter_hit || peak_hit;

  // Escalation has no counter
  logic unused_escalation;
  assign unused_escalation = seq_apb_events_i.escalation;

endmodule
