# One clock for pixels, AXI and APB
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Hold is checked on one edge, so cycle-to-cycle jitter does not enter it: skew and margin only
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are registered on both sides by their neighbours: budget 40% of the period outside
# The port delays count from the clock at one of our own registers, because the neighbours'
# registers hang on the same clock tree. Counted from the ideal edge at the port, every input
# would need the whole insertion delay in hold buffers once the tree is built.
# The two sides of a unit boundary share the minimum delay. The driving unit must hold its
# output for 16 ps past the clock (output minimum -16), and the receiving unit counts on exactly
# that (input minimum 16), so hold across the boundary is signed off by the two units together.
# 16 ps is half the fastest clock-to-output delay of the library's flip-flops at the BC corner
# (DFFHQNx1, 32.2 ps at the smallest slew and load), so each side keeps half of it.
# At the top the reset enters a two-stage synchronizer, so its arrival is not timed. A unit's
# rst_ni comes from the second stage of that synchronizer in inu_top, so a unit times it like any
# other input, which checks recovery and removal at the unit's own flip-flops.
set reset_async [expr {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "inu_top"}]
if { $reset_async } {
  set in_ports [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
} else {
  set in_ports [delete_from_list [all_inputs] [get_ports clk_i]]
}
set ref_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -reference_pin $ref_pin -max 880 $in_ports
set_input_delay -clock clk -reference_pin $ref_pin -min 16 $in_ports
set_output_delay -clock clk -reference_pin $ref_pin -max 880 [all_outputs]
set_output_delay -clock clk -reference_pin $ref_pin -min -16 [all_outputs]

if { $reset_async } {
  set_false_path -from [get_ports rst_ni]
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
