# Fanout split for the repair steps after the antenna repairs

# Move loads of every net above the fanout limit to a new buffer, so that the
# net and the buffer each keep one load of room for a later antenna diode.
# Diodes stay on their net. The design repair fills a net up to the limit,
# and the next antenna repair could then take it past the limit again.
proc split_fanout_nets {limit buffer_cell} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set split 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
      continue
    }

    # Sort the loads into diodes and cells, and find the driver
    set driver ""
    set diodes 0
    set loads {}
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver $iterm
      } elseif {[$iterm isInputSignal]} {
        if {[[[$iterm getInst] getMaster] getType] eq "CORE_ANTENNACELL"} {
          incr diodes
        } else {
          lappend loads $iterm
        }
      }
    }
    set fanout [expr {$diodes + [llength $loads] + [llength [$net getBTerms]]}]
    if {$driver eq "" || $fanout <= $limit || [llength $loads] < 2} {
      continue
    }

    # Move the loads farthest from the driver, as many as leave the net one
    # load below the limit, and at least half of them
    set origin [$driver getAvgXY]
    set ranked {}
    foreach iterm $loads {
      set place [$iterm getAvgXY]
      set distance [expr {abs([lindex $place 1] - [lindex $origin 1]) + abs([lindex $place 2] - [lindex $origin 2])}]
      lappend ranked [list $distance $iterm]
    }
    set count [expr {max(([llength $loads] + 1) / 2, $fanout - $limit + 2)}]
    set count [expr {min($count, [llength $loads], $limit - 1)}]
    set moved {}
    set x 0
    set y 0
    foreach entry [lrange [lsort -real -decreasing -index 0 $ranked] 0 [expr {$count - 1}]] {
      set iterm [lindex $entry 1]
      set place [$iterm getAvgXY]
      set x [expr {$x + [lindex $place 1]}]
      set y [expr {$y + [lindex $place 2]}]
      lappend moved [get_pins [[$iterm getInst] getName]/[[$iterm getMTerm] getName]]
    }
    set name "fanout_split_[$net getId]"
    puts "split_fanout_nets: [$net getName], $fanout loads of which $diodes diodes, $count moved to $name"
    insert_buffer -buffer_cell $buffer_cell -net [get_nets [$net getName]] -load_pins $moved \
      -location [list [expr {double($x) / $count / $dbu}] [expr {double($y) / $count / $dbu}]] \
      -buffer_name $name -net_name ${name}_net
    incr split
  }
  return $split
}

# Split the nets above the limit inside an incremental global route, which
# routes the new nets, and place the new buffers. Estimate the wires from the
# placement, because insert_buffer stops with a floating point exception under
# the parasitics of the global route.
proc split_and_reroute {limit buffer_cell} {
  estimate_parasitics -placement
  global_route -start_incremental
  set split [split_fanout_nets $limit $buffer_cell]
  detailed_placement
  global_route -end_incremental
  return $split
}
