rtl/sc_apb_pkg.sv
rtl/sc_mbist_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_regs.sv
rtl/sc_apb_fe.sv
dv/common/sc_tb_apb_pkg.sv
dv/unit/mbist_regs/tb_mbist_regs.sv
