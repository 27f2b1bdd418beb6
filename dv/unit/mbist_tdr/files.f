rtl/sc_mbist_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_tdr_pkg.sv
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_xhs.sv
rtl/sc_mbist_tdr.sv
dv/common/tb_crc8_pkg.sv
dv/unit/mbist_tdr/tb_mbist_tdr.sv
