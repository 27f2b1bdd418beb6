rtl/sc_mbist_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_seq.sv
dv/model/sc_mbist_model_pkg.sv
dv/model/sc_mbist_model.c
dv/model/sc_mbist_mem.c
dv/model/sc_mbist_bira.c
dv/unit/mbist_seq/tb_mbist_seq_flip.sv
dv/unit/mbist_seq/tb_mbist_seq.sv
