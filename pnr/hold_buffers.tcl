# Hold repair buffer limit

# Let hold repair add buffers up to the unit's own cell count. The units shift
# data from register to register directly, and with the 40 ps clock
# uncertainty every such path needs a delay cell at the fast corner, so the
# default limit of a fifth of the cells stopped repair with paths still short.
if {[info commands ::repair_timing_flow] eq ""} {
  rename ::repair_timing_helper ::repair_timing_flow
  proc ::repair_timing_helper {args} {
    ::repair_timing_flow {*}$args -max_buffer_percent 100
  }
}
