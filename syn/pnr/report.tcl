# Timing and layout figures of the routed sc_top

set out [open $::env(REPORTS_DIR)/6_sc_top_summary.rpt w]

# Report worst slack and total negative slack per corner and path group
proc group_figures {corner group delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group [list $group] \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 1e30]
  if {[llength $paths] == 0} {
    return "none none 0"
  }
  set worst 1e30
  set total 0.0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < $worst} {
      set worst $slack
    }
    if {$slack < 0.0} {
      set total [expr {$total + $slack}]
    }
  }
  return [format "%.3f %.3f %d" $worst $total [llength $paths]]
}

foreach corner $::env(CORNERS) {
  foreach group {core_clk tck asynchronous {path delay}} {
    set name [string map {{ } _} $group]
    puts $out "TIMING $corner $name setup [group_figures $corner $group max]"
    puts $out "TIMING $corner $name hold [group_figures $corner $group min]"
  }
}

# Give the launch time of the TDO path, half a TCK period for the falling edge
set tdo_path [lindex [find_timing_paths -path_delay max -to [get_ports o_tdo]] 0]
set tdo_launch [get_property [lindex [get_property $tdo_path points] 0] arrival]
puts $out [format "TDO_LAUNCH %s %.3f" [get_name [get_property $tdo_path startpoint_clock]] $tdo_launch]

# Count cells, flops, macros and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set physical 0
set macros 0
set macros_placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set cell_area [expr {$cell_area + $area}]
    incr macros
    if {[$inst isPlaced]} {
      incr macros_placed
    }
  } elseif {[$master isFiller] || [$master isEndCap] || [string match "*tap*" [$master getName]] ||
    [string match "*fill*" [$master getName]] || [string match "*decap*" [$master getName]] ||
    [string match "*antenna*" [$master getName]]} {
    incr physical
  } else {
    set cell_area [expr {$cell_area + $area}]
    incr cells
  }
}
puts $out "CELLS $cells"
puts $out "PHYSICAL_CELLS $physical"
puts $out "FLOPS [llength [all_registers -edge_triggered]]"
puts $out "MACROS $macros $macros_placed"
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out [format "AREA %.0f %.0f %.3f" $cell_area $core_area [expr {$cell_area / $core_area}]]

# Count signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "UNROUTED_NETS $unrouted"
puts $out "END"
close $out
