rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_apb_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_ram_1p.sv
rtl/sc_lbist_table.sv
rtl/sc_lbist_config.sv
rtl/sc_lbist_regs.sv
rtl/sc_apb_fe.sv
dv/common/sc_tb_apb_pkg.sv
dv/unit/lbist_regs/tb_lbist_regs.sv
