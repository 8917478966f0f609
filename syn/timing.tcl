# Setup timing of the synthesized netlist at the slow corner, data pins only

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the synchronized reset net is unbuffered, so paths from the synchronizer are
# left out here; the layout times them once the net is buffered
set_false_path -from [get_cells u_reset_sync/*]

puts "timing: worst setup paths to register data pins and outputs"
report_checks -corner slow -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -to [concat [all_registers -data_pins] [all_outputs]] -format full -digits 3
report_worst_slack -max -digits 3
report_tns -digits 3
