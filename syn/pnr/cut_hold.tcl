# Hold repair with a larger margin at the ports timed against o_cut_clk
#
# The delays of the chain, scan enable, CUT reset and collar ports refer to
# the core clock as it leaves at o_cut_clk. Routing lengthens the clock path to
# that port more than the estimates of the repairs before routing foresee, so
# these ports get CUT_PORT_HOLD_EXTRA ns more hold margin than the others: their
# minimum delays are lowered by it for one more hold repair and then set back
# to the values that the SDC gives. The SDC of the stage is written after this
# step, so the later steps and the reports see the delays of the SDC.

set extra $::env(CUT_PORT_HOLD_EXTRA)

# Take every minimum port delay that refers to a pin from the constraints as
# the flow holds them now
set sdc_file [file join $::env(RESULTS_DIR) cut_hold_ports.sdc]
write_sdc -no_timestamp $sdc_file
set stream [open $sdc_file r]
set restore {}
set tighten {}
foreach line [split [read $stream] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line]
      || [string first " -reference_pin " $line] < 0
      || [string first " -min " $line] < 0} {
    continue
  }
  if {![regexp {^(set_\S+_delay)\s+(-?[0-9.]+)\s+(.*)$} $line -> command value rest]} {
    error "cut_hold: cannot read the port delay in: $line"
  }
  # Without -add_delay a delay replaces the one of the same clock edge and limit
  regsub { -add_delay} $rest {} rest
  lappend restore "$command $value $rest"
  lappend tighten "$command [expr {$value - $extra}] $rest"
}
close $stream
if {[llength $tighten] == 0} {
  error "cut_hold: no minimum port delay refers to a pin"
}
puts "cut_hold: [llength $tighten] minimum port delays lowered by $extra ns"

foreach command $tighten {
  eval $command
}
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
foreach command $restore {
  eval $command
}

# Check that the delays are those of the SDC again
write_sdc -no_timestamp $sdc_file.after
set stream [open $sdc_file]
set before [read $stream]
close $stream
set stream [open $sdc_file.after]
set after [read $stream]
close $stream
if {$before ne $after} {
  error "cut_hold: the port delays differ from the SDC after the repair"
}
puts "cut_hold: port delays set back to the SDC"
