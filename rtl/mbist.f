rtl/sc_mbist_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_regs.sv
rtl/sc_mbist_tdr.sv
