rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_clkgate.sv
rtl/sc_occ.sv
formal/sc_occ_sva.sv
formal/sim/tb_occ_sva.sv
