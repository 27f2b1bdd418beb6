`verilator_config
// Memory BIST units linted on their own: the shared packages are read whole
lint_off -rule UNUSEDPARAM -file "*rtl/sc_pkg.sv"  // sc_pkg holds every width and encoding of the specification, and one unit reads few of them
lint_off -rule UNUSEDPARAM -file "*rtl/sc_apb_pkg.sv"  // only the register file reads the APB4 widths and pages
