# Fanout repair after the antenna repair of detailed routing

# Place and size as the global routing step does
set_placement_padding -global \
  -left $::env(FANOUT_REPAIR_PAD_SITES) \
  -right $::env(FANOUT_REPAIR_PAD_SITES)
set_dont_use $::env(DONT_USE_CELLS)

# Check the fanout limits once in full, which also prepares the count below
report_check_types -max_fanout -violators

# Buffer the nets that the antenna diodes of the detailed route took past the
# fanout limit, route them again and repair their antennas. Estimate the wires
# from the placement, because the global route of a net no longer reaches the
# diodes that the antenna repair added to it.
set block [ord::get_db_block]
set pass 0
while {[sta::max_fanout_violation_count] > 0 && $pass < 3} {
  incr pass
  puts "drt_fanout: pass $pass, [sta::max_fanout_violation_count] nets above the fanout limit"
  set old_cells [dict create]
  foreach inst [$block getInsts] {
    dict set old_cells [$inst getName] 1
  }
  estimate_parasitics -placement
  global_route -start_incremental
  repair_design_helper
  detailed_placement
  global_route -end_incremental

  # Remove the detailed wires of the nets of every new buffer. A driver's net
  # still has the wires to the loads that moved to the buffer.
  set cleared 0
  foreach inst [$block getInsts] {
    if {[dict exists $old_cells [$inst getName]]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net ne "NULL" && [$net getSigType] eq "SIGNAL" && [$net getWire] ne "NULL"} {
        odb::dbWire_destroy [$net getWire]
        incr cleared
      }
    }
  }
  puts "drt_fanout: detailed wires of $cleared nets removed"
  detailed_route {*}$::all_args
  if {[repair_antennas]} {
    detailed_route {*}$::all_args
  }
}
puts "drt_fanout: [sta::max_fanout_violation_count] nets above the fanout limit after $pass passes"
