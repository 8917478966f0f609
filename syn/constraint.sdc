# Sioule-RRU timing constraints, 96 MHz

set clock_period 10.4
set top_level [expr {$::env(DESIGN_NAME) eq "srr_top"}]

create_clock -name clk -period 10.4 [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port budgets. Every port of a layout, the whole design or one unit, leaves 30% of the period
# to the logic outside it. A unit input may change right at the clock edge, so each unit fixes
# the hold time of its own inputs. A path with logic on both sides of a unit boundary is timed
# only in a layout of the whole design.
set input_max [expr {$clock_period * 0.30}]
set input_min [expr {$top_level ? 0.30 : 0.0}]
set output_max [expr {$clock_period * 0.30}]
set output_min 0.0

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
if {!$top_level} {
  set data_inputs [all_inputs -no_clocks]
}

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# The reset pin of the whole design only asserts asynchronously. srr_reset_sync times its release
# inside the clock domain, so the path from the pin itself carries no synchronous requirement. A
# unit gets the synchronized reset, so its rst_ni keeps the budget of a data input.
if {$top_level} {
  set_input_delay 0.0 -clock clk [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
