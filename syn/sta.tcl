# Post-synthesis timing at the slow corner, data pins only
if { ![info exists ::env(LIBS)] || [llength $::env(LIBS)] == 0 } {
  error "LIBS names no Liberty file"
}
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
# TOP names a unit synthesized alone
if {[info exists ::env(TOP)] && $::env(TOP) ne ""} {
  link_design $::env(TOP)
} else {
  link_design inu_top
}
read_sdc $::env(SDC)

# The synchronized reset is not buffered before placement, so recovery and removal checks
# of the asynchronous pins are left to the layout run.
set sta_recovery_removal_checks_enabled 0

# A cell that no Liberty file defines links as a black box, which cuts every path through it
set untimed 0
foreach inst [get_cells -hierarchical *] {
  if { ![get_property $inst is_hierarchical] && [get_property $inst liberty_cell] in {"" NULL} } {
    incr untimed
  }
}
puts "cells without a timing model: $untimed"

# With no timed path the worst slack is the tool's infinity, which is printed as none
set worst [sta::worst_slack -max]
if { abs($worst) > 1e20 } {
  puts "worst setup slack (ps): none"
} else {
  puts "worst setup slack (ps): [format %.1f $worst]"
}
puts "total negative slack (ps): [format %.1f [sta::total_negative_slack -max]]"
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {slew cap fanout}
