rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_bira_sub.sv
rtl/sc_mbist_bira.sv
dv/model/sc_mbist_model_pkg.sv
dv/model/sc_mbist_model.c
dv/model/sc_mbist_mem.c
dv/model/sc_mbist_bira.c
dv/unit/mbist_bira/tb_mbist_bira.sv
