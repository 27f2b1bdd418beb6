-f rtl/mbist.f
rtl/sc_apb_fe.sv
dv/model/sc_mbist_model_pkg.sv
dv/mbist/tb_mbist_mem.sv
dv/mbist/tb_mbist.sv
dv/mbist/tb_mbist_map.c
