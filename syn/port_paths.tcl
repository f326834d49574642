# Combinational paths from an input port to an output port of each unit, and its port bits.
set root $::env(REPO_ROOT)
set out $::env(PATHS_OUT)
set units $::env(UNITS)
cd $root
set flops {$dff,$adff,$dffe,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch}
set tmp [file join [file dirname $out] port_paths.sel]
set fh [open $out w]

foreach unit $units {
  # Port bits of the default build
  yosys design -reset
  yosys read_slang -f $root/rtl/inu.f --top $unit -D SYNTHESIS -I $root/rtl/common
  yosys hierarchy -top $unit
  yosys splitnets -ports
  foreach dir {i o} {
    yosys tee -q -o $tmp select -count $dir:*
    set text [read [set f [open $tmp]]]
    close $f
    if {![regexp {(\d+) objects} $text -> bits($dir)]} {
      error "no port count for $unit"
    }
  }
  puts $fh "ports $unit $bits(i) $bits(o)"

  # Paths, on a small build. Every memory is mapped to flip-flops first, so an asynchronous
  # read counts as logic and a synchronous one cuts the path, as in the netlist.
  yosys design -reset
  yosys read_slang -f $root/rtl/inu.f --top $unit -G MAX_WIDTH=1280 -G IN_BITS=10 -G MAX_STAGGER=8 \
    -D SYNTHESIS -I $root/rtl/common
  yosys hierarchy -top $unit
  yosys proc
  yosys flatten
  yosys memory_map
  yosys opt_clean
  yosys tee -q -o $tmp select -list o:*
  set outs [split [string trim [read [set f [open $tmp]]]] "\n"]
  close $f
  foreach o $outs {
    set oname [lindex [split $o /] end]
    yosys tee -q -o $tmp select -list o:$oname %ci*:-$flops i:* %i
    set ins [split [string trim [read [set f [open $tmp]]]] "\n"]
    close $f
    foreach i $ins {
      if {$i eq ""} continue
      puts $fh "path $unit [lindex [split $i /] end] $oname"
    }
  }
}
close $fh
