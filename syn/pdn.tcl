# Power grid with the journal RAM macros

# Connect cell and macro supplies
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid as in the platform
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# Join the Metal4 supply pins of each RAM macro to TopMetal1 through Metal5 stripes. The macro
# is 64.36 um tall, so a 10 um pitch gives every macro six stripes of each net.
set ram_masters {}
foreach library [[ord::get_db] getLibs] {
  foreach cell [$library getMasters] {
    if {[string match RM_IHPSG13_* [$cell getName]]} {
      lappend ram_masters [$cell getName]
    }
  }
}
if {[llength $ram_masters] > 0} {
  define_pdn_grid -name {ram} -voltage_domains {CORE} -macro -cells $ram_masters \
    -halo {2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {ram} -layer {Metal5} -width {2.200} -pitch {10.0} -offset {4.0} \
    -starts_with POWER
  add_pdn_connect -grid {ram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {ram} -layers {Metal5 TopMetal1}
}
