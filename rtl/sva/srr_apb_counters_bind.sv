// APB event counter checker binding

bind srr_apb_counters srr_apb_counters_checker #(
    .NumCounters  (NumCounters),
    .CounterErrors(CounterErrors)
) u_apb_counters_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .error_event_i(seq_apb_events_i.error),
    .counter_clear(counter_clear),
    .counter_value(counter_value)
);
