rtl/sc_pkg.sv
rtl/sc_apb_pkg.sv
rtl/sc_mbist_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_crc16.sv
rtl/sc_mbist_collar.sv
rtl/sc_mbist_fuse.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_seq.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_cmp.sv
rtl/sc_mbist_bira_sub.sv
rtl/sc_mbist_bira.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_regs.sv
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_xhs.sv
rtl/sc_mbist_tdr.sv
rtl/sc_mbist_ctl_pkg.sv
rtl/sc_mbist_ctl.sv
rtl/sc_mbist_core.sv
rtl/sc_mbist.sv
