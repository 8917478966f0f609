// APB event counter assertions

module srr_apb_counters_checker
  import srr_pkg::*;
#(
    parameter int unsigned NumCounters   = 23,
    parameter int unsigned CounterErrors = 0
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  error_event_i,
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

  // ERR_COUNT adds one for every error event and changes only with an event or a clear
  error_count_on_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !counter_clear[CounterErrors] && error_event_i && counter_value[CounterErrors] != '1
    |=> counter_value[CounterErrors] == $past(
      counter_value[CounterErrors]
  ) + 1'b1);

  error_count_without_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !counter_clear[CounterErrors] && !error_event_i |=> $stable(
      counter_value[CounterErrors]
  ));

endmodule
