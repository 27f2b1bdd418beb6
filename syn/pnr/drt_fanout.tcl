# Fanout repair after the antenna repair of detailed routing

# Place and size as the global routing step does
set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
set_dont_use $::env(DONT_USE_CELLS)

# Check the fanout limits once in full, which also prepares the count below
report_check_types -max_fanout -violators

# Buffer the nets that the antenna diodes of the detailed route took past the
# fanout limit, route them again and repair their antennas. Estimate the wires
# from the placement, because the global route of a net no longer reaches the
# diodes that the antenna repair added to it.
set pass 0
while {[sta::max_fanout_violation_count] > 0 && $pass < 3} {
  incr pass
  puts "drt_fanout: pass $pass, [sta::max_fanout_violation_count] nets above the fanout limit"
  estimate_parasitics -placement
  repair_design_helper
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
  if {[repair_antennas]} {
    detailed_route {*}$::all_args
  }
}
puts "drt_fanout: [sta::max_fanout_violation_count] nets above the fanout limit after $pass passes"
