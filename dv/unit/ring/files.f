rtl/sc_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_ring.sv
dv/unit/ring/tb_ring.sv
