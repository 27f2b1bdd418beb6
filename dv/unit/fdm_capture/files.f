rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_clkgate.sv
rtl/sc_occ.sv
rtl/sc_fdm_capture.sv
dv/unit/fdm_capture/tb_fdm_capture.sv
