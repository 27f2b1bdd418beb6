rtl/sc_mbist_pkg.sv
rtl/sc_mbist_collar.sv
