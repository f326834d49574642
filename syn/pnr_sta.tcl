# Routed unit at each corner, with the extracted parasitics of the finish step
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# BUILD, reduced where config.mk sets top parameters for the unit
if { [env_var_exists_and_non_empty VERILOG_TOP_PARAMS] } {
  puts "pnr build: reduced ([join $::env(VERILOG_TOP_PARAMS)])"
} else {
  puts "pnr build: full"
}

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE {
      incr std_cells
      set std_area [expr {$std_area + $area}]
    }
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "pnr cells: %d standard, %d macros" $std_cells $macros]
puts [format "pnr area (um2): standard %.1f, macros %.1f, core %.1f" \
  $std_area $macro_area $core_area]
puts [format "pnr utilization (%%): %.1f" [expr {100.0 * ($std_area + $macro_area) / $core_area}]]

# ROUTED NETS
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts "pnr nets: $routed routed, $unrouted unrouted"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$min_max]
    set tns [sta::total_negative_slack -corner $corner -$min_max]
    puts [format "pnr %s %s (ps): worst %.1f, total negative %.1f" $corner $check $worst $tns]
  }
}
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -fields {slew cap fanout}
  report_checks -path_delay min -scenes $corner -fields {slew cap fanout}
}
