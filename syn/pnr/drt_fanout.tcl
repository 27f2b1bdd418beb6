# Fanout repair after the antenna repair of detailed routing

source [file join [file dirname [info script]] fanout.tcl]

# Place as the global routing step does
set_placement_padding -global \
  -left $::env(FANOUT_REPAIR_PAD_SITES) \
  -right $::env(FANOUT_REPAIR_PAD_SITES)

# Check the fanout limits once in full, which also prepares the count below
report_check_types -max_fanout -violators

# Split the nets that the antenna diodes of the detailed route took past the
# fanout limit, route them again and repair their antennas
set pass 0
while {[sta::max_fanout_violation_count] > 0 && $pass < 3} {
  incr pass
  puts "drt_fanout: pass $pass, [sta::max_fanout_violation_count] nets above the fanout limit"
  set limit [expr {int([sta::max_fanout_check_limit])}]
  puts "drt_fanout: [split_and_reroute $limit sg13g2_buf_2] nets split"
  detailed_route {*}$::all_args

  # Repair the antennas of the new routes as the route step does
  set iteration 0
  while {[check_antennas] && $iteration < $::env(MAX_REPAIR_ANTENNAS_ITER_DRT)} {
    repair_antennas
    detailed_route {*}$::all_args
    incr iteration
  }
}
puts "drt_fanout: [sta::max_fanout_violation_count] nets above the fanout limit after $pass passes"
