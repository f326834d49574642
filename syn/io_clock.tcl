# CLOCK PIN
# Clock-tree synthesis routes the clock root with a non-default rule of double spacing, which
# pins one track apart on either side of clk_i break. clk_i therefore takes the middle of the
# bottom edge, and the other pins keep 1 um away from it.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set layer [[ord::get_db_tech] findLayer $::env(IO_PLACER_V)]
set pitch [$layer getPitch]
set clock_x [expr {(([$die xMin] + [$die xMax]) / 2 / $pitch) * $pitch}]
set clock_um [expr {double($clock_x) / $dbu}]
# the pin length is the one place_pins gives the other pins
place_pin -pin_name clk_i -layer $::env(IO_PLACER_V) -location [list $clock_um [expr {double([$die yMin]) / $dbu}]] \
  -pin_size [list [expr {double([$layer getWidth]) / $dbu}] 0.084] -force_to_die_boundary
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] \
  -exclude bottom:[format %.3f [expr {$clock_um - 1.0}]]-[format %.3f [expr {$clock_um + 1.0}]]]
