# Post-synthesis timing at the slow corner, data pins only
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

puts "worst setup slack (ps): [format %.1f [sta::worst_slack -max]]"
puts "total negative slack (ps): [format %.1f [sta::total_negative_slack -max]]"
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 -format end
report_checks -path_delay max -fields {slew cap fanout}
