rtl/sc_mbist_pkg.sv
