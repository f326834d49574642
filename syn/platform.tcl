# The platform's own settings first
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# HOLD REPAIR
# Every unit as its own top has hundreds of input ports, and each one straight into a register
# may need a hold buffer. The flow's default limit of 20% of the cells in new buffers stopped
# hold repair of the small units before it was done, and its default of 10,000 passes stopped
# inu_tnr, so repair_timing gets higher limits for both.
if { [info commands inu_repair_timing] eq "" } {
  rename repair_timing inu_repair_timing
  proc repair_timing { args } {
    foreach {option limit} {-max_buffer_percent HOLD_BUFFER_PERCENT -max_passes HOLD_MAX_PASSES} {
      if { [lsearch -exact $args $option] < 0 } {
        lappend args $option $::env($limit)
      }
    }
    uplevel 1 [list inu_repair_timing {*}$args]
  }
}
