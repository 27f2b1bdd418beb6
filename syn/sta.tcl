# Static timing of a synthesized netlist at the slow corner

set liberty $::env(LIBERTY)
set sram_liberty $::env(SRAM_LIBERTY)
set out_dir $::env(SYN_DIR)
set top $::env(SYN_TOP)

read_liberty $liberty
read_liberty $sram_liberty
read_verilog $out_dir/$top.v
link_design $top
read_sdc $::env(SYN_SDC)

# Check that the constraints cover the design
check_setup -verbose > $out_dir/check_setup.rpt

# Full reports of the worst setup and hold paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {slew cap input_pins fanout} -digits 3 > $out_dir/setup_paths.rpt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -digits 3 > $out_dir/hold_paths.rpt

# Write slacks and the ten worst setup paths in a fixed format
proc slack_text {value} {
  if {abs($value) > 1e20} {
    return "none"
  }
  return [format "%.3f" $value]
}

set summary [open $out_dir/slack.rpt w]
foreach group $::env(SYN_GROUPS) {
  set name [string map {{ } _} $group]
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -path_group [list $group] -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $summary "SLACK $kind $name none"
    } else {
      puts $summary "SLACK $kind $name [slack_text [get_property [lindex $paths 0] slack]]"
    }
  }
}
puts $summary "SLACK setup worst [slack_text [worst_slack -max]]"
puts $summary "SLACK hold worst [slack_text [worst_slack -min]]"

set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path [lrange $paths 0 9] {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts $summary [format "PATH %s %s %s %s" [slack_text [get_property $path slack]] \
    [get_name [get_property $path endpoint_clock]] [get_full_name $start] [get_full_name $end]]
}
puts $summary "END"
close $summary
exit
