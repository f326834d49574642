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
# A master without a Liberty cell has no timing arcs, so every path through it would go
# unchecked. Fill, decap, well taps and end caps are physical only and need none.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
set untimed 0
set timed_masters [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -glob -- $type {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE {
      incr std_cells
      set std_area [expr {$std_area + $area}]
    }
  }
  if { $type in {CORE_SPACER CORE_WELLTAP} || [string match ENDCAP* $type] } {
    continue
  }
  set name [$master getName]
  if { ![dict exists $timed_masters $name] } {
    dict set timed_masters $name [expr {[sta::find_liberty_cell $name] ne "NULL"}]
  }
  if { ![dict get $timed_masters $name] } {
    incr untimed
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "pnr cells: %d standard, %d macros" $std_cells $macros]
puts [format "pnr area (um2): standard %.1f, macros %.1f, core %.1f" \
  $std_area $macro_area $core_area]
puts [format "pnr utilization (%%): %.1f" [expr {100.0 * ($std_area + $macro_area) / $core_area}]]
puts "pnr cells without a timing model: $untimed"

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
# With no timed path the worst slack is the tool's infinity, which is printed as none
proc slack_text { slack } {
  if { abs($slack) > 1e20 } {
    return none
  }
  return [format %.1f $slack]
}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$min_max]
    set tns [sta::total_negative_slack -corner $corner -$min_max]
    puts [format "pnr %s %s (ps): worst %s, total negative %.1f" $corner $check \
      [slack_text $worst] $tns]
  }
}

# RECOVERY AND REMOVAL PER CORNER
# The checks of the asynchronous reset pins form the path group asynchronous. Every endpoint
# of the group is read, so a reset left untimed shows as no endpoint. A group name that does
# not exist selects every group, and the check of each path end's role catches that.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $min_max -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1]
    set worst ""
    set tns 0.0
    foreach end $ends {
      if { [$end check_role] ne $check } {
        error "$corner $check: a path of the group asynchronous ends in a [$end check_role] check"
      }
      set slack [get_property $end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0.0 } {
        set tns [expr {$tns + $slack}]
      }
    }
    if { $worst eq "" } {
      puts "pnr $corner $check (ps): none, endpoints 0"
    } else {
      puts [format "pnr %s %s (ps): worst %.1f, total negative %.1f, endpoints %d" $corner \
        $check $worst $tns [llength $ends]]
    }
  }
}

# PATH REPORTS
foreach corner $::env(CORNERS) {
  foreach {check min_max group} {setup max {} hold min {} recovery max asynchronous \
    removal min asynchronous} {
    puts "pnr report: $corner $check"
    set options [list -path_delay $min_max -scenes $corner -fields {slew cap fanout}]
    if { $group ne "" } {
      lappend options -path_group $group
    }
    report_checks {*}$options
  }
}
