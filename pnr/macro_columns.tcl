# Macro columns with each pin edge on a channel

# Place the macros in pairs of columns, backs together, so that the pin edge
# of every macro faces a routing channel. A pin edge that faces another macro
# across the halo alone leaves too few tracks for the 212 pins of a register
# file, and the router ends with shorts there.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} { lappend macros [list [$inst getName] $inst] }
}

if {[llength $macros] > 0} {
  set macros [lsort -index 0 $macros]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

  # Largest macro sets the grid
  set width 0.0
  set height 0.0
  foreach entry $macros {
    set master [[lindex $entry 1] getMaster]
    set width [expr {max($width, double([$master getWidth]) / $dbu)}]
    set height [expr {max($height, double([$master getHeight]) / $dbu)}]
  }

  # Rows per column and columns needed
  set core [$block getCoreArea]
  set core_lx [expr {double([$core xMin]) / $dbu}]
  set core_ly [expr {double([$core yMin]) / $dbu}]
  set core_w [expr {double([$core dx]) / $dbu}]
  set core_h [expr {double([$core dy]) / $dbu}]
  set row_pitch [expr {$height + 2 * $halo_y}]
  set rows [expr {int(($core_h - 2 * $halo_y) / $row_pitch)}]
  if {$rows < 1} { error "macro columns: a $height um macro does not fit the core height of $core_h um" }
  set columns [expr {([llength $macros] + $rows - 1) / $rows}]
  set pairs [expr {($columns + 1) / 2}]

  # Share the width left over as channels, at most 20 um each
  set pair_width [expr {2 * $width + 2 * $halo_x}]
  set channel [expr {min(20.0, ($core_w - $pairs * $pair_width) / ($pairs + 1))}]
  set channel_least [expr {2 * $halo_x + 4.0}]
  if {$channel < $channel_least} {
    error "macro columns: $columns columns of [llength $macros] macros leave channels of $channel um in a $core_w um core, less than $channel_least um"
  }
  puts "macro columns: [llength $macros] macros in $columns columns of up to $rows, channels of [format %.1f $channel] um"

  # Fill each column from the bottom, left column pins left, right column pins
  # right. A macro may overlap one still at its first place until that one moves.
  set index 0
  foreach entry $macros {
    set column [expr {$index / $rows}]
    set row [expr {$index % $rows}]
    set pair [expr {$column / 2}]
    set x [expr {$core_lx + $channel + $pair * ($pair_width + $channel)}]
    set orient R0
    if {$column % 2} {
      set x [expr {$x + $width + 2 * $halo_x}]
      set orient MY
    }
    set y [expr {$core_ly + $halo_y + $row * $row_pitch}]
    [lindex $entry 1] setPlacementStatus PLACED
    place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient -allow_overlap
    [lindex $entry 1] setPlacementStatus LOCKED
    incr index
  }
}
