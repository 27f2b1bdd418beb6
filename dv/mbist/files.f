rtl/sc_pkg.sv
rtl/sc_apb_pkg.sv
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_xhs.sv
rtl/sc_crc16.sv
-f rtl/mbist.f
rtl/sc_apb_fe.sv
dv/model/sc_mbist_model_pkg.sv
dv/mbist/tb_mbist_mem.sv
dv/mbist/tb_mbist.sv
dv/mbist/tb_mbist_map.c
formal/sc_mbist_select_sva.sv
