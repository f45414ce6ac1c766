# Joined timing of the routed units

set join_dir $::env(JOIN_DIR)
set report   $join_dir/join.rpt

# Wires between units, and between a unit's rest and its pieces, are not laid
# out. Each net that reaches a unit or piece is taken as a 200 um wire (half a
# side of the joined large build, more than the side of every unit but the
# large brk_clutter) at the platform's estimate for signal wires, 0.1733 fF/um.
# The load counts for setup only, so that hold sees no more than the pins.
set wire_length 200
set wire_load   [format %.1f [expr {$wire_length * 0.1733}]]
file delete -force $report $join_dir/join_paths.rpt

# Read both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(JOIN_${corner}_LIBS) {
    if {![file exists $lib]} { error "join: missing library $lib" }
    read_liberty -corner $corner $lib
  }
}

# Link the top with the routed units
read_verilog $join_dir/joined.v
link_design brk_rsp
read_sdc $::env(JOIN_SDC)
set_propagated_clock [all_clocks]

# Read the extracted parasitics of every layout at its instance
source $join_dir/parasitics.tcl

# Find the top-level nets that reach a unit. The top's clock net is left
# ideal, so each unit's clock tree keeps its own latency, and nets between two
# cells of the top's own glue get no wire.
set units {}
set handle [open $join_dir/layouts.txt r]
foreach line [split [string trim [read $handle]] "\n"] {
  set path [lindex $line 0]
  if {[string first / $path] < 0} { lappend units $path }
}
close $handle
set top_nets {}
set glue_nets 0
foreach net [get_nets *] {
  if {[get_full_name $net] eq "clk"} { continue }
  set reaches_unit 0
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[lindex [split [get_full_name $pin] /] 0] in $units} { set reaches_unit 1 }
  }
  if {$reaches_unit} { lappend top_nets $net } else { incr glue_nets }
}
if {[llength $top_nets] == 0} { error "join: no top-level nets reach a unit" }
set cut_nets {}
set handle [open $join_dir/boundaries.txt r]
foreach name [split [string trim [read $handle]] "\n"] {
  if {$name eq ""} { continue }
  set net [get_nets -quiet $name]
  if {[llength $net] != 1} { error "join: no net $name" }
  lappend cut_nets $net
}
close $handle
set_load -max $wire_load [concat $top_nets $cut_nets]
puts "join: $wire_load fF for setup on [llength $top_nets] top-level nets and [llength $cut_nets] nets between pieces, none on $glue_nets nets of the top's glue"

set handle [open $report w]
puts $handle "top_nets [llength $top_nets]"
puts $handle "piece_nets [llength $cut_nets]"
puts $handle "glue_nets $glue_nets"
puts $handle "wire_load $wire_load"

# Worst slack of the whole block and of paths that cross a unit boundary
foreach corner {WC BC} {
  foreach {kind min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    puts $handle [format "slack %s %s %.1f" $corner $kind $slack]
    set paths [find_timing_paths -through $top_nets -path_delay $min_max -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} { error "join: no path through the top-level nets at $corner $kind" }
    puts $handle [format "crossing %s %s %.1f" $corner $kind [get_property [lindex $paths 0] slack]]
    puts "join: $corner $kind worst $slack, crossing [get_property [lindex $paths 0] slack]"
  }
}

# Time setup once more with the pins alone, to show what the wire estimate costs
set_load -max 0 [concat $top_nets $cut_nets]
foreach corner {WC BC} {
  set slack [worst_slack -max -corner $corner]
  puts $handle [format "no_wire %s setup %.1f" $corner $slack]
  puts "join: $corner setup without the wire estimate $slack"
}
set_load -max $wire_load [concat $top_nets $cut_nets]
close $handle

# List the worst endpoints of all paths and of crossing paths, each worst path in full
set paths_file $join_dir/join_paths.rpt
foreach corner {WC BC} {
  foreach min_max {max min} {
    foreach {group through} [list all {} crossing [list -through $top_nets]] {
      set handle [open $paths_file a]
      puts $handle "\n==== $group paths, $corner, [expr {$min_max eq "max" ? "setup" : "hold"}]"
      close $handle
      report_checks {*}$through -path_delay $min_max -corner $corner \
        -group_path_count 20 -endpoint_path_count 1 -format end >> $paths_file
      report_checks {*}$through -path_delay $min_max -corner $corner \
        -fields {capacitance slew fanout net} -digits 1 >> $paths_file
    }
  }
}
puts "join: wrote $report"
