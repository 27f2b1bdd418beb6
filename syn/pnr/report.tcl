# Timing and layout figures of a routed block

set out [open $::env(REPORTS_DIR)/6_$::env(DESIGN_NAME)_summary.rpt w]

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

# Report worst slack and timed endpoints per corner over every path group
proc all_path_figures {corner delay} {
  set worst 1e30
  set endpoints [dict create]
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 1e30] {
    if {[$path is_unconstrained]} {
      continue
    }
    set slack [get_property $path slack]
    if {$slack < $worst} {
      set worst $slack
    }
    dict set endpoints [get_full_name [get_property $path endpoint]] 1
  }
  if {[dict size $endpoints] == 0} {
    return "none 0"
  }
  return [format "%.3f %d" $worst [dict size $endpoints]]
}

foreach corner $::env(CORNERS) {
  foreach group $::env(REPORT_PATH_GROUPS) {
    set name [string map {{ } _} $group]
    puts $out "TIMING $corner $name setup [group_figures $corner $group max]"
    puts $out "TIMING $corner $name hold [group_figures $corner $group min]"
  }
  puts $out "ALL_PATHS $corner setup [all_path_figures $corner max]"
  puts $out "ALL_PATHS $corner hold [all_path_figures $corner min]"
}

# Give the period, source ports and edges of every clock
sta::update_generated_clks
set clock_ports {}
foreach clock [all_clocks] {
  set sources {}
  foreach source [$clock sources] {
    lappend sources [get_full_name $source]
    lappend clock_ports [get_full_name $source]
  }
  if {$sources eq {}} {
    set sources none
  }
  set edges {}
  foreach edge [$clock waveform] {
    lappend edges [format "%.3f" [sta::time_sta_ui $edge]]
  }
  puts $out [format "CLOCK %s %s %.3f %s" [get_name $clock] [join $sources ,] \
    [get_property $clock period] [join $edges]]
}

# Count the other ports of the clock network as clock ports, such as the gated
# clock output, which gets no port delay
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ni $clock_ports && [sta::is_clock [sta::get_port_pin $port]]} {
    lappend clock_ports $name
    puts $out "CLOCK_PORT $name"
  }
}

# Read the lines of a scratch file and delete it
proc scratch_lines {path} {
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $path
  return $lines
}

# Read the port delays back from the loaded constraints. Each delay that names
# a clock covers the rise and fall edges and the minimum and maximum unless its
# command limits it with -rise, -fall, -min or -max.
proc port_delays {} {
  close [file tempfile sdc_file sc_top_ports.sdc]
  write_sdc -no_timestamp $sdc_file
  set delays [dict create]
  foreach line [scratch_lines $sdc_file] {
    if {![regexp {^set_(input|output)_delay (.*)\[get_ports \{([^\}]*)\}\]$} $line -> direction options names] &&
      ![regexp {^set_(input|output)_delay (.*)\[get_ports (\S+)\]$} $line -> direction options names]} {
      continue
    }
    if {![regexp {(^| )-clock \[get_clocks } $options]} {
      continue
    }
    set limits {max min}
    foreach limit {max min} {
      if {[regexp "(^| )-${limit}( |\$)" $options]} {
        set limits $limit
      }
    }
    set edges {rise fall}
    foreach edge {rise fall} {
      if {[regexp "(^| )-${edge}( |\$)" $options]} {
        set edges $edge
      }
    }
    foreach name $names {
      foreach limit $limits {
        foreach edge $edges {
          dict set delays $direction $name ${limit}_$edge 1
        }
      }
    }
  }
  return $delays
}

# Check every port but the clock ports for both delay limits on both edges
set delays [port_delays]
set lacking {}
set examined [dict create input 0 output 0]
foreach direction {input output} ports [list [all_inputs] [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    dict incr examined $direction
    set missing {}
    foreach kind {max_rise max_fall min_rise min_fall} {
      if {![dict exists $delays $direction $name $kind]} {
        lappend missing $kind
      }
    }
    if {$missing ne {}} {
      lappend lacking "$name $direction [join $missing ,]"
    }
  }
}
puts $out "PORTS [dict get $examined input] [dict get $examined output] [llength $lacking]"
foreach port $lacking {
  puts $out "PORT_LACKING $port"
}

# List the endpoints without a timing requirement. Both corners share the
# constraints, so the check runs once.
close [file tempfile check_file sc_top_check.txt]
check_setup -verbose -unconstrained_endpoints > $check_file
set unconstrained {}
set unconstrained_count 0
foreach line [scratch_lines $check_file] {
  if {[regexp {There (is|are) (\d+) unconstrained endpoints?\.} $line -> verb count]} {
    set unconstrained_count $count
  } elseif {[regexp {^\s+(\S+)$} $line -> pin]} {
    lappend unconstrained $pin
  } elseif {[string trim $line] ne ""} {
    error "unexpected line from check_setup: $line"
  }
}
puts $out "UNCONSTRAINED $unconstrained_count"
foreach pin $unconstrained {
  puts $out "UNCONSTRAINED_ENDPOINT $pin"
}

# Give the launch time of the TDO path, half a TCK period for the falling edge
if {[llength [get_ports -quiet o_tdo]] != 0} {
  set tdo_path [lindex [find_timing_paths -path_delay max -to [get_ports o_tdo]] 0]
  set tdo_launch [get_property [lindex [get_property $tdo_path points] 0] arrival]
  puts $out [format "TDO_LAUNCH %s %.3f" [get_name [get_property $tdo_path startpoint_clock]] $tdo_launch]
}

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
