rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_misr.sv
dv/unit/misr/tb_misr.sv
