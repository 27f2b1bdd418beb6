# Power grid with the checkpoint RAM

# Start from the platform grid for the standard cells
source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro supplies, the array supply included, to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Reach the Metal4 supply pins by Metal5 stripes, tied to the TopMetal1 grid
define_pdn_grid -macro -cells {RM_IHPSG13_1P_256x64_c2_bm_bist} -name {ram_grid} \
  -voltage_domains {CORE} -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {ram_grid} -layer {Metal5} -width {2.0} -spacing {2.0} -pitch {12.0} \
  -offset {3.0}
add_pdn_connect -grid {ram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {ram_grid} -layers {Metal5 TopMetal1}
