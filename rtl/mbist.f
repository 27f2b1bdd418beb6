rtl/sc_mbist_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_collar.sv
rtl/sc_mbist_seq.sv
rtl/sc_mbist_fuse.sv
rtl/sc_mbist_regs.sv
rtl/sc_mbist_tdr.sv
