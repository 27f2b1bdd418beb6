rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_ring.sv
rtl/sc_xmask.sv
rtl/sc_cmp.sv
rtl/sc_misr.sv
rtl/sc_clkgate.sv
rtl/sc_occ.sv
rtl/sc_lbist_seq_abort.sv
rtl/sc_lbist_seq_load.sv
rtl/sc_lbist_seq.sv
dv/unit/lbist_seq/tb_lbist_seq_ref_pkg.sv
dv/unit/lbist_seq/tb_lbist_seq.sv
