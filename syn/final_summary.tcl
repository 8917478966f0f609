# Layout summary for pnr_report.sh

set summary [open $::env(REPORTS_DIR)/6_srr_summary.rpt w]

# Record worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts $summary [format "corner %s setup %.3f hold %.3f" $corner $setup $hold]
}

# Count signal nets without routing
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $summary "nets routed $routed unrouted $unrouted"

# Count logic cells, leaving out fill, tap and decap cells
set cells 0
set area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match *decap* [$master getName]]
      || [string match *fill* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $summary [format "cells %d area %.0f" $cells $area]
close $summary
