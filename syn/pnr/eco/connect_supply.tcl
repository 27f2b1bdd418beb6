# Supply pins of the RAM delay cells in a finished layout

# Connect the supply pins of the 75 delay cells in front of the RAM macro in a
# finished layout that left them open. The flow connects them in keep.tcl, so
# on a layout of make pnr this only confirms them. The cells sit on the rails,
# so no shape changes. Run in OpenROAD on the
# results folder of make pnr:
#   openroad -exit -no_init connect_supply.tcl
# with RESULTS_DIR set to that folder.
set results $::env(RESULTS_DIR)
read_db $results/6_final.odb

set hold_cells [get_cells -hierarchical *g_hold*u_delay]
if {[llength $hold_cells] != 75} {
  error "connect_supply.tcl: [llength $hold_cells] RAM delay cells found, 75 expected"
}

# Connect with the rules of the power grid step, then keep the cells again
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
unset_dont_touch $hold_cells
global_connect
set_dont_touch $hold_cells

# Count the supply pins of the cells and refuse an open one
set block [ord::get_db_block]
set open 0
set connected 0
foreach inst [$block getInsts] {
  if {![string match "*g_hold*u_delay*" [$inst getName]]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    set type [[$iterm getMTerm] getSigType]
    if {$type == "POWER" || $type == "GROUND"} {
      if {[$iterm getNet] == "NULL"} {
        incr open
      } else {
        incr connected
      }
    }
  }
}
puts "connect_supply.tcl: $connected supply pins connected, $open open"
if {$open != 0} {
  error "connect_supply.tcl: supply pins left open"
}

write_db $results/6_final.odb
write_def $results/6_final.def
