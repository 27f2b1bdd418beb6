rtl/sc_pkg.sv
rtl/sc_tap.sv
dv/unit/tap/tb_tap.sv
