rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_clkgate.sv
rtl/sc_occ.sv
dv/unit/occ/tb_occ.sv
