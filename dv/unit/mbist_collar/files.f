rtl/sc_mbist_pkg.sv
rtl/sc_mbist_collar.sv
dv/unit/mbist_collar/tb_mbist_collar.sv
