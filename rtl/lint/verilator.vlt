// Lint waivers for Verilator

`verilator_config

// Shared packages
lint_off -rule UNUSEDPARAM -file "*rtl/sc_pkg.sv"  // sc_pkg holds every width and encoding of the specification, not each is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/sc_tables_pkg.sv"  // generated tables cover the whole specification, not each is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/sc_ijtag_pkg.sv"  // the generated network table names every SIB, for the testbenches and the ICL

// Synthesis variant
lint_off -rule DECLFILENAME -file "*syn/sc_clkgate_sg13g2.sv"  // library mapping of sc_clkgate keeps the module name of the RTL wrapper
lint_off -rule DECLFILENAME -file "*syn/sc_rst_and_sg13g2.sv"  // library mapping of sc_rst_and keeps the module name of the RTL wrapper
lint_off -rule DECLFILENAME -file "*syn/sg13g2_cells_bb.sv"  // one file holds the port lists of the library cells used
lint_off -rule UNDRIVEN -file "*syn/sg13g2_cells_bb.sv"  // black box of a library cell, the body is in the PDK
lint_off -rule UNUSEDSIGNAL -file "*syn/sg13g2_cells_bb.sv"  // black box of a library cell, the body is in the PDK
lint_off -rule DECLFILENAME -file "*syn/sc_ram_1p_sg13g2.sv"  // macro mapping of sc_ram_1p keeps the module name of the RTL model
lint_off -rule DECLFILENAME -file "*syn/sg13g2_sram_bb.sv"  // black box of the RAM macro under the macro's own name
lint_off -rule UNDRIVEN -file "*syn/sg13g2_sram_bb.sv"  // black box of the RAM macro, the body is in the PDK
lint_off -rule UNUSEDSIGNAL -file "*syn/sg13g2_sram_bb.sv"  // black box of the RAM macro, the body is in the PDK
lint_off -rule UNUSEDPARAM -file "*rtl/sc_mbist_*pkg.sv"  // the memory BIST packages hold the geometry, encodings, tables and register map of every unit, not each is read by one unit
