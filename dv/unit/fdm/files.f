rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_ctl_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_fdm_table_pkg.sv
rtl/sc_fdm_part.sv
rtl/sc_fdm.sv
dv/unit/fdm/tb_fdm.sv
