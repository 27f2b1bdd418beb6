rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_ram_1p.sv
rtl/sc_lbist_regs.sv
dv/unit/lbist_regs/tb_lbist_regs.sv
