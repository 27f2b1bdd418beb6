rtl/sc_mbist_pkg.sv
rtl/sc_mbist_cmp.sv
dv/model/sc_mbist_model_pkg.sv
dv/model/sc_mbist_model.c
dv/model/sc_mbist_mem.c
dv/model/sc_mbist_bira.c
dv/unit/mbist_cmp/tb_mbist_cmp.sv
