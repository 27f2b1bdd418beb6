rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_xhs.sv
dv/unit/xhs/tb_xhs.sv
