rtl/sc_pkg.sv
rtl/sc_mbist_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_crc16.sv
rtl/sc_mbist_fuse.sv
dv/model/sc_mbist_model_pkg.sv
dv/model/sc_mbist_model.c
dv/model/sc_mbist_mem.c
dv/model/sc_mbist_bira.c
dv/unit/mbist_fuse/tb_mbist_fuse.sv
