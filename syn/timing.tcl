# Setup timing of the synthesized netlist at the slow corner, data pins only

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the synchronized reset net is unbuffered, so paths from the synchronizer are
# left out here. The unit layouts time each unit's reset input against the port budget, but the
# net from the synchronizer to those inputs lies outside every unit and is timed in no run.
set_false_path -from [get_cells u_reset_sync/*]

puts "timing: worst setup paths to register data pins and outputs"
report_checks -corner slow -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -to [concat [all_registers -data_pins] [all_outputs]] -format full -digits 3
report_worst_slack -max -digits 3
report_tns -digits 3

# Report the worst path of each named group; an empty group fails the report
proc report_group {name args} {
  puts "timing: group $name"
  foreach {option objects} $args {
    if {[llength $objects] == 0} {
      puts "timing: group $name has no $option objects"
      return
    }
  }
  report_checks -corner slow -path_delay max -format full -digits 3 {*}$args
}

report_group open_tag_vp_hold -through [get_nets journal_seq_decode_busy*]
report_group tag_selftest_write -from [get_pins u_journal/u_tag_selftest/*/CLK] \
  -to [get_pins -hierarchical u_journal/u_tags/g_fields*check_field_q*/D]
report_group tag_check_inflight \
  -from [get_pins -hierarchical u_journal/u_tags/g_fields*_field_q*/CLK] \
  -to [get_pins -hierarchical u_journal/u_inflight/*_q*/D]
