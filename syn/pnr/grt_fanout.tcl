# Fanout repair after the antenna repair of global routing

source [file join [file dirname [info script]] fanout.tcl]

# Check the fanout limits once in full, which also prepares the count below
report_check_types -max_fanout -violators

# Split the nets that their antenna diodes took past the fanout limit, reroute
# them and repair the antennas of the new routes. An antenna diode is a load of
# its net, and the antenna repair runs after the last repair of the design.
set pass 0
while {[sta::max_fanout_violation_count] > 0 && $pass < 4} {
  incr pass
  puts "grt_fanout: pass $pass, [sta::max_fanout_violation_count] nets above the fanout limit"
  set limit [expr {int([sta::max_fanout_check_limit])}]
  puts "grt_fanout: [split_and_reroute $limit sg13g2_buf_2] nets split"
  repair_antennas -iterations $::env(MAX_REPAIR_ANTENNAS_ITER_GRT)
  check_placement -verbose
  estimate_parasitics -global_routing
}
puts "grt_fanout: [sta::max_fanout_violation_count] nets above the fanout limit after $pass passes"
