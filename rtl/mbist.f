rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_tdr_pkg.sv
rtl/sc_mbist_ctl_pkg.sv
rtl/sc_mbist_collar.sv
rtl/sc_mbist_seq.sv
rtl/sc_mbist_fuse.sv
rtl/sc_mbist_regs.sv
rtl/sc_mbist_tdr.sv
rtl/sc_mbist_cmp.sv
rtl/sc_mbist_bira_sub.sv
rtl/sc_mbist_bira.sv
rtl/sc_mbist_ctl.sv
rtl/sc_mbist_core.sv
rtl/sc_mbist.sv
