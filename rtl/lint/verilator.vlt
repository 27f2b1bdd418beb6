// Lint waivers for Verilator

`verilator_config

// Shared packages
lint_off -rule UNUSEDPARAM -file "*rtl/sc_pkg.sv"  // sc_pkg holds every width and encoding of the specification, not each is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/sc_tables_pkg.sv"  // generated tables cover the whole specification, not each is read by the RTL

// Top-level inputs and nets of units not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'i_wake_req'"  // read by sc_lbist, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'i_lbist_start'"  // read by sc_lbist, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'i_p*'"  // APB4 inputs of the sc_lbist register file, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'lbist_req'"  // LBIST register access goes to sc_lbist, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'misr_response_count'"  // pattern count for sc_lbist, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/sc_top.sv" -match "*: 'ring_state'"  // ring state for sc_lbist, which is not built yet

// Synthesis variant
lint_off -rule DECLFILENAME -file "*syn/sc_clkgate_sg13g2.sv"  // library mapping of sc_clkgate keeps the module name of the RTL wrapper
lint_off -rule DECLFILENAME -file "*syn/sg13g2_cells_bb.sv"  // one file holds the port lists of the library cells used
lint_off -rule UNDRIVEN -file "*syn/sg13g2_cells_bb.sv"  // black box of a library cell, the body is in the PDK
lint_off -rule UNUSEDSIGNAL -file "*syn/sg13g2_cells_bb.sv"  // black box of a library cell, the body is in the PDK
