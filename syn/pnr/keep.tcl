# Cells the layout keeps as synthesis placed them

# Keep the delay cells in front of the checkpoint RAM macro, which give the
# macro its hold time. The floorplan step removes every buffer of synthesis
# right after this script, and to it a delay cell is a buffer.
set hold_cells [get_cells -hierarchical *g_hold*u_delay]
if {[llength $hold_cells] != 75} {
  error "keep.tcl: [llength $hold_cells] RAM delay cells found, 75 expected"
}
set_dont_touch $hold_cells
puts "keep.tcl: [llength $hold_cells] RAM delay cells kept"
