# Cells the layout keeps as synthesis placed them

# Keep the delay cells in front of the checkpoint RAM macro, which give the
# macro its hold time. The floorplan step removes every buffer of synthesis
# right after this script, and to it a delay cell is a buffer.
set hold_cells [get_cells -hierarchical *g_hold*u_delay]
if {[llength $hold_cells] != 75} {
  error "keep.tcl: [llength $hold_cells] RAM delay cells found, 75 expected"
}

# Connect the supply pins first, because the global connection of the power
# grid step skips every cell marked dont_touch
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
global_connect

set_dont_touch $hold_cells
puts "keep.tcl: [llength $hold_cells] RAM delay cells kept"
