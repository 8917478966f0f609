# Hold buffer limit

# Raise the resizer's buffer limit from 20% to 60% of the instances. A small unit such as
# srr_lockstep_axi registers most of its input bits directly, so it needs about one hold buffer
# per input bit, which the whole design absorbs within the default limit.
if {[info commands srr_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper srr_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    srr_flow_repair_timing_helper -max_buffer_percent 60 {*}$args
  }
}
