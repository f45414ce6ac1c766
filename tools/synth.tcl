# Synthesis of one build of brk_rsp
#
# Arguments: file list, output folder, threads, top module (brk_rsp unless
# given). The goal is speed unless SYNTH_GOAL says otherwise, because the
# balanced goal gives back every picosecond its layout estimate spares for
# area, which leaves the plain timing report negative. The Liberty files come from the
# environment variable SYNTH_LIBS (cells first, macros last, because the first
# library sets the time unit). SYNTH_KEEP names submodules that keep their
# ports, for a unit that is laid out in pieces.

set file_list  [lindex $argv 0]
set out_dir    [lindex $argv 1]
set threads    [expr {[llength $argv] > 2 ? [lindex $argv 2] : 4}]
set top        [expr {[llength $argv] > 3 ? [lindex $argv 3] : "brk_rsp"}]
file mkdir $out_dir

# Read the libraries
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the file list: include folders, parameters and sources
set includes {}
set parameters {}
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } elseif {[string match "-G*" $line]} {
    lappend parameters -parameter [string range $line 2 end]
  } else {
    lappend sources $line
  }
}
close $handle
set_design_rules -same_polarity
read_rtl -top $top -define BRK_MACROS {*}$includes {*}$parameters {*}$sources
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP)
}
link_design $top
read_sdc syn/constraints.sdc

# Build
set_thread_count $threads
set goal [expr {[info exists ::env(SYNTH_GOAL)] ? $::env(SYNTH_GOAL) : "speed"}]
synthesize -effort 2 -goal $goal -stages $out_dir/stages

# Report
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_checks -path_count 10 -format end
report_checks -path_count 3
report_design_area
report_memories
report_cell_usage
write_netlist $out_dir/$top.v
