// Lint waivers of the memory BIST file list with sc_mbist on top

`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/sc_apb_pkg.sv"  // the page map and the PPROT width are read by sc_apb_fe, which sits in sc_top
