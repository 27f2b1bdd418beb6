# Checkpoint RAM placement

# Mirror the macro so that its signal pins face the standard cells above it
set ram [lindex [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_1P_256x64_c2_bm_bist"] 0]
place_macro -macro_name [get_full_name $ram] -location {268.0 60.0} -orientation MX
