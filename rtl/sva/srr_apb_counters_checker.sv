// APB event counter assertions

module srr_apb_counters_checker
  import srr_pkg::*;
#(
    parameter int unsigned NumCounters = 23
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [NumCounters-1:0]                counter_clear,
    input logic [NumCounters-1:0][DataWidth-1:0] counter_value
);

  // Counters never wrap
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    counter_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !counter_clear[index] |=> counter_value[index] >= $past(
        counter_value[index]
    ));
  end

endmodule
