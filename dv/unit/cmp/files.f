rtl/sc_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_cmp.sv
dv/unit/cmp/tb_cmp.sv
