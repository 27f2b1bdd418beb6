rtl/sc_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_xmask.sv
dv/unit/xmask/tb_xmask.sv
