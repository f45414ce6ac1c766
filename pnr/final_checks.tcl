# Layout checks at both corners

set checks_file $::env(REPORTS_DIR)/6_checks.rpt
set handle [open $checks_file w]

# Worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    puts $handle [format "slack %s %s %.1f" $corner $kind $slack]
  }
}

# Cells, macros and area, leaving out fill, tap and decap cells
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type] || [string match "ENDCAP*" $type]} { continue }
  if {[string match "DECAP*" [$master getName]]} { continue }
  incr cells
  if {[$master isBlock]} { incr macros }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "area %.1f" $cell_area]
puts $handle [format "core_area %.1f" $core_area]
puts $handle [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"
close $handle
puts "Wrote $checks_file"
