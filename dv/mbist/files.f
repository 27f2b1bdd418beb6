-f rtl/mbist.f
dv/model/sc_mbist_model_pkg.sv
dv/mbist/tb_mbist_mem.sv
dv/mbist/tb_mbist.sv
